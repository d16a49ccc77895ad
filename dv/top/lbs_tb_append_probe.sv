// Bound into lbs_voq: reports every enqueue handshake, which is the cell's append
`timescale 1ps / 1ps
module lbs_tb_append_probe
  import lbs_pkg::*;
(
    input logic         clk,
    input logic         enq_valid,
    input logic         enq_ready,
    input lbs_enq_req_t enq
);

  always @(posedge clk) begin
    if (enq_valid && enq_ready) begin
      lbs_tb_pkg::lbs_tb_append_log::record($sformatf("%m"), lbs_tb_pkg::lbs_tb_append_log::cycle,
                                            enq.qid);
    end
  end

endmodule
