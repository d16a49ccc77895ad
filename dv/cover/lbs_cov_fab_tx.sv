// Cover points of the cells dropped at launch
module lbs_cov_fab_tx
  import lbs_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input lbs_tx_ev_t ev
);

  covergroup tx_events @(posedge clk);
    tx_fenced_drop: coverpoint ev.fenced_drop iff (rst_n) {bins hit = {1};}
    cbuf_ded_drop: coverpoint ev.cbuf_ded_drop iff (rst_n) {bins hit = {1};}
  endgroup

  tx_events events = new();

endmodule
