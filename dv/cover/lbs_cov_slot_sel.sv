// Cover points of the three ways a class is chosen, and of a CIOQ grant with no cell
module lbs_cov_slot_sel
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic pick_valid,
    input logic cioq_empty
);

  covergroup cioq_grants with function sample (logic empty_in);
    no_cell: coverpoint empty_in {bins hit = {1};}
  endgroup

  cioq_grants grants = new();

  always @(posedge clk) if (rst_n) grants.sample(cioq_empty);

  // The selection terms live in the selector's class block, which a one-class build leaves out,
  // so they are reached by upward reference from a block of the same condition.
  if (CFG.classes > 1) begin : g_classes_cover
    logic strict;
    logic weighted;
    logic reload;

    always_comb begin
      strict = pick_valid && (|g_classes.strict_ready);
      weighted = pick_valid && !strict && g_classes.weighted_ready[g_classes.turn_cur] &&
          (g_classes.credit_cur != '0);
      reload = pick_valid && !strict && !weighted && (|g_classes.weighted_ready);
    end

    covergroup class_selection with function sample (
        logic strict_in, logic weighted_in, logic reload_in
    );
      strict_priority: coverpoint strict_in {bins hit = {1};}
      deficit_round_robin: coverpoint weighted_in {bins hit = {1};}
      credit_reload: coverpoint reload_in {bins hit = {1};}
    endgroup

    class_selection selection = new();

    always @(posedge clk) if (rst_n) selection.sample(strict, weighted, reload);
  end

endmodule
