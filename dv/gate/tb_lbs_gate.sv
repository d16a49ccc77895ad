// Gate-level run of the single-node testbench, checking that control outputs leave reset known
`timescale 1ps / 1ps

module tb_lbs_gate;

  tb_lbs_top tb ();

  bit released = 0;
  longint unsigned checked = 0;
  int unsigned unknown = 0;

  logic [6:0] control;
  assign control = {
    tb.ingress_if.tready,
    tb.egress_if.tvalid,
    tb.fab_tx_valid,
    tb.fab_tx_sos,
    tb.apb_if.pready,
    tb.apb_if.pslverr,
    tb.irq
  };

  // From the first cycle with both resets released, including any later lone reset
  always @(posedge tb.clk) begin
    if (tb.rst_n === 1'b1 && tb.preset_n === 1'b1) released <= 1'b1;
    if (released) begin
      checked <= checked + 1;
      if ($isunknown(control)) begin
        unknown <= unknown + 1;
        if (unknown < 10) begin
          $error("control outputs unknown at %0t: tready %b tvalid %b fab_tx_valid %b sos %b pready %b pslverr %b irq %b",
                 $time, control[6], control[5], control[4], control[3], control[2], control[1],
                 control[0]);
        end
      end
    end
  end

  final begin
    if (checked == 0) $error("both resets were never released, so no output was checked");
    $display("gate-level check: %0d cycles out of reset, %0d with an unknown control output",
             checked, unknown);
  end

endmodule
