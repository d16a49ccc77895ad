// Cover points of egress overflow and SECDED
module lbs_cov_egress
  import lbs_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input lbs_egress_ev_t ev
);

  covergroup egress_events with function sample (lbs_egress_ev_t event_in);
    overflow_drop: coverpoint (event_in.overflow_drop != '0) {bins hit = {1};}
    egress_sec: coverpoint event_in.sec {bins hit = {1};}
    egress_ded: coverpoint event_in.ded {bins hit = {1};}
  endgroup

  egress_events events = new();

  always @(posedge clk) if (rst_n) events.sample(ev);

endmodule
