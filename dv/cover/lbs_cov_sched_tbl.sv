// Cover point of a frame without a ready table
module lbs_cov_sched_tbl
  import lbs_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input lbs_sched_ev_t ev
);

  covergroup sched_events with function sample (lbs_sched_ev_t event_in);
    table_miss: coverpoint event_in.table_miss {bins hit = {1};}
  endgroup

  sched_events events = new();

  always @(posedge clk) if (rst_n) events.sample(ev);

endmodule
