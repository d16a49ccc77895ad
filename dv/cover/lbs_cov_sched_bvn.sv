// Cover points of the BvN and CIOQ banks at the schedule: mode switches, masked entries, relock
// and rejoin
module lbs_cov_sched_bvn
  import lbs_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input lbs_time_t       slot_time,

    // Bank picked at a frame start, and the one in force before it
    input logic            frame_pick,
    input logic            start_table,
    input logic            start_bvn,
    input logic            start_cioq,
    input logic            sel_valid,
    input logic            sel_table,
    input logic            sel_bvn,
    input logic            sel_cioq,

    // Mask stage of a BvN entry
    input logic            mask_entry,
    input logic            out_up,
    input lbs_peer_state_e out_state,
    input logic            mid_up,
    input logic            fence_report
);

  typedef struct packed {
    logic frame_to_bvn;
    logic bvn_to_frame;
    logic bvn_to_bvn;
  } switch_t;

  typedef struct packed {
    logic frame_to_cioq;
    logic cioq_to_frame;
    logic bvn_to_cioq;
    logic cioq_to_bvn;
  } cioq_switch_t;

  typedef struct packed {
    logic output_down;
    logic output_joining;
    logic fence_report;
  } masked_t;

  typedef struct packed {
    logic relock;
    logic rejoin;
  } recovery_t;

  switch_t      switches;
  cioq_switch_t cioq_switches;
  masked_t      masked;
  recovery_t    recovery;
  logic         locked_q;
  logic         input_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      input_q  <= 1'b0;
    end else begin
      locked_q <= slot_time.locked;
      input_q  <= slot_time.input_enable;
    end
  end

  always_comb begin
    switches.frame_to_bvn = frame_pick && sel_valid && !sel_bvn && !sel_cioq && start_bvn;
    switches.bvn_to_frame = frame_pick && sel_valid && sel_bvn && !start_bvn && !start_cioq;
    switches.bvn_to_bvn   = frame_pick && sel_valid && sel_bvn && start_bvn &&
        (start_table != sel_table);

    cioq_switches.frame_to_cioq = frame_pick && sel_valid && !sel_bvn && !sel_cioq && start_cioq;
    cioq_switches.cioq_to_frame = frame_pick && sel_valid && sel_cioq && !start_bvn &&
        !start_cioq;
    cioq_switches.bvn_to_cioq   = frame_pick && sel_valid && sel_bvn && start_cioq;
    cioq_switches.cioq_to_bvn   = frame_pick && sel_valid && sel_cioq && start_bvn;

    masked.output_down    = mask_entry && !out_up && (out_state == LBS_PEER_DOWN);
    masked.output_joining = mask_entry && !out_up && (out_state == LBS_PEER_JOINING);
    masked.fence_report   = mask_entry && out_up && mid_up && fence_report;

    // The table in force is the one picked at the last frame start, held while unlocked
    recovery.relock = sel_valid && sel_bvn && slot_time.locked && !locked_q;
    recovery.rejoin = sel_valid && sel_bvn && slot_time.input_enable && !input_q;
  end

  covergroup mode_switch with function sample (switch_t switches_in);
    frame_to_bvn: coverpoint switches_in.frame_to_bvn {bins hit = {1};}
    bvn_to_frame: coverpoint switches_in.bvn_to_frame {bins hit = {1};}
    bvn_to_bvn: coverpoint switches_in.bvn_to_bvn {bins hit = {1};}
  endgroup

  covergroup cioq_switch with function sample (cioq_switch_t switches_in);
    frame_to_cioq: coverpoint switches_in.frame_to_cioq {bins hit = {1};}
    cioq_to_frame: coverpoint switches_in.cioq_to_frame {bins hit = {1};}
    bvn_to_cioq: coverpoint switches_in.bvn_to_cioq {bins hit = {1};}
    cioq_to_bvn: coverpoint switches_in.cioq_to_bvn {bins hit = {1};}
  endgroup

  covergroup bvn_masked with function sample (masked_t masked_in);
    output_down: coverpoint masked_in.output_down {bins hit = {1};}
    output_joining: coverpoint masked_in.output_joining {bins hit = {1};}
    fence_report: coverpoint masked_in.fence_report {bins hit = {1};}
  endgroup

  covergroup bvn_recovery with function sample (recovery_t recovery_in);
    relock: coverpoint recovery_in.relock {bins hit = {1};}
    rejoin: coverpoint recovery_in.rejoin {bins hit = {1};}
  endgroup

  mode_switch  switch_points = new();
  cioq_switch  cioq_switch_points = new();
  bvn_masked   masked_points = new();
  bvn_recovery recovery_points = new();

  always @(posedge clk) begin
    if (rst_n) begin
      switch_points.sample(switches);
      cioq_switch_points.sample(cioq_switches);
      masked_points.sample(masked);
      recovery_points.sample(recovery);
    end
  end

endmodule
