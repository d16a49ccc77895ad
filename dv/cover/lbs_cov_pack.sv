// Cover points of the packer: admission drops, flush timeout and SECDED of the open cells
module lbs_cov_pack
  import lbs_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input lbs_pack_ev_t ev
);

  covergroup pack_events with function sample (lbs_pack_ev_t event_in);
    drop_thresh: coverpoint event_in.drop_thresh {bins hit = {1};}
    drop_reserve: coverpoint event_in.drop_reserve {bins hit = {1};}
    oversize: coverpoint event_in.oversize {bins hit = {1};}
    malformed: coverpoint event_in.malformed {bins hit = {1};}
    cell_flushed: coverpoint event_in.cell_flushed {bins hit = {1};}
    pack_sec: coverpoint event_in.sec {bins hit = {1};}
    pack_ded: coverpoint event_in.ded {bins hit = {1};}
  endgroup

  pack_events events = new();

  always @(posedge clk) if (rst_n) events.sample(ev);

endmodule
