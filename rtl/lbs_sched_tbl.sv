// This node's row of the schedule, double-buffered, with the epoch switch and the peer masks.
// A lookup runs three slots ahead of its match slot: the time of match slot t is stepped forward in
// the even cycle of slot t-3 and the lookup is made in its odd cycle, as a RAM read for a frame
// bank or as a step to the BvN selector for a BvN bank. Both answer two cycles later, and the
// masked match is presented in the even cycle of slot t-1. A CIOQ bank has no words: every lookup
// is a step to the CIOQ scheduler, whose grant comes back in the same cycle as a BvN pick and is
// masked like a frame word. A bank is picked at each frame start by its epoch number, so a node
// that relearns its timing after a switch still finds the right table.
module lbs_sched_tbl
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter type time_t = lbs_time_t,
    parameter type ctrl_t = lbs_ctrl_t,
    parameter type tbl_wr_t = lbs_tbl_wr_t,
    parameter type match_t = lbs_match_t,
    parameter type plan_t = lbs_bvn_plan_t,
    parameter type step_t = lbs_bvn_step_t,
    parameter type pick_t = lbs_bvn_pick_t,
    parameter type sig_t = lbs_bvn_sig_t,
    parameter type bvn_ev_t = lbs_bvn_ev_t,
    parameter type cioq_step_t = lbs_cioq_step_t,
    parameter type cioq_pick_t = lbs_cioq_pick_t,
    parameter type ev_t = lbs_sched_ev_t
) (
    input logic clk,
    input logic rst_n,
    // Power-on reset, for the table RAM and its read port alone
    input logic por_n,

    // Only the timing fields, the marker lock, the node state and the input role are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input time_t slot_time,
    // Only the node id, the fabric latency, the switch and the table fields are used.
    input ctrl_t ctrl,
    // Bank configurations as ctrl will hold them in the next cycle. The BvN entry count is unused.
    input lbs_tbl_cfg_t [1:0] tbl_cfg_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input lbs_peer_state_e peer_state[LBS_MAX_NODES],
    input logic [LBS_MAX_NODES-1:0] fence_view[LBS_MAX_NODES],

    // Table writes from the register file, and its clear pulses in the register domain, which
    // come with each window write and each configuration write
    input logic          tbl_wr_valid,
    input tbl_wr_t       tbl_wr,
    input logic    [1:0] tbl_clear,

    // BvN selector: bank clears, check results and plans
    output logic    [1:0] bank_clear,
    input  logic    [1:0] bank_ready,
    // Only T_b, the excluded set and the signature of a plan are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  plan_t         plan      [2],
    // Only the fetch's uncorrectable errors are used. Read errors are counted at the read port,
    // and the registers take refused tables from the check itself.
    input  bvn_ev_t       bvn_ev,
    /* verilator lint_on UNUSEDSIGNAL */

    // BvN selector: steps and picks
    output logic  step_valid,
    output step_t step,
    input  logic  pick_valid,
    // The entry number of a pick is for the testbenches' comparison with the model.
    /* verilator lint_off UNUSEDSIGNAL */
    input  pick_t pick,
    /* verilator lint_on UNUSEDSIGNAL */

    // BvN selector: table read port
    input  logic                      tbl_rd_req,
    input  logic [  LBS_TBL_ADDR_W:0] tbl_rd_addr,
    output logic                      tbl_rd_gnt,
    output logic                      tbl_rd_valid,
    output logic [LBS_TBL_WORD_W-1:0] tbl_rd_data,
    output logic                      tbl_rd_sec,
    output logic                      tbl_rd_ded,

    // Peers' signatures differ from this node's
    input logic sig_stop,

    // CIOQ scheduler: the mode in effect, a step at every lookup and this node's grant
    input  logic       cioq_on,
    output logic       cioq_step_valid,
    output cioq_step_t cioq_step,
    input  logic       cioq_pick_valid,
    input  cioq_pick_t cioq_pick,

    output logic   match_valid,
    output match_t match,

    output logic active_table,
    output logic active_valid,

    // Signature of the table in force for the current slot's frame
    output sig_t bvn_sig,

    output ev_t ev
);

  localparam int unsigned N = CFG.nodes;
  localparam int unsigned NODE_BITS = node_bits(CFG);
  localparam int unsigned DEPTH = CFG.max_frame;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned STEP_W = NODE_BITS + 1;
  localparam int unsigned LOOKAHEAD = 3;

  // Time of match slot t, stepped by the timer's own rule so that frame ends and epoch switches
  // land exactly where the timer puts them. Only some of its fields are used.
  /* verilator lint_off UNUSEDSIGNAL */
  time_t                  ahead_next;
  time_t                  ahead;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   in_service;
  logic                   role_ahead;
  logic                   lookup_fire;

  // A switch closer than H + N slots to the previous one is skipped, by the span rule of the
  // slot timer
  logic  [LBS_SPAN_W-1:0] min_span_q;
  logic                   switch_allow;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   ahead_skipped;  // counted by the slot timer
  /* verilator lint_on UNUSEDSIGNAL */

  assign switch_allow = slot_time.epoch_span >= min_span_q;

  // Switch fields as the slot timer holds them from the next cycle
  lbs_switch_t switch_ctrl;
  lbs_switch_t switch_seen_q;
  time_t       step_from;

  // The timer takes changed switch fields from ctrl one cycle after they appear there. With
  // four-slot frames an arm accepted in the last cycle of a frame lands in the odd cycle of the
  // lookup for the switch frame's first slot, after its step, so we apply the timer's own rule
  // here a cycle early and step from the fields it is about to take.
  always_comb begin
    switch_ctrl = '{
        armed: ctrl.switch_armed,
        frame: ctrl.switch_frame,
        epoch: ctrl.switch_epoch,
        len: ctrl.switch_len
    };
    step_from = slot_time;
    if (switch_ctrl != switch_seen_q) begin
      step_from.switch_armed = ctrl.switch_armed;
      step_from.switch_frame = ctrl.switch_frame;
      step_from.switch_epoch = ctrl.switch_epoch;
      step_from.switch_len   = ctrl.switch_len;
    end
  end

  lbs_slot_timer_step #(
      .CFG   (CFG),
      .time_t(time_t)
  ) u_ahead (
      .cur         (step_from),
      .step        (STEP_W'(LOOKAHEAD)),
      .switch_allow(switch_allow),
      .next        (ahead_next),
      .skipped     (ahead_skipped)
  );

  // The time of a slot is the same in both its cycles while the node is locked, so the step is
  // taken in the even cycle and registered for the lookup in the odd one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_span_q    <= '0;
      ahead         <= '0;
      switch_seen_q <= '0;
    end else begin
      min_span_q    <= LBS_SPAN_W'(offset_h(CFG, ctrl.lambda)) + LBS_SPAN_W'(N);
      ahead         <= ahead_next;
      switch_seen_q <= switch_ctrl;
    end
  end

  // The input role starts at the first slot of the rejoin frame. The cycle phase is only
  // trusted while the marker is locked, because the timer repeats an odd cycle when it locks to a
  // marker that disagrees with its free-running phase. So we look up only while locked and drop
  // any lookup still in the pipeline in an unlocked cycle, which keeps every match pulse in an
  // even cycle of the phase in force.
  always_comb begin
    in_service = slot_time.node_state == LBS_NODE_IN_SERVICE;
    role_ahead  = in_service && (slot_time.input_enable ||
        (slot_time.rejoin_valid && (ahead.frame == slot_time.rejoin_frame)));
    lookup_fire = slot_time.odd && slot_time.locked;
  end

  // Bank mode and effective ready: the software bit for a frame bank, for a BvN bank also the
  // selector's check, and for a CIOQ bank also the mode in effect and a valid frame length. A
  // bank of mode 3 is never ready. This is the datapath's own view, from its copy of the
  // configuration. The registers show the check's results straight from the check, because this
  // copy reads zero through a datapath reset.
  logic [1:0] bank_bvn;
  logic [1:0] bank_cioq;
  logic [1:0] bank_frame;
  logic [1:0] cioq_len_ok;
  logic [1:0] tbl_ready;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_bvn[b] = ctrl.tbl[b].mode == LBS_TBL_BVN;
      bank_cioq[b] = ctrl.tbl[b].mode == LBS_TBL_CIOQ;
      bank_frame[b] = ctrl.tbl[b].mode == LBS_TBL_FRAME;
      cioq_len_ok[b] = (ctrl.tbl[b].bvn_len[NODE_BITS-1:0] == '0) &&
          (32'(ctrl.tbl[b].bvn_len) >= LBS_CIOQ_MIN_ROUNDS * N) &&
          (32'(ctrl.tbl[b].bvn_len) <= LBS_BVN_MAX_FRAME);
      tbl_ready[b] = ctrl.tbl[b].ready && (bank_frame[b] || (bank_bvn[b] && bank_ready[b]) ||
          (bank_cioq[b] && cioq_on && cioq_len_ok[b]));
    end
  end

  // Bank choice by epoch at every frame start, bank 0 when both qualify. A BvN or CIOQ bank whose
  // frame length is not the one in force leaves the frame without a table.
  logic       sel_valid;
  logic       sel_table;
  logic       sel_bvn;
  logic       sel_cioq;
  logic [1:0] epoch_hit;
  logic [1:0] length_fit;
  logic       start_valid;
  logic       start_table;
  logic       start_bvn;
  logic       start_cioq;
  logic       start_ok;

  // Epoch and CIOQ length compares, made a cycle early from the configuration that ctrl is about
  // to hold and from the time that ahead is about to hold. This keeps them off the paths from ctrl
  // to the steps, so the result is that of ctrl and ahead in every cycle.
  logic [1:0] pick_frame_q;
  logic [1:0] pick_bvn_q;
  logic [1:0] pick_cioq_q;
  logic [1:0] cioq_fit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_frame_q <= '0;
      pick_bvn_q   <= '0;
      pick_cioq_q  <= '0;
      cioq_fit_q   <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        pick_frame_q[b] <= tbl_cfg_next[b].ready && (tbl_cfg_next[b].mode == LBS_TBL_FRAME) &&
            (tbl_cfg_next[b].epoch == ahead_next.epoch);
        pick_bvn_q[b] <= tbl_cfg_next[b].ready && (tbl_cfg_next[b].mode == LBS_TBL_BVN) &&
            (tbl_cfg_next[b].epoch == ahead_next.epoch);
        pick_cioq_q[b] <= tbl_cfg_next[b].ready && (tbl_cfg_next[b].mode == LBS_TBL_CIOQ) &&
            (tbl_cfg_next[b].epoch == ahead_next.epoch) &&
            (tbl_cfg_next[b].bvn_len[NODE_BITS-1:0] == '0) &&
            (32'(tbl_cfg_next[b].bvn_len) >= LBS_CIOQ_MIN_ROUNDS * N) &&
            (32'(tbl_cfg_next[b].bvn_len) <= LBS_BVN_MAX_FRAME);
        cioq_fit_q[b] <= (tbl_cfg_next[b].mode == LBS_TBL_CIOQ) &&
            (tbl_cfg_next[b].bvn_len == ahead_next.frame_len);
      end
    end
  end

  // Each bank's length is compared before the choice, off the path through the bank select
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      epoch_hit[b] = pick_frame_q[b] || (pick_bvn_q[b] && bank_ready[b]) ||
          (pick_cioq_q[b] && cioq_on);
      length_fit[b] = bank_frame[b] || (bank_bvn[b] && (plan[b].tb == ahead.frame_len)) ||
          cioq_fit_q[b];
    end
    start_valid = |epoch_hit;
    start_table = !epoch_hit[0];
    start_bvn   = bank_bvn[start_table];
    start_cioq  = bank_cioq[start_table];
    start_ok    = start_valid && length_fit[start_table];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
      sel_table <= 1'b0;
      sel_bvn   <= 1'b0;
      sel_cioq  <= 1'b0;
    end else if (lookup_fire && ahead.frame_start) begin
      sel_valid <= start_ok;
      if (start_ok) begin
        sel_table <= start_table;
        sel_bvn   <= start_bvn;
        sel_cioq  <= start_cioq;
      end
    end
  end

  assign active_table = sel_table;
  assign active_valid = sel_valid;

  // Input stage stops, each kept with the first slot of the epoch it stops, so the next epoch
  // starts clean
  logic                  ded_stop_q;
  logic [LBS_SLOT_W-1:0] ded_stop_slot_q;
  logic                  sig_stop_q;
  logic [LBS_SLOT_W-1:0] sig_stop_slot_q;
  logic                  stopped;

  assign stopped = (ded_stop_q && (ded_stop_slot_q == ahead.epoch_slot)) ||
      (sig_stop_q && (sig_stop_slot_q == ahead.epoch_slot));

  // Lookup: a frame bank's word is read from the RAM, a BvN bank's entry comes from the selector
  // and a CIOQ bank's from the scheduler. The frame read claims the port from the pick and the
  // mode alone, which keeps the role and stop checks off the RAM address path.
  logic                 use_valid;
  logic                 use_table;
  logic                 use_bvn;
  logic                 use_cioq;
  logic [NODE_BITS-1:0] ahead_mid;
  logic                 frame_read;
  logic [     ADDR_W:0] frame_addr;
  logic                 lookup_ok;

  always_comb begin
    use_valid = ahead.frame_start ? start_ok : sel_valid;
    use_table = ahead.frame_start ? start_table : sel_table;
    use_bvn = ahead.frame_start ? start_bvn : sel_bvn;
    use_cioq = ahead.frame_start ? start_cioq : sel_cioq;
    ahead_mid = NODE_BITS'(-ahead.slot[NODE_BITS-1:0]);

    frame_read = lookup_fire && (32'(ahead.pos) < DEPTH) &&
        (ahead.frame_start ? (start_valid && bank_frame[start_table]) : (sel_valid && !sel_bvn &&
        !sel_cioq));
    frame_addr = {use_table, ahead.pos[ADDR_W-1:0]};
    lookup_ok = use_valid && role_ahead && !stopped &&
        (use_bvn || use_cioq || (32'(ahead.pos) < DEPTH));

    step_valid = lookup_fire && use_valid && use_bvn;
    step = '0;
    step.restart = ahead.frame_start;
    step.bank = use_table;
    step.pos = ahead.pos;
    step.excluded = plan[use_table].excluded[ahead_mid];

    // Every lookup steps the CIOQ scheduler, which keeps its counts across frames of any mode
    cioq_step_valid = lookup_fire;
    cioq_step = '0;
    cioq_step.mslot = ahead.slot;
    cioq_step.frame_start = ahead.frame_start;
    cioq_step.frame_end = 32'(ahead.pos) + 1 == 32'(ahead.frame_len);
    // A CIOQ bank's fit is its own length compare, so the BvN compare stays off the step
    cioq_step.active = ahead.frame_start ? (start_valid && cioq_fit_q[start_table]) :
        (sel_valid && sel_cioq);
    cioq_step.excluded = cioq_step.active ? ctrl.tbl[use_table].excluded : '0;
  end

  // Lookup pipeline. A pick error stops the lookup made in its own cycle too, which would
  // otherwise match once more when it restarts a frame.
  logic                   stop_now;
  logic                   read_valid;
  logic [ LBS_SLOT_W-1:0] read_slot;
  logic [LBS_EPOCH_W-1:0] read_epoch;
  logic [ LBS_SLOT_W-1:0] read_epoch_slot;
  logic                   read_ok;
  logic                   read_bvn;
  logic                   read_cioq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid      <= 1'b0;
      read_slot       <= '0;
      read_epoch      <= '0;
      read_epoch_slot <= '0;
      read_ok         <= 1'b0;
      read_bvn        <= 1'b0;
      read_cioq       <= 1'b0;
    end else begin
      read_valid <= lookup_fire;
      if (lookup_fire) begin
        read_slot <= ahead.slot;
        read_epoch <= ahead.epoch;
        read_epoch_slot <= ahead.epoch_slot;
        read_ok <= lookup_ok && !stop_now;
        read_bvn <= use_bvn;
        read_cioq <= use_cioq;
      end
    end
  end

  // Schedule RAM, both banks, shared with the selector
  logic                                wr_refused;
  logic                                ram_we;
  logic           [          ADDR_W:0] ram_waddr;
  logic                                frame_word_valid;
  logic           [LBS_TBL_WORD_W-1:0] word;
  logic                                word_sec;
  logic                                word_ded;
  lbs_tbl_entry_t                      frame_word;

  // A write also loses to a bank being picked in the same cycle.
  assign wr_refused = tbl_wr_valid && ((sel_valid && (tbl_wr.table_sel == sel_table)) ||
      (lookup_fire && ahead.frame_start && start_ok && (tbl_wr.table_sel == start_table)));
  assign ram_we = tbl_wr_valid && !wr_refused && (32'(tbl_wr.addr) < DEPTH);

  // A refused write leaves its bank as it was, so we drop its clear and a BvN bank in use keeps
  // running.
  logic [1:0] refused_bank;

  assign refused_bank = wr_refused ? (2'b01 << tbl_wr.table_sel) : 2'b00;
  assign bank_clear = tbl_clear & ~refused_bank;

  assign ram_waddr = {tbl_wr.table_sel, tbl_wr.addr[ADDR_W-1:0]};

  lbs_sched_tbl_ram #(
      .CFG(CFG)
  ) u_ram (
      .clk        (clk),
      .por_n      (por_n),
      .wr_en      (ram_we),
      .wr_addr    (ram_waddr),
      .wr_word    (tbl_wr.word),
      .frame_read (frame_read),
      .frame_addr (frame_addr),
      .frame_valid(frame_word_valid),
      .sel_req    (tbl_rd_req),
      .sel_addr   (tbl_rd_addr),
      .sel_gnt    (tbl_rd_gnt),
      .sel_valid  (tbl_rd_valid),
      .rd_data    (word),
      .rd_sec     (word_sec),
      .rd_ded     (word_ded)
  );

  assign tbl_rd_data = word;
  assign tbl_rd_sec  = word_sec;
  assign tbl_rd_ded  = word_ded;
  assign frame_word  = frame_entry(word);

  logic                   mask_valid;
  logic [ LBS_SLOT_W-1:0] mask_slot;
  logic [LBS_EPOCH_W-1:0] mask_epoch;
  logic [ LBS_SLOT_W-1:0] mask_epoch_slot;
  logic                   mask_ok;
  logic                   mask_bvn;
  logic                   mask_cioq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_valid      <= 1'b0;
      mask_slot       <= '0;
      mask_epoch      <= '0;
      mask_epoch_slot <= '0;
      mask_ok         <= 1'b0;
      mask_bvn        <= 1'b0;
      mask_cioq       <= 1'b0;
    end else begin
      mask_valid <= read_valid && slot_time.locked;
      if (read_valid) begin
        mask_slot       <= read_slot;
        mask_epoch      <= read_epoch;
        mask_epoch_slot <= read_epoch_slot;
        mask_ok         <= read_ok;
        mask_bvn        <= read_bvn;
        mask_cioq       <= read_cioq;
      end
    end
  end

  // Entry of the slot: the selector's pick, the scheduler's grant for this very slot, or the
  // frame word unless it is uncorrectable
  logic                  entry_valid;
  logic [LBS_NODE_W-1:0] entry_out;

  always_comb begin
    if (mask_bvn) begin
      entry_valid = pick_valid && pick.used && pick.valid && !pick.err;
      entry_out   = pick.out;
    end else if (mask_cioq) begin
      entry_valid = cioq_pick_valid && cioq_pick.valid && (cioq_pick.mslot == mask_slot);
      entry_out   = cioq_pick.out;
    end else begin
      entry_valid = frame_word_valid && frame_word.valid && !word_ded;
      entry_out   = frame_word.out;
    end
  end

  // Masks: output and intermediate up at this node, and the output not reported fenced by the
  // intermediate. The node itself is always up.
  logic [        N-1:0] node_up;
  logic [NODE_BITS-1:0] out_node;
  logic [NODE_BITS-1:0] mid_node;
  logic                 entry_ok;

  always_comb begin
    for (int n = 0; n < N; n++) begin
      node_up[n] = peer_state[n] == LBS_PEER_UP;
    end
    node_up[ctrl.node_id[NODE_BITS-1:0]] = 1'b1;

    out_node = entry_out[NODE_BITS-1:0];
    mid_node = NODE_BITS'(-mask_slot[NODE_BITS-1:0]);
    entry_ok = mask_ok && entry_valid && (LBS_NODE_W'(out_node) == entry_out) &&
        node_up[out_node] && node_up[mid_node] && !fence_view[mid_node][out_node];
  end

  logic   match_q_valid;
  match_t match_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q_valid <= 1'b0;
      match_q       <= '0;
    end else begin
      match_q_valid <= mask_valid && slot_time.locked;
      if (mask_valid) begin
        match_q.mslot <= mask_slot;
        match_q.epoch <= mask_epoch;
        match_q.valid <= entry_ok;
        match_q.cioq  <= mask_cioq;
        match_q.out   <= entry_out;
      end
    end
  end

  // A node that leaves service between lookup and match matches nothing.
  always_comb begin
    match_valid = match_q_valid;
    match       = match_q;
    match.valid = match_q.valid && in_service;
  end

  // Stop triggers. A pick error counts only for a slot the input stage would have used, because
  // after a jump in time the selector runs without a restart until the next frame, where the
  // input role starts again. The selector flags an uncorrectable fetched entry together with the
  // pick that would have used it, so both belong to the slot in the mask stage. A register reset
  // takes the plan away at the lift, where the cleared enable takes the node out of service a
  // cycle before the selector's first pick without a plan, so only a node in service stops.
  logic pick_stop;
  logic fetch_stop;
  logic ded_trigger;
  logic ded_new;
  logic sig_stop_in_q;
  logic sig_trigger;
  logic sig_new;

  always_comb begin
    pick_stop = mask_bvn && mask_ok && pick_valid && pick.err && in_service;
    fetch_stop = bvn_ev.ded && mask_bvn && in_service;
    ded_trigger = pick_stop || fetch_stop;
    stop_now = ded_trigger && (mask_epoch_slot == ahead.epoch_slot);
    ded_new = ded_trigger && !(ded_stop_q && (ded_stop_slot_q == mask_epoch_slot));
    sig_trigger = sig_stop && !sig_stop_in_q;
    sig_new = sig_trigger && !(sig_stop_q && (sig_stop_slot_q == slot_time.epoch_slot));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ded_stop_q      <= 1'b0;
      ded_stop_slot_q <= '0;
      sig_stop_q      <= 1'b0;
      sig_stop_slot_q <= '0;
      sig_stop_in_q   <= 1'b0;
    end else begin
      sig_stop_in_q <= sig_stop;
      if (ded_new) begin
        ded_stop_q      <= 1'b1;
        ded_stop_slot_q <= mask_epoch_slot;
      end
      if (sig_new) begin
        sig_stop_q      <= 1'b1;
        sig_stop_slot_q <= slot_time.epoch_slot;
      end
    end
  end

  // Table of the current slot's frame, taken over from the look-ahead when the slot timer reaches
  // that frame
  logic                   next_valid;
  logic                   next_bvn;
  logic                   next_table;
  logic [LBS_EPOCH_W-1:0] next_epoch;
  logic [LBS_FRAME_W-1:0] next_frame;
  logic                   cur_bvn;
  logic                   cur_table;
  logic [LBS_EPOCH_W-1:0] cur_epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
      next_bvn   <= 1'b0;
      next_table <= 1'b0;
      next_epoch <= '0;
      next_frame <= '0;
      cur_bvn    <= 1'b0;
      cur_table  <= 1'b0;
      cur_epoch  <= '0;
      bvn_sig    <= '0;
    end else begin
      if (lookup_fire && ahead.frame_start) begin
        next_valid <= 1'b1;
        next_bvn   <= start_ok && start_bvn;
        next_table <= start_table;
        next_epoch <= ahead.epoch;
        next_frame <= ahead.frame;
      end
      if (next_valid && (slot_time.frame == next_frame)) begin
        cur_bvn   <= next_bvn;
        cur_table <= next_table;
        cur_epoch <= next_epoch;
      end
      bvn_sig.valid <= cur_bvn && bank_bvn[cur_table] && tbl_ready[cur_table];
      bvn_sig.epoch <= cur_epoch;
      bvn_sig.sig   <= plan[cur_table].sig;
    end
  end

  // Events. A miss counts once per frame, at its first lookup. A frame word with an uncorrectable
  // error and a stop by a BvN table error both count as bvn_ded; when they meet, the stop is
  // counted a cycle later. The check's refusals are not among them, because the registers take
  // those from the register domain.
  ev_t  ev_next;
  logic frame_ded;
  logic ded_pending_q;

  assign frame_ded = frame_word_valid && word_ded;

  always_comb begin
    ev_next = '0;
    ev_next.table_miss = lookup_fire && ahead.frame_start && !start_ok && in_service && ctrl.enable;
    ev_next.epoch_switch  = lookup_fire && in_service && ahead.frame_start &&
        (ahead.epoch_slot != slot_time.epoch_slot);
    ev_next.write_refused = wr_refused;
    ev_next.bvn_sec = word_sec;
    ev_next.bvn_ded = frame_ded || ded_new || ded_pending_q;
    ev_next.sig_stop = sig_new;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev            <= '0;
      ded_pending_q <= 1'b0;
    end else begin
      ev            <= ev_next;
      ded_pending_q <= frame_ded && ded_new;
    end
  end

`ifndef SYNTHESIS
  a_lookup_locked :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_time.locked |=> !match_valid [* 3]);
  a_match_even :
  assert property (@(posedge clk) disable iff (!rst_n) match_valid |-> !slot_time.odd);
  a_match_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) match_valid |=> !match_valid);
  a_match_out_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_valid && match.valid |-> 32'(match.out) < N);
  a_write_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_wr_valid |-> tbl_clear[tbl_wr.table_sel]);
  a_no_write_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_we |-> !(sel_valid && tbl_wr.table_sel == sel_table));
  // Changed switch fields reach the timer in the next cycle, as the look-ahead assumes
  lbs_switch_t timer_switch;

  assign timer_switch = '{
          armed: slot_time.switch_armed,
          frame: slot_time.switch_frame,
          epoch: slot_time.switch_epoch,
          len: slot_time.switch_len
      };

  a_switch_mirror :
  assert property (@(posedge clk) disable iff (!rst_n)
      switch_ctrl != switch_seen_q |=> timer_switch == $past(
      switch_ctrl
  ));
  a_match_has_table :
  assert property (@(posedge clk) disable iff (!rst_n) match_valid && match.valid |-> $past(
      mask_ok, 1
  ));

  // Selector steps and picks
  logic [1:0] step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_q <= '0;
    else step_q <= {step_q[0], step_valid};
  end

  a_step_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |=> !step_valid);
  a_pick_timing :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid == step_q[1]);
  a_pick_bvn_frame :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> mask_bvn);
  a_restart_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid && step.restart |-> ahead.pos == '0);

  // Read port
  a_port_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_read && tbl_rd_req && tbl_rd_gnt));
  a_bvn_slot_granted :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> tbl_rd_gnt);
  a_no_frame_word_in_bvn_slot :
  assert property (@(posedge clk) disable iff (!rst_n) mask_bvn && step_q[1] |-> !frame_word_valid);
  a_frame_ded_no_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_ded && !mask_bvn |=> !(match_valid && match.valid));
  a_ded_pending_drains :
  assert property (@(posedge clk) disable iff (!rst_n) ded_pending_q |-> !(frame_ded && ded_new));

  // CIOQ steps and grants
  a_cioq_step_every_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) cioq_step_valid == lookup_fire);
  a_cioq_active_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      cioq_step_valid && cioq_step.active |-> !step_valid && !frame_read);
  a_cioq_pick_for_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_valid && mask_cioq && cioq_pick_valid |-> cioq_pick.mslot == mask_slot);
  a_cioq_match_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_valid && match.valid && match.cioq |-> $past(
      cioq_pick_valid && cioq_pick.valid, 1
  ));
  a_cioq_ready_on :
  assert property (@(posedge clk) disable iff (!rst_n) (tbl_ready & bank_cioq) != '0 |-> cioq_on);

  // Early bank qualification. At the edge where the reset ends, ctrl stays cleared like the
  // compares made from tbl_cfg_next, so the check starts from a cycle sampled out of reset.
  a_cfg_next :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> ctrl.tbl == $past(tbl_cfg_next));
  for (genvar b = 0; b < 2; b++) begin : g_early_pick
    a_epoch_hit_early :
    assert property (@(posedge clk) disable iff (!rst_n)
        1'b1 |=> epoch_hit[b] == (tbl_ready[b] && (ctrl.tbl[b].epoch == ahead.epoch)));
    a_cioq_fit_early :
    assert property (@(posedge clk) disable iff (!rst_n)
        1'b1 |=> cioq_fit_q[b] == (bank_cioq[b] && (ctrl.tbl[b].bvn_len == ahead.frame_len)));
  end
`endif

endmodule
