// Cover points of the cell buffer's SECDED errors
module lbs_cov_voq
  import lbs_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input lbs_voq_ev_t ev
);

  covergroup voq_events with function sample (lbs_voq_ev_t event_in);
    cbuf_sec: coverpoint event_in.cbuf_sec {bins hit = {1};}
    cbuf_ded: coverpoint event_in.cbuf_ded {bins hit = {1};}
    link_sec: coverpoint event_in.link_sec {bins hit = {1};}
    link_ded: coverpoint event_in.link_ded {bins hit = {1};}
    free_sec: coverpoint event_in.free_sec {bins hit = {1};}
    free_ded: coverpoint event_in.free_ded {bins hit = {1};}
    leaked: coverpoint (event_in.leaked != '0) {bins hit = {1};}
  endgroup

  voq_events events = new();

  always @(posedge clk) if (rst_n) events.sample(ev);

endmodule
