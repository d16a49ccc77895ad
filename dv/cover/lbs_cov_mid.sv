// Cover points of the intermediate store: conflicts, drops, SECDED and the cut-through
module lbs_cov_mid
  import lbs_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input lbs_mid_ev_t ev,
    input logic        cut_take
);

  covergroup mid_events @(posedge clk);
    conflict: coverpoint ev.conflict iff (rst_n) {bins hit = {1};}
    mid_sec: coverpoint ev.sec iff (rst_n) {bins hit = {1};}
    mid_ded: coverpoint ev.ded iff (rst_n) {bins hit = {1};}
    mid_fenced_drop: coverpoint ev.fenced_drop iff (rst_n) {bins hit = {1};}
    stale_drop: coverpoint ev.stale_drop iff (rst_n) {bins hit = {1};}
    cut_through: coverpoint cut_take iff (rst_n) {bins hit = {1};}
  endgroup

  mid_events events = new();

endmodule
