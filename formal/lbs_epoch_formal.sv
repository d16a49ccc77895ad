// Proof harness of the match epochs and table modes: the slot timer driving the schedule table,
// with a stand-in for the BvN selector
module lbs_epoch_formal
  import lbs_pkg::*;
  import lbs_formal_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_FORMAL_T8,
    localparam int unsigned N = CFG.nodes
) (
    input logic clk,

    // Held constant after the first cycle
    input logic [  LBS_NODE_W-1:0] node_id,
    input logic [LBS_LAMBDA_W-1:0] lambda,
    input logic [  LBS_FLEN_W-1:0] cold_len,
    input logic [ LBS_EPOCH_W-1:0] cold_epoch,

    input logic                                                enable_in,
    input logic                                                master_in,
    input logic                                                sos_in,
    input logic                                                good_valid_in,
    input lbs_rx_good_t                                        good_in,
    input logic                                                misalign_in,
    input logic                                                arm_in,
    input logic                                                disarm_in,
    input logic         [    LBS_FRAME_W-1:0]                  arm_frame_in,
    input logic         [    LBS_EPOCH_W-1:0]                  arm_epoch_in,
    input logic         [     LBS_FLEN_W-1:0]                  arm_len_in,
    input logic         [                1:0]                  tbl_ready_in,
    input logic         [                1:0][LBS_EPOCH_W-1:0] tbl_epoch_in,
    input logic         [                1:0][            1:0] tbl_mode_in,
    input logic         [                1:0][ LBS_FLEN_W-1:0] cioq_len_in,
    input logic                                                cioq_on_in,
    input logic                                                cioq_grant_in,
    input logic         [     LBS_NODE_W-1:0]                  cioq_out_in,
    input logic         [                1:0]                  checked_in,
    input logic         [                1:0][ LBS_FLEN_W-1:0] bvn_len_in,
    input logic         [                1:0][          N-1:0] excluded_in,
    input lbs_bvn_pick_t                                       pick_in,
    input logic         [2*LBS_MAX_NODES-1:0]                  peer_in,
    input logic         [  LBS_MAX_NODES-1:0]                  fence_in,
    input logic                                                tbl_wr_valid,
    input lbs_tbl_wr_t                                         tbl_wr
);

  localparam int unsigned NODE_BITS = $clog2(N);
  localparam int unsigned CIOQ_LEN = LBS_CIOQ_MIN_ROUNDS * N;

  function automatic logic short_len(logic [LBS_FLEN_W-1:0] len);
    return (NODE_BITS'(len) == '0) && (32'(len) >= N) && (32'(len) <= CFG.max_frame);
  endfunction

  // Frames of up to 8 slots, and the shortest CIOQ frame of 64 rounds, so that the mode can be
  // switched to. A node that relocks into such a frame near its end also switches out of it.
  function automatic logic legal_len(logic [LBS_FLEN_W-1:0] len);
    return short_len(len) || (32'(len) == CIOQ_LEN);
  endfunction

  // Reset in the first cycle, free constants from then on
  logic                    rst_n = 1'b0;
  logic                    unit_rst_n;
  logic                    props_rst_n;
  logic [  LBS_NODE_W-1:0] node_id_q;
  logic [LBS_LAMBDA_W-1:0] lambda_q;
  logic [  LBS_FLEN_W-1:0] cold_len_q;
  logic [ LBS_EPOCH_W-1:0] cold_epoch_q;
  logic [             1:0][LBS_FLEN_W-1:0] cioq_len_q;

  always_ff @(posedge clk) begin
    rst_n        <= 1'b1;
    node_id_q    <= node_id;
    lambda_q     <= lambda;
    cold_len_q   <= cold_len;
    cold_epoch_q <= cold_epoch;
    cioq_len_q   <= cioq_len_in;
  end

  always_comb begin
    assume (32'(node_id) < N);
    assume (lambda != '0);
    assume (legal_len(cold_len));
    // A CIOQ bank's length is one of the frame lengths, which includes lengths it must refuse
    assume (legal_len(cioq_len_in[0]) && legal_len(cioq_len_in[1]));
    if (rst_n) begin
      assume (cioq_len_in == cioq_len_q);
      assume (node_id == node_id_q);
      assume (lambda == lambda_q);
      assume (cold_len == cold_len_q);
      assume (cold_epoch == cold_epoch_q);
    end
  end

  // Time base
  lbs_time_t                      slot_time;
  lbs_timer_ev_t                  timer_ev;
  lbs_ctrl_t                      ctrl;
  lbs_rx_good_t                   good;

  // Slots from the first slot of the sender's epoch to the start of its current frame
  logic          [LBS_SLOT_W-1:0] epoch_age;

  assign epoch_age = good_in.status.slot - LBS_SLOT_W'(good_in.status.pos) -
      good_in.status.epoch_slot;

  always_comb begin
    good = good_in;
    if (good_valid_in && good_in.is_status &&
        (good_in.status.node_state == LBS_NODE_IN_SERVICE)) begin
      assume (legal_len(good_in.status.frame_len));
      assume (LBS_FLEN_W'(good_in.status.pos) < good_in.status.frame_len);
      if (good_in.status.switch_armed) assume (legal_len(good_in.status.switch_len));
      // An epoch starts at a frame start, and every frame since has had the length in force. The
      // lengths here are powers of two (4, 8 or 256), so the mask takes the remainder.
      assume (!epoch_age[LBS_SLOT_W-1]);
      assume ((epoch_age & LBS_SLOT_W'(good_in.status.frame_len - 1'b1)) == '0);
    end
  end

`ifdef LBS_FORMAL_RELOCK
  // The units are never reset. They start from any state of a node that has just lost its
  // alignment and is syncing, with its timing load not yet begun, so every lookup checked
  // follows a relock. The input role and the rejoin frame are cleared on the way out of service.
  assign unit_rst_n  = 1'b1;
  assign props_rst_n = rst_n;

  always_comb begin
    if (!rst_n) begin
      assume (u_timer.state_q == LBS_NODE_SYNCING);
      assume (u_timer.locked_q && !u_timer.provisional_q);
      assume (!u_timer.catching_q && !u_timer.finishing_q && !u_timer.entering_q);
      assume (!u_timer.epoch_fix_q && (u_timer.prime_q == '0));
      assume (!u_timer.input_enable_q && !u_timer.rejoin_valid_q);
    end
  end
`else
  assign unit_rst_n  = rst_n;
  assign props_rst_n = rst_n;
`endif

  lbs_slot_timer #(
      .CFG(CFG)
  ) u_timer (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .ctrl         (ctrl),
      .init_done    (1'b1),
      .fab_rx_sos   (sos_in),
      .rx_good_valid(good_valid_in),
      .rx_good      (good),
      .misalign     (misalign_in),
      .slot_time    (slot_time),
      .ev           (timer_ev)
  );

  // Register file: arm and drop of a switch. An arm is checked in the wait cycle of its access,
  // the register file takes it at the end of the access cycle and the top level registers it once
  // more on its way to the units, so the units see it three cycles after the check.
  logic                   checked_q = 1'b0;
  logic                   armed_q = 1'b0;
  logic                   taken_q = 1'b0;
  logic [LBS_FRAME_W-1:0] arm_frame_q;
  logic [LBS_EPOCH_W-1:0] arm_epoch_q;
  logic [ LBS_FLEN_W-1:0] arm_len_q;
  logic                   arm_ok;
  logic [LBS_FRAME_W-1:0] frame_ahead;

  always_comb begin
    frame_ahead = arm_frame_in - slot_time.frame;
    arm_ok = (slot_time.node_state == LBS_NODE_IN_SERVICE) && !slot_time.switch_armed &&
        !checked_q && !armed_q && legal_len(arm_len_in) && (frame_ahead >= 2) &&
        !frame_ahead[LBS_FRAME_W-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked_q <= 1'b0;
      armed_q   <= 1'b0;
      taken_q   <= 1'b0;
    end else begin
      checked_q <= arm_in && arm_ok;
      if (arm_in && arm_ok) begin
        arm_frame_q <= arm_frame_in;
        arm_epoch_q <= arm_epoch_in;
        arm_len_q   <= arm_len_in;
      end
      if (checked_q) begin
        armed_q <= 1'b1;
        taken_q <= 1'b0;
      end else if (armed_q && slot_time.switch_armed) begin
        taken_q <= 1'b1;
      end else if (disarm_in && taken_q && !slot_time.switch_armed) begin
        armed_q <= 1'b0;
        taken_q <= 1'b0;
      end
    end
  end

  // The top level registers the switch fields once more, and the bank fields, which the
  // schedule table also takes a cycle early. The other fields are free or constant, so they come
  // straight in.
  logic                           ctrl_armed_q = 1'b0;
  logic         [LBS_FRAME_W-1:0] ctrl_frame_q;
  logic         [LBS_EPOCH_W-1:0] ctrl_epoch_q;
  logic         [ LBS_FLEN_W-1:0] ctrl_len_q;
  lbs_tbl_cfg_t [            1:0] tbl_cfg_next;
  lbs_tbl_cfg_t [            1:0] tbl_cfg_held_q;

  always_comb begin
    tbl_cfg_next = '0;
    for (int b = 0; b < 2; b++) begin
      tbl_cfg_next[b].ready = tbl_ready_in[b];
      tbl_cfg_next[b].epoch = tbl_epoch_in[b];
      tbl_cfg_next[b].mode = lbs_tbl_mode_e'(tbl_mode_in[b]);
      tbl_cfg_next[b].bvn_len = cioq_len_in[b];
    end
  end

  always_ff @(posedge clk) begin
    ctrl_armed_q   <= rst_n && armed_q;
    ctrl_frame_q   <= arm_frame_q;
    ctrl_epoch_q   <= arm_epoch_q;
    ctrl_len_q     <= arm_len_q;
    tbl_cfg_held_q <= tbl_cfg_next;
  end

  always_comb begin
    ctrl                = '0;
    ctrl.enable         = enable_in;
    ctrl.node_id        = node_id;
    ctrl.lambda         = lambda;
    ctrl.master_start   = master_in;
    ctrl.cold_frame_len = cold_len;
    ctrl.cold_epoch     = cold_epoch;
    ctrl.switch_armed   = ctrl_armed_q;
    ctrl.switch_frame   = ctrl_frame_q;
    ctrl.switch_epoch   = ctrl_epoch_q;
    ctrl.switch_len     = ctrl_len_q;
    // The CIOQ lengths are constant from the first cycle, so they come straight in as well
    for (int b = 0; b < 2; b++) begin
      ctrl.tbl[b].ready = tbl_cfg_held_q[b].ready;
      ctrl.tbl[b].epoch = tbl_cfg_held_q[b].epoch;
      ctrl.tbl[b].mode  = tbl_cfg_held_q[b].mode;
      ctrl.tbl[b].bvn_len = cioq_len_in[b];
    end
  end

  // Schedule table
  lbs_peer_state_e                      peer_state   [LBS_MAX_NODES];
  logic            [ LBS_MAX_NODES-1:0] fence_view   [LBS_MAX_NODES];
  logic                                 match_valid;
  lbs_match_t                           match;
  logic                                 active_table;
  logic                                 active_valid;
  lbs_sched_ev_t                        sched_ev;

  /* verilator lint_off UNUSEDSIGNAL */
  logic            [               1:0] bank_clear;
  logic                                 tbl_rd_gnt;
  logic                                 tbl_rd_valid;
  logic            [LBS_TBL_WORD_W-1:0] tbl_rd_data;
  logic                                 tbl_rd_sec;
  logic                                 tbl_rd_ded;
  lbs_bvn_sig_t                         bvn_sig;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 cioq_step_valid;
  lbs_cioq_step_t                       cioq_step;

  // BvN selector stand-in. A bank passes its check at any time while software has it ready in BvN
  // mode, with any legal T_b and excluded set, and loses the result with a table write or any
  // change of its configuration. Picks come two cycles after their steps and may carry anything.
  logic                                 step_valid;
  lbs_bvn_step_t                        step;
  logic            [               1:0] bank_ready;
  lbs_bvn_plan_t                        plan         [            2];
  lbs_tbl_cfg_t    [               1:0] tbl_cfg_q;
  logic            [               1:0] step_q;
  logic                                 pick_valid;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      if (checked_in[b] && !bank_ready[b]) assume (short_len(bvn_len_in[b]));
    end
  end

  always_ff @(posedge clk) begin
    tbl_cfg_q <= ctrl.tbl;
    for (int b = 0; b < 2; b++) begin
      if (!unit_rst_n || bank_clear[b] || (ctrl.tbl[b] != tbl_cfg_q[b]) || !ctrl.tbl[b].ready ||
          (ctrl.tbl[b].mode != LBS_TBL_BVN)) begin
        bank_ready[b] <= 1'b0;
        plan[b]       <= '0;
      end else if (checked_in[b] && !bank_ready[b]) begin
        bank_ready[b]       <= 1'b1;
        plan[b].ok          <= 1'b1;
        plan[b].tb          <= bvn_len_in[b];
        plan[b].excluded    <= LBS_MAX_NODES'(excluded_in[b]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) step_q <= '0;
    else step_q <= {step_q[0], step_valid};
  end

  assign pick_valid = step_q[1];

  // CIOQ scheduler stand-in. The mode in effect comes and goes at any time, and every step is
  // answered two cycles later for its own match slot with a free grant.
  logic                  cioq_pick_valid;
  lbs_cioq_pick_t        cioq_pick;
  logic [           1:0] cioq_step_q;
  logic [LBS_SLOT_W-1:0] cioq_mslot_q[2];

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      cioq_step_q <= '0;
    end else begin
      cioq_step_q <= {cioq_step_q[0], cioq_step_valid};
    end
    cioq_mslot_q[0] <= cioq_step.mslot;
    cioq_mslot_q[1] <= cioq_mslot_q[0];
  end

  always_comb begin
    cioq_pick_valid = cioq_step_q[1];
    cioq_pick       = '0;
    cioq_pick.mslot = cioq_mslot_q[1];
    cioq_pick.valid = cioq_grant_in;
    cioq_pick.out   = cioq_out_in;
  end

  always_comb begin
    for (int p = 0; p < LBS_MAX_NODES; p++) begin
      peer_state[p] = lbs_peer_state_e'(peer_in[2*p+:2]);
      fence_view[p] = fence_in;
      assume (peer_in[2*p+:2] != 2'd3);
    end
  end

  lbs_sched_tbl #(
      .CFG(CFG)
  ) u_sched (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .por_n        (unit_rst_n),
      .slot_time    (slot_time),
      .ctrl         (ctrl),
      .tbl_cfg_next (tbl_cfg_next),
      .peer_state   (peer_state),
      .fence_view   (fence_view),
      .tbl_wr_valid (tbl_wr_valid),
      .tbl_wr       (tbl_wr),
      .tbl_clear    ({tbl_wr_valid && tbl_wr.table_sel, tbl_wr_valid && !tbl_wr.table_sel}),
      .bank_clear   (bank_clear),
      .bank_ready   (bank_ready),
      .plan         (plan),
      .bvn_ev       ('0),
      .step_valid   (step_valid),
      .step         (step),
      .pick_valid   (pick_valid),
      .pick         (pick_in),
      .tbl_rd_req   (1'b0),
      .tbl_rd_addr  ('0),
      .tbl_rd_gnt   (tbl_rd_gnt),
      .tbl_rd_valid (tbl_rd_valid),
      .tbl_rd_data  (tbl_rd_data),
      .tbl_rd_sec   (tbl_rd_sec),
      .tbl_rd_ded   (tbl_rd_ded),
      .sig_stop     (1'b0),
      .cioq_on      (cioq_on_in),
      .cioq_step_valid(cioq_step_valid),
      .cioq_step    (cioq_step),
      .cioq_pick_valid(cioq_pick_valid),
      .cioq_pick    (cioq_pick),
      .match_valid  (match_valid),
      .match        (match),
      .active_table (active_table),
      .active_valid (active_valid),
      .bvn_sig      (bvn_sig),
      .ev           (sched_ev)
  );

  lbs_epoch_props u_props (
      .clk        (clk),
      .rst_n      (props_rst_n),
      .slot_time  (slot_time),
      .match_valid(match_valid),
      .match      (match),
      .ctrl       (ctrl),
      .bank_ready (bank_ready),
      .plan       (plan),
      .lookup_fire(u_sched.lookup_fire),
      .ahead      (u_sched.ahead),
      .step_valid (step_valid),
      .step       (step),
      .pick_valid (pick_valid),
      .pick       (pick_in),
      .frame_read (u_sched.frame_read),
      .frame_bank (u_sched.frame_addr[$clog2(CFG.max_frame)]),
      .cioq_ready (u_sched.tbl_ready & u_sched.bank_cioq),
      .cioq_step_valid(cioq_step_valid),
      .cioq_step  (cioq_step),
      .cioq_pick_valid(cioq_pick_valid),
      .cioq_pick  (cioq_pick)
  );

  // Reachability of the cases the properties speak about
`ifdef LBS_FORMAL_RELOCK
  c_relock_checked :
  cover property (@(posedge clk) u_props.at_slot && u_props.in_service);

  // Out of CIOQ mode: a checked match of a CIOQ frame followed by one of a frame of another mode
  c_relock_cioq_out :
  cover property (@(posedge clk) u_props.at_slot && u_props.in_service && u_props.last_valid &&
                  u_props.last_mode[1] && !u_props.wait_mode[1]);
`else
  c_match_checked :
  cover property (@(posedge clk) u_props.at_slot && u_props.in_service);
  c_switch_checked :
  cover property (@(posedge clk) u_props.at_slot && u_props.in_service &&
                  (slot_time.slot == slot_time.epoch_slot) &&
                  (slot_time.epoch != slot_time.prev_epoch));
  c_miss_checked :
  cover property (@(posedge clk) u_props.at_slot && u_props.in_service && !active_valid);

  // Checked matches on both sides of a change of mode, and of a change from one BvN bank to the
  // other
  c_frame_to_bvn :
  cover property (@(posedge clk) u_props.at_slot && u_props.in_service && u_props.last_valid &&
                  !u_props.last_mode[0] && u_props.wait_mode[0]);
  c_bvn_to_frame :
  cover property (@(posedge clk) u_props.at_slot && u_props.in_service && u_props.last_valid &&
                  u_props.last_mode[0] && !u_props.wait_mode[0]);
  c_bvn_to_bvn :
  cover property (@(posedge clk) u_props.at_slot && u_props.in_service && u_props.last_valid &&
                  u_props.last_mode[0] && u_props.wait_mode[0] && (slot_time.frame != u_props.last_frame) &&
                  (u_props.wait_bank != u_props.last_bank));
  c_bvn_match :
  cover property (@(posedge clk) match_valid && match.valid && u_props.lookup_q[2].bvn);

  // Into CIOQ mode from a frame-table frame, and a valid match from a grant
  c_frame_to_cioq :
  cover property (@(posedge clk) u_props.at_slot && u_props.in_service && u_props.last_valid &&
                  (u_props.last_mode == 2'b00) && u_props.wait_mode[1]);
  c_cioq_match :
  cover property (@(posedge clk) match_valid && match.valid && u_props.lookup_q[2].cioq);

  // The latest arm: the timer takes it in the lookup cycle for the switch frame's first slot
  logic timer_armed_q = 1'b0;

  always_ff @(posedge clk) timer_armed_q <= slot_time.switch_armed;

  c_late_arm :
  cover property (@(posedge clk) u_props.in_service && u_sched.lookup_fire &&
                  slot_time.switch_armed && !timer_armed_q && u_sched.ahead.frame_start &&
                  (u_sched.ahead.frame == slot_time.switch_frame));
`endif

endmodule
