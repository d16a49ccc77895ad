// Cover point of a frame without a ready table
module lbs_cov_sched_tbl
  import lbs_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input lbs_sched_ev_t ev
);

  covergroup sched_events @(posedge clk);
    table_miss: coverpoint ev.table_miss iff (rst_n) {bins hit = {1};}
  endgroup

  sched_events events = new();

endmodule
