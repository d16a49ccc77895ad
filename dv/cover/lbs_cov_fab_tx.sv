// Cover points of the cells dropped at launch
module lbs_cov_fab_tx
  import lbs_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input lbs_tx_ev_t ev
);

  covergroup tx_events with function sample (lbs_tx_ev_t event_in);
    tx_fenced_drop: coverpoint event_in.fenced_drop {bins hit = {1};}
    cbuf_ded_drop: coverpoint event_in.cbuf_ded_drop {bins hit = {1};}
  endgroup

  tx_events events = new();

  always @(posedge clk) if (rst_n) events.sample(ev);

endmodule
