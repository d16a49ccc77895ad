// Cover points of the intermediate store: conflicts, drops, SECDED and the cut-through
module lbs_cov_mid
  import lbs_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input lbs_mid_ev_t ev,
    input logic        cut_take
);

  covergroup mid_events with function sample (lbs_mid_ev_t event_in, logic cut_in);
    conflict: coverpoint event_in.conflict {bins hit = {1};}
    mid_sec: coverpoint event_in.sec {bins hit = {1};}
    mid_ded: coverpoint event_in.ded {bins hit = {1};}
    mid_fenced_drop: coverpoint event_in.fenced_drop {bins hit = {1};}
    stale_drop: coverpoint event_in.stale_drop {bins hit = {1};}
    cut_through: coverpoint cut_in {bins hit = {1};}
  endgroup

  mid_events events = new();

  always @(posedge clk) if (rst_n) events.sample(ev, cut_take);

endmodule
