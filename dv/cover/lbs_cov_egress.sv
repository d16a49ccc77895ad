// Cover points of egress overflow and SECDED
module lbs_cov_egress
  import lbs_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input lbs_egress_ev_t ev
);

  covergroup egress_events @(posedge clk);
    overflow_drop: coverpoint (ev.overflow_drop != '0) iff (rst_n) {bins hit = {1};}
    egress_sec: coverpoint ev.sec iff (rst_n) {bins hit = {1};}
    egress_ded: coverpoint ev.ded iff (rst_n) {bins hit = {1};}
  endgroup

  egress_events events = new();

endmodule
