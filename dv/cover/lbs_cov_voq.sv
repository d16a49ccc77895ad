// Cover points of the cell buffer's SECDED errors
module lbs_cov_voq
  import lbs_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input lbs_voq_ev_t ev
);

  covergroup voq_events @(posedge clk);
    cbuf_sec: coverpoint ev.cbuf_sec iff (rst_n) {bins hit = {1};}
    cbuf_ded: coverpoint ev.cbuf_ded iff (rst_n) {bins hit = {1};}
    link_sec: coverpoint ev.link_sec iff (rst_n) {bins hit = {1};}
    link_ded: coverpoint ev.link_ded iff (rst_n) {bins hit = {1};}
    free_sec: coverpoint ev.free_sec iff (rst_n) {bins hit = {1};}
    free_ded: coverpoint ev.free_ded iff (rst_n) {bins hit = {1};}
    leaked: coverpoint (ev.leaked != '0) iff (rst_n) {bins hit = {1};}
  endgroup

  voq_events events = new();

endmodule
