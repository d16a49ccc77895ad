// Cover points of the packer: admission drops, flush timeout and SECDED of the open cells
module lbs_cov_pack
  import lbs_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input lbs_pack_ev_t ev
);

  covergroup pack_events @(posedge clk);
    drop_thresh: coverpoint ev.drop_thresh iff (rst_n) {bins hit = {1};}
    drop_reserve: coverpoint ev.drop_reserve iff (rst_n) {bins hit = {1};}
    oversize: coverpoint ev.oversize iff (rst_n) {bins hit = {1};}
    malformed: coverpoint ev.malformed iff (rst_n) {bins hit = {1};}
    cell_flushed: coverpoint ev.cell_flushed iff (rst_n) {bins hit = {1};}
    pack_sec: coverpoint ev.sec iff (rst_n) {bins hit = {1};}
    pack_ded: coverpoint ev.ded iff (rst_n) {bins hit = {1};}
  endgroup

  pack_events events = new();

endmodule
