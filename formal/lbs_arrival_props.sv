// Arrival order of every reassembly context, bound to lbs_reasm
module lbs_arrival_props
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input logic          out_valid,
    // Only the context and the match slot are read
    /* verilator lint_off UNUSEDSIGNAL */
    input lbs_out_cell_t out_cell
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NodeW = $clog2(CFG.nodes);
  localparam int unsigned ClassW = (CFG.classes > 1) ? LBS_CLASS_W : 0;
  localparam int unsigned CtxW = NodeW + ClassW;
  localparam int unsigned Contexts = CFG.nodes * CFG.classes;

  typedef logic [LBS_SLOT_W-1:0] slot_t;

  logic [CtxW-1:0] ctx;
  logic [Contexts-1:0] seen_q;
  slot_t last_q[Contexts];
  slot_t step;
  logic backward;

  always_comb begin
    ctx = CtxW'({out_cell.src, out_cell.cls} >> (LBS_CLASS_W - ClassW));
    step = out_cell.mslot - last_q[ctx] - 1'b1;
    backward = out_valid && seen_q[ctx] && step[LBS_SLOT_W-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (out_valid) begin
      seen_q[ctx] <= 1'b1;
      last_q[ctx] <= out_cell.mslot;
    end
  end

`ifdef FORMAL
  a_arrival_order :
  assert property (@(posedge clk) !rst_n || !backward);
`else
  a_arrival_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && seen_q[ctx] |-> !step[LBS_SLOT_W-1]);
`endif

`ifndef FORMAL
  // Checks made, printed at the end so that a run shows the properties were exercised
  int unsigned checks = 0;

  always_ff @(posedge clk) begin
    if (rst_n && (out_valid && seen_q[ctx])) checks <= checks + 1;
  end

  final $display("SVA %m: %0d checks", checks);
`endif

endmodule

`ifndef FORMAL
bind lbs_reasm lbs_arrival_props #(
    .CFG(CFG)
) u_arrival_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .out_valid(out_valid),
    .out_cell (out_cell)
);
`endif
