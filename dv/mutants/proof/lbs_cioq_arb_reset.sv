// Arbiter and its mutant side by side, reset together in the first cycle
module lbs_cioq_arb_reset
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    localparam int unsigned N = CFG.nodes,
    localparam int unsigned NODE_BITS = $clog2(CFG.nodes)
) (
    input logic                        clk,
    input logic                        rst_in,
    input logic                        start,
    input logic [        N-1:0][N-1:0] req,
    input logic [NODE_BITS-1:0]        diagonal,
    input logic [        N-1:0]        row_allow,
    input logic [        N-1:0]        col_allow
);

  // Both copies start from a register reset, and take any reset after it
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && rst_in;

  // Outputs of each copy
  typedef struct packed {
    logic                grant_valid;
    logic [N-1:0][N-1:0] grant;
    logic [N-1:0][N-1:0] grant_rotated;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;

  lbs_cioq_arb #(
      .CFG(CFG)
  ) u_original (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .req          (req),
      .diagonal     (diagonal),
      .row_allow    (row_allow),
      .col_allow    (col_allow),
      .grant_valid  (original.grant_valid),
      .grant        (original.grant),
      .grant_rotated(original.grant_rotated)
  );

  lbs_cioq_arb_mutant #(
      .CFG(CFG)
  ) u_mutant (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .req          (req),
      .diagonal     (diagonal),
      .row_allow    (row_allow),
      .col_allow    (col_allow),
      .grant_valid  (mutant.grant_valid),
      .grant        (mutant.grant),
      .grant_rotated(mutant.grant_rotated)
  );

  always_comb begin
    if (started) assert (mutant == original);
  end

endmodule
