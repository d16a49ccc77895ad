// Slot, frame and epoch time base, locked to the receive marker. The marker fixes the cycle
// phase, the source of a good cell gives the slot number modulo N, and the full timing is then
// loaded from one good status cell of a peer in service and brought up to date in steps of up to
// N slots. A node entering service announces the frame at which every node marks it up, and its
// input role starts at that frame. When most peers disagree with it, the node takes the slot
// phase from the cell that tipped the count and goes back to syncing at once.
module lbs_slot_timer
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter type ctrl_t = lbs_ctrl_t,
    parameter type time_t = lbs_time_t,
    parameter type rx_good_t = lbs_rx_good_t,
    parameter type ev_t = lbs_timer_ev_t
) (
    input logic clk,
    input logic rst_n,

    // Only the node, latency, enable, master, cold-start and switch fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Every unit of the node has initialized its RAMs
    input logic init_done,

    input logic fab_rx_sos,

    // The fence vector and rejoin fields of a status cell are not timing
    input logic     rx_good_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input rx_good_t rx_good,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     misalign,

    output time_t slot_time,
    output ev_t   ev
);

  localparam int unsigned N = CFG.nodes;
  localparam int unsigned NODE_BITS = node_bits(CFG);
  localparam int unsigned STEP_W = NODE_BITS + 1;
  localparam int unsigned COUNT_W = NODE_BITS + 2;
  localparam int unsigned DEFICIT_W = LBS_LAMBDA_W + 2;
  localparam int unsigned PRIME_W = 2;
  localparam int unsigned QUIET_W = 9;
  localparam int unsigned ECHO_W = LBS_LAMBDA_W + 2;
  localparam int unsigned FRAME_HALF_W = LBS_FRAME_W / 2;
  localparam logic [COUNT_W-1:0] ONE_ROUND = COUNT_W'(N);
  // Two slots more, as the first syncing status cell leaves a slot or two after the count is set
  localparam logic [COUNT_W-1:0] MIN_SYNC = COUNT_W'(N + 2);
  localparam logic [COUNT_W-1:0] TWO_ROUNDS = COUNT_W'(2 * N);

  // Timing state
  time_t                              cur_q;
  time_t                              cur_next;
  time_t                              cur_stepped;
  time_t                              shadow_q;
  time_t                              shadow_next;
  time_t                              shadow_stepped;
  time_t                              shadow_plus_one;
  time_t                              cold;
  time_t                              learned;
  logic                               cur_jump;

  lbs_node_state_e                    state_q;
  lbs_node_state_e                    state_next;

  // Fabric latency, registered to keep the configuration port off the 48-bit subtracts
  logic            [LBS_LAMBDA_W-1:0] lambda_q;

  // Marker phase
  logic                               sos_q;
  logic                               locked_q;
  logic                               locked_next;
  logic                               slot_fault_q;
  logic                               slot_fault_next;
  logic                               prev_fault_q;
  logic                               prev_fault_next;
  logic                               lost_q;
  logic                               lost_next;
  logic                               lose;
  logic                               odd_next;
  logic                               boundary;
  logic                               drift;
  logic                               relocked;

  // Quiet time after reset, syncing and listening
  logic            [     QUIET_W-1:0] quiet_q;
  logic            [     QUIET_W-1:0] quiet_limit;
  logic                               quiet_done;
  logic            [      ECHO_W-1:0] echo_q;
  logic                               echo_done;
  logic            [     COUNT_W-1:0] sync_slots_q;
  logic            [     COUNT_W-1:0] sync_slots_next;
  logic            [     COUNT_W-1:0] listen_q;
  logic            [     COUNT_W-1:0] listen_next;
  logic            [     COUNT_W-1:0] silent_q;
  logic            [     COUNT_W-1:0] silent_next;
  logic                               master;
  logic                               provisional_q;
  logic                               provisional_next;

  // Timing load and rejoin
  logic                               catching_q;
  logic                               catching_next;
  logic                               finishing_q;
  logic                               finishing_next;
  logic                               epoch_fix_q;
  logic                               epoch_fix_next;
  logic            [  LBS_SLOT_W-1:0] epoch_start_fix;
  logic                               entering_q;
  logic                               entering_next;
  logic            [   DEFICIT_W-1:0] deficit_q;
  logic            [   DEFICIT_W-1:0] deficit_next;
  logic            [   DEFICIT_W-1:0] deficit_sum;
  logic            [      STEP_W-1:0] shadow_step;
  logic            [     PRIME_W-1:0] prime_q;
  logic            [     PRIME_W-1:0] prime_next;
  logic            [   LBS_AGE_W-1:0] diff_low_q;
  logic                               diff_big_q;
  logic            [  LBS_SLOT_W/2:0] diff_half;
  logic            [  LBS_SLOT_W/2:0] diff_half_q;
  logic            [LBS_SLOT_W/2-1:0] diff_upper;
  logic            [     LBS_AGE_W:0] span_sum;
  logic            [  LBS_FLEN_W-1:0] frame_rest_q;
  logic                               rest_big;
  logic                               input_enable_q;
  logic                               input_enable_next;
  logic                               reset_flag_q;
  logic                               reset_flag_next;
  logic                               rejoin_valid_q;
  logic                               rejoin_valid_next;
  logic            [ LBS_FRAME_W-1:0] rejoin_frame_q;
  logic            [ LBS_FRAME_W-1:0] rejoin_frame_next;
  logic                               rejoin_due_q;
  logic            [ LBS_FRAME_W-1:0] rejoin_lead;
  logic                               in_service_event;

  // Switches
  logic                               allow_live;
  logic                               allow_shadow;
  logic            [  LBS_SPAN_W-1:0] min_epoch_len_q;
  logic                               skipped_live;
  logic                               skipped_shadow;
  logic                               skipped_finish;
  logic                               skipped_late;
  logic            [ LBS_FRAME_W-1:0] switch_ahead;
  logic            [  FRAME_HALF_W:0] ahead_low;
  logic            [FRAME_HALF_W-1:0] ahead_high;
  logic            [FRAME_HALF_W-1:0] ahead_high_borrow;
  lbs_switch_t                        switch_ctrl;
  lbs_switch_t                        switch_seen_q;

  // Learning from good cells
  logic                               heard_status;
  logic                               status_usable;
  logic            [   NODE_BITS-1:0] rx_low;
  logic            [   NODE_BITS-1:0] phase_low;
  time_t                              phased;
  logic                               go_unlocked;

  // A slot count less a short amount (an age or the fabric latency). The subtract works on the
  // low bits and a borrow picks the decremented upper bits, which keeps a 48-bit carry chain off
  // the loads of the shadow and the live time.
  function automatic logic [LBS_SLOT_W-1:0] slot_back(logic [LBS_SLOT_W-1:0] slot,
                                                      logic [LBS_AGE_W-1:0] amount);
    logic [LBS_AGE_W:0] low;
    low = {1'b0, slot[LBS_AGE_W-1:0]} - {1'b0, amount};
    return {
      low[LBS_AGE_W] ? slot[LBS_SLOT_W-1:LBS_AGE_W] - 1'b1 : slot[LBS_SLOT_W-1:LBS_AGE_W],
      low[LBS_AGE_W-1:0]
    };
  endfunction

  // A slot count less the fabric latency. Each upper bit toggles on the borrow when every upper
  // bit below it is clear, so the phase reload gets no 48-bit borrow chain.
  function automatic logic [LBS_SLOT_W-1:0] slot_less_lambda(logic [LBS_SLOT_W-1:0] slot,
                                                             logic [LBS_LAMBDA_W-1:0] amount);
    logic [LBS_LAMBDA_W:0] low;
    logic [LBS_SLOT_W-1:0] below;
    logic [LBS_SLOT_W-1:0] result;
    low = {1'b0, slot[LBS_LAMBDA_W-1:0]} - {1'b0, amount};
    result = slot;
    result[LBS_LAMBDA_W-1:0] = low[LBS_LAMBDA_W-1:0];
    for (int unsigned i = LBS_LAMBDA_W; i < LBS_SLOT_W; i++) begin
      below = (LBS_SLOT_W'(1) << i) - (LBS_SLOT_W'(1) << LBS_LAMBDA_W);
      result[i] = slot[i] ^ (low[LBS_LAMBDA_W] && ((slot & below) == '0));
    end
    return result;
  endfunction

  // Spans saturate, so a frame length only needs its low bits and a flag for the rest
  function automatic logic [LBS_SPAN_W-1:0] span_of(logic [LBS_FLEN_W-1:0] len);
    return (len[LBS_FLEN_W-1:LBS_SPAN_W] != '0) ? '1 : len[LBS_SPAN_W-1:0];
  endfunction

  // Marker phase. The marker is registered at the port, so sos_q shows the previous cycle. A
  // slot is faulty when its even cycle has no marker (known in its odd cycle) or its odd cycle
  // has one (known in the next even cycle), and the second faulty slot in a row loses the lock.
  always_comb begin
    locked_next     = locked_q;
    slot_fault_next = slot_fault_q;
    prev_fault_next = prev_fault_q;
    lost_next       = lost_q;
    odd_next        = !cur_q.odd;
    drift           = 1'b0;
    lose            = 1'b0;
    relocked        = 1'b0;
    if (!locked_q) begin
      if (sos_q) begin
        locked_next     = 1'b1;
        odd_next        = 1'b0;
        slot_fault_next = 1'b0;
        prev_fault_next = 1'b0;
        lost_next       = 1'b0;
        relocked        = lost_q;
      end
    end else if (cur_q.odd) begin
      if (!sos_q) begin
        drift           = 1'b1;
        lose            = prev_fault_q;
        slot_fault_next = 1'b1;
      end
    end else begin
      drift           = sos_q && !slot_fault_q;
      lose            = drift && prev_fault_q;
      prev_fault_next = slot_fault_q || sos_q;
      slot_fault_next = 1'b0;
    end
    if (lose) begin
      locked_next = 1'b0;
      lost_next   = 1'b1;
    end
    boundary = !odd_next;
  end

  // Steps of the live time and of the catch-up copy
  always_comb begin
    // The catch-up step is taken from the registered deficit, so the marker stays off the
    // shadow's adders, and this cycle's boundary is left for the next step
    deficit_sum  = deficit_q + DEFICIT_W'(boundary);
    shadow_step  = (deficit_q > DEFICIT_W'(N)) ? STEP_W'(N) : STEP_W'(deficit_q);
    allow_live   = cur_q.epoch_span >= min_epoch_len_q;
    allow_shadow = shadow_q.epoch_span >= min_epoch_len_q;
  end

  // The live time takes a one-slot step from its registers, and the marker only picks it
  lbs_slot_timer_step #(
      .CFG     (CFG),
      .time_t  (time_t),
      .MAX_STEP(1)
  ) u_step_live (
      .cur         (cur_q),
      .step        (STEP_W'(1)),
      .switch_allow(allow_live),
      .next        (cur_stepped),
      .skipped     (skipped_live)
  );

  // A switch inside a catch-up step leaves the epoch's first slot to the next cycle, which takes
  // it from the slot and the age and so keeps a 48-bit add off the step
  lbs_slot_timer_step #(
      .CFG             (CFG),
      .time_t          (time_t),
      .DEFER_EPOCH_SLOT(1'b1)
  ) u_step_shadow (
      .cur         (shadow_q),
      .step        (shadow_step),
      .switch_allow(allow_shadow),
      .next        (shadow_stepped),
      .skipped     (skipped_shadow)
  );

  // The caught-up copy becomes the live time through a one-slot step, like the live time's own
  lbs_slot_timer_step #(
      .CFG     (CFG),
      .time_t  (time_t),
      .MAX_STEP(1)
  ) u_step_finish (
      .cur         (shadow_q),
      .step        (STEP_W'(1)),
      .switch_allow(allow_shadow),
      .next        (shadow_plus_one),
      .skipped     (skipped_finish)
  );

  // Cold start and status-cell timing
  always_comb begin
    cold = '0;
    cold.rx_slot = LBS_SLOT_W'(0) - LBS_SLOT_W'(lambda_q);
    cold.frame_len = ctrl.cold_frame_len;
    cold.epoch = ctrl.cold_epoch;
    cold.prev_epoch = ctrl.cold_epoch;
    cold.epoch_span = span_of(ctrl.cold_frame_len);
    cold.frame_start = 1'b1;

    learned = '0;
    learned.slot = rx_good.status.slot;
    learned.rx_slot = slot_back(rx_good.status.slot, LBS_AGE_W'(lambda_q));
    learned.frame = rx_good.status.frame;
    learned.pos = rx_good.status.pos;
    learned.frame_len = rx_good.status.frame_len;
    learned.epoch = rx_good.status.epoch;
    learned.prev_epoch = rx_good.status.prev_epoch;
    learned.epoch_slot = rx_good.status.epoch_slot;
    learned.switch_armed = rx_good.status.switch_armed;
    learned.switch_frame = rx_good.status.switch_frame;
    learned.switch_epoch = rx_good.status.switch_epoch;
    learned.switch_len = rx_good.status.switch_len;
    learned.frame_start = (rx_good.status.pos == '0);

    heard_status = rx_good_valid && rx_good.is_status &&
        (rx_good.status.node_state == LBS_NODE_IN_SERVICE);
    status_usable = heard_status && (rx_good.status.frame_len >= LBS_FLEN_W'(N)) &&
        (rx_good.status.frame_len <= LBS_FLEN_W'(LBS_BVN_MAX_FRAME)) &&
        (LBS_FLEN_W'(rx_good.status.pos) < rx_good.status.frame_len);

    // Receive slot of this cycle, modulo N, from the source of a cell two cycles old
    rx_low = ctrl.node_id[NODE_BITS-1:0] - rx_good.src[NODE_BITS-1:0] + NODE_BITS'(1);

    switch_ctrl = '{
        armed: ctrl.switch_armed,
        frame: ctrl.switch_frame,
        epoch: ctrl.switch_epoch,
        len: ctrl.switch_len
    };
    // Switch lead in carry-select halves. As one subtract, synthesis built a ripple chain that
    // missed the clock through the rejoin choice.
    ahead_low = {1'b0, cur_q.switch_frame[FRAME_HALF_W-1:0]} -
        {1'b0, cur_q.frame[FRAME_HALF_W-1:0]};
    ahead_high = cur_q.switch_frame[LBS_FRAME_W-1:FRAME_HALF_W] -
        cur_q.frame[LBS_FRAME_W-1:FRAME_HALF_W];
    ahead_high_borrow = cur_q.switch_frame[LBS_FRAME_W-1:FRAME_HALF_W] +
        ~cur_q.frame[LBS_FRAME_W-1:FRAME_HALF_W];
    switch_ahead = {
      ahead_low[FRAME_HALF_W] ? ahead_high_borrow : ahead_high, ahead_low[FRAME_HALF_W-1:0]
    };
    skipped_late = cur_q.switch_armed && (state_q == LBS_NODE_IN_SERVICE) &&
        ((switch_ahead == '0) || switch_ahead[LBS_FRAME_W-1]);

    // Rejoin lead in frames: 3 + ceil((lambda + 16) / N)
    rejoin_lead = LBS_FRAME_W'(3) +
        LBS_FRAME_W'((LBS_FRAME_W'(lambda_q) + LBS_FRAME_W'(16 + N - 1)) >> NODE_BITS);

    quiet_limit = QUIET_W'(2 * (2 * N + 4)) + QUIET_W'({lambda_q, 1'b0});
    quiet_done = (quiet_q >= quiet_limit);
    echo_done = (echo_q == '0);
    master = ctrl.master_start;
  end

  // Slot phase from a received cell, for a relock or a slip. Only the low bits of the transmit
  // count are known, and we move the frame position with them and put the receive count exactly
  // lambda behind. Frame starts then stay on round boundaries and the two counts stay in the same
  // round until the timing is learned, which the CIOQ scheduler's window and apply decodes need.
  always_comb begin
    phase_low = rx_low + NODE_BITS'(boundary) + NODE_BITS'(lambda_q);
    phased = boundary ? cur_stepped : cur_q;
    phased.odd = odd_next;
    phased.slot[NODE_BITS-1:0] = phase_low;
    phased.rx_slot = slot_less_lambda(phased.slot, lambda_q);
    phased.pos[NODE_BITS-1:0] = phase_low;
    phased.frame_start = phased.pos == '0;
  end

  // Rejoin frame. The lead above is a budget in slots for the announcement to reach every peer,
  // counted in frames of N slots. In longer frames we take the first frame start at least that
  // many slots away, and short frames keep the lead in frames unless a switch to long frames
  // comes first.
  logic [ LBS_FLEN_W-1:0] rejoin_slots_q;
  logic [ LBS_FLEN_W-1:0] frame_room;
  logic                   next_frame_long;
  logic                   switch_to_long;
  logic [LBS_FRAME_W-1:0] rejoin_pick;

  always_comb begin
    frame_room = cur_q.frame_len - LBS_FLEN_W'(cur_q.pos);

    // A switch at the next frame start can make that frame short. The epoch's span only grows
    // until its switch, so a switch allowed now is never skipped.
    next_frame_long = (cur_q.frame_len >= rejoin_slots_q) &&
        !(cur_q.switch_armed && allow_live && (switch_ahead == LBS_FRAME_W'(1)) &&
          (cur_q.switch_len < rejoin_slots_q));

    switch_to_long = cur_q.switch_armed && allow_live && (switch_ahead != '0) &&
        (switch_ahead < rejoin_lead) && (cur_q.switch_len >= rejoin_slots_q);

    if (frame_room >= rejoin_slots_q) rejoin_pick = cur_q.frame + LBS_FRAME_W'(1);
    else if (next_frame_long) rejoin_pick = cur_q.frame + LBS_FRAME_W'(2);
    else if (switch_to_long) rejoin_pick = cur_q.switch_frame + LBS_FRAME_W'(1);
    else rejoin_pick = cur_q.frame + rejoin_lead;
  end

  // Node state
  always_comb begin
    cur_next = boundary ? cur_stepped : cur_q;
    cur_next.odd = odd_next;
    cur_jump = 1'b0;
    shadow_next = shadow_q;
    state_next = state_q;
    provisional_next = provisional_q;
    deficit_next = deficit_q;
    catching_next = catching_q;
    finishing_next = 1'b0;
    epoch_fix_next = 1'b0;
    epoch_start_fix = slot_back(shadow_q.slot, shadow_q.epoch_age);
    prime_next = prime_q;
    entering_next = 1'b0;
    input_enable_next = input_enable_q;
    reset_flag_next = reset_flag_q;
    rejoin_valid_next = rejoin_valid_q;
    rejoin_frame_next = rejoin_frame_q;
    in_service_event = 1'b0;
    rest_big = frame_rest_q[LBS_FLEN_W-1:LBS_AGE_W] != '0;
    span_sum = (LBS_AGE_W + 1)'(diff_low_q) + (LBS_AGE_W + 1)'(frame_rest_q[LBS_AGE_W-1:0]);

    unique case (state_q)
      LBS_NODE_UNLOCKED: begin
        // After a marker move one of our own second-stage cells can come back through the
        // loopback slot in an even cycle, and its src is not the sender. Until our last cells
        // are back we take the slot phase from status cells only.
        if (locked_q && ctrl.enable && quiet_done && rx_good_valid &&
            (rx_good.is_status || echo_done)) begin
          cur_next = phased;
          cur_jump = 1'b1;
          state_next = LBS_NODE_SYNCING;
          provisional_next = 1'b0;
        end else if (locked_q && ctrl.enable && quiet_done && master) begin
          // Nobody sends yet, so the master sends syncing status cells on a provisional slot
          // count. The receive checks stay those of an unlocked node until a good cell, its own
          // included, gives the slot phase.
          provisional_next = 1'b1;
        end
      end
      LBS_NODE_SYNCING: begin
        if (entering_q) begin
          state_next        = LBS_NODE_IN_SERVICE;
          rejoin_valid_next = 1'b1;
          rejoin_frame_next = rejoin_pick;
          reset_flag_next   = 1'b0;
          in_service_event  = 1'b1;
        end else if (catching_q && (prime_q != '0)) begin
          // Three cycles to find the loaded epoch's age and span before the first step
          prime_next   = prime_q - 1'b1;
          deficit_next = deficit_sum;
          if (prime_q == PRIME_W'(1)) begin
            shadow_next.epoch_age = diff_big_q ? '1 : diff_low_q;
            shadow_next.epoch_span = (diff_big_q || rest_big ||
                                      (span_sum[LBS_AGE_W:LBS_SPAN_W] != '0)) ?
                '1 : span_sum[LBS_SPAN_W-1:0];
          end
        end else if (finishing_q) begin
          cur_next = boundary ? shadow_plus_one : shadow_q;
          if (epoch_fix_q) cur_next.epoch_slot = epoch_start_fix;
          cur_next.odd  = odd_next;
          cur_jump      = 1'b1;
          catching_next = 1'b0;
          entering_next = 1'b1;
        end else if (catching_q) begin
          shadow_next = shadow_stepped;
          if (epoch_fix_q) shadow_next.epoch_slot = epoch_start_fix;
          epoch_fix_next = shadow_q.switch_armed && !shadow_stepped.switch_armed && !skipped_shadow;
          deficit_next = deficit_sum - DEFICIT_W'(shadow_step);
          finishing_next = (deficit_q <= DEFICIT_W'(N)) && !boundary;
        end else if (sync_slots_q == MIN_SYNC) begin
          if (status_usable) begin
            shadow_next   = learned;
            deficit_next  = DEFICIT_W'(1) + DEFICIT_W'(lambda_q) + DEFICIT_W'(boundary);
            catching_next = 1'b1;
            prime_next    = PRIME_W'(3);
          end else if (master && (listen_q >= ONE_ROUND) && boundary &&
                       (cur_stepped.slot[NODE_BITS-1:0] == '0)) begin
            // Cold start at a slot that is 0 modulo N on the core
            cur_next      = cold;
            cur_jump      = 1'b1;
            entering_next = 1'b1;
          end
        end
      end
      LBS_NODE_IN_SERVICE: begin
        if (misalign) begin
          // Most peers disagree: relock to the phase of the cell that completed the count
          cur_next          = phased;
          cur_jump          = 1'b1;
          state_next        = LBS_NODE_SYNCING;
          input_enable_next = 1'b0;
          rejoin_valid_next = 1'b0;
        end else if (boundary && cur_stepped.frame_start && rejoin_valid_q && rejoin_due_q) begin
          input_enable_next = 1'b1;
          rejoin_valid_next = 1'b0;
        end
      end
      default: state_next = LBS_NODE_UNLOCKED;
    endcase

    // Switch registers take effect when software changes them
    if (switch_ctrl != switch_seen_q) begin
      cur_next.switch_armed = ctrl.switch_armed;
      cur_next.switch_frame = ctrl.switch_frame;
      cur_next.switch_epoch = ctrl.switch_epoch;
      cur_next.switch_len   = ctrl.switch_len;
    end else if (skipped_late) begin
      cur_next.switch_armed = 1'b0;
    end

    go_unlocked = !locked_next || !ctrl.enable ||
        ((state_q == LBS_NODE_SYNCING) && !catching_q && !entering_q &&
         (silent_q == TWO_ROUNDS));
    if (go_unlocked) begin
      state_next        = LBS_NODE_UNLOCKED;
      provisional_next  = 1'b0;
      catching_next     = 1'b0;
      finishing_next    = 1'b0;
      prime_next        = '0;
      entering_next     = 1'b0;
      input_enable_next = 1'b0;
      rejoin_valid_next = 1'b0;
      in_service_event  = 1'b0;
    end
  end

  // Syncing and listening counters, in slots
  always_comb begin
    // Age of the loaded epoch, its lower half in the first prime cycle and its upper in the next
    diff_half = {1'b0, shadow_q.slot[LBS_SLOT_W/2-1:0]} -
        {1'b0, shadow_q.epoch_slot[LBS_SLOT_W/2-1:0]};
    diff_upper = shadow_q.slot[LBS_SLOT_W-1:LBS_SLOT_W/2] -
        shadow_q.epoch_slot[LBS_SLOT_W-1:LBS_SLOT_W/2] - (LBS_SLOT_W / 2)'(diff_half_q[LBS_SLOT_W/2]);

    sync_slots_next = sync_slots_q;
    if (state_q != LBS_NODE_SYNCING) sync_slots_next = '0;
    else if (boundary && (sync_slots_q != MIN_SYNC)) sync_slots_next = sync_slots_q + 1'b1;

    listen_next = listen_q;
    if ((state_q != LBS_NODE_SYNCING) || heard_status) listen_next = '0;
    else if (boundary && (listen_q != TWO_ROUNDS)) listen_next = listen_q + 1'b1;

    silent_next = silent_q;
    if ((state_q != LBS_NODE_SYNCING) || rx_good_valid) silent_next = '0;
    else if (boundary && (silent_q != TWO_ROUNDS)) silent_next = silent_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q           <= '0;
      shadow_q        <= '0;
      state_q         <= LBS_NODE_UNLOCKED;
      provisional_q   <= 1'b0;
      sos_q           <= 1'b0;
      locked_q        <= 1'b0;
      slot_fault_q    <= 1'b0;
      prev_fault_q    <= 1'b0;
      lost_q          <= 1'b0;
      quiet_q         <= '0;
      echo_q          <= '0;
      sync_slots_q    <= '0;
      listen_q        <= '0;
      silent_q        <= '0;
      catching_q      <= 1'b0;
      finishing_q     <= 1'b0;
      epoch_fix_q     <= 1'b0;
      prime_q         <= '0;
      diff_half_q     <= '0;
      frame_rest_q    <= '0;
      diff_low_q      <= '0;
      diff_big_q      <= 1'b0;
      entering_q      <= 1'b0;
      deficit_q       <= '0;
      input_enable_q  <= 1'b0;
      reset_flag_q    <= 1'b1;
      rejoin_valid_q  <= 1'b0;
      rejoin_frame_q  <= '0;
      rejoin_due_q    <= 1'b0;
      rejoin_slots_q  <= '0;
      min_epoch_len_q <= '0;
      lambda_q        <= '0;
      switch_seen_q   <= '0;
      ev              <= '0;
    end else begin
      cur_q         <= cur_next;
      shadow_q      <= shadow_next;
      state_q       <= state_next;
      provisional_q <= provisional_next;
      sos_q         <= fab_rx_sos;
      locked_q      <= locked_next;
      slot_fault_q  <= slot_fault_next;
      prev_fault_q  <= prev_fault_next;
      lost_q        <= lost_next;
      if (init_done && !quiet_done) quiet_q <= quiet_q + 1'b1;
      // Our cells are back 2 lambda cycles after we stop, one later if the marker moved, and
      // the receive checks take two more
      if (state_q != LBS_NODE_UNLOCKED) echo_q <= ECHO_W'({lambda_q, 1'b0}) + ECHO_W'(3);
      else if (!echo_done) echo_q <= echo_q - 1'b1;
      sync_slots_q <= sync_slots_next;
      listen_q <= listen_next;
      silent_q <= silent_next;
      catching_q <= catching_next;
      finishing_q <= finishing_next;
      epoch_fix_q <= epoch_fix_next;
      prime_q <= prime_next;
      diff_half_q <= diff_half;
      frame_rest_q <= shadow_q.frame_len - LBS_FLEN_W'(shadow_q.pos);
      diff_low_q <= diff_half_q[LBS_AGE_W-1:0];
      diff_big_q <= (diff_upper != '0) || (diff_half_q[LBS_SLOT_W/2-1:LBS_AGE_W] != '0);
      entering_q <= entering_next;
      deficit_q <= deficit_next;
      input_enable_q <= input_enable_next;
      reset_flag_q <= reset_flag_next;
      rejoin_valid_q <= rejoin_valid_next;
      rejoin_frame_q <= rejoin_frame_next;
      rejoin_due_q <= (cur_q.frame + LBS_FRAME_W'(1)) == rejoin_frame_q;
      rejoin_slots_q <= LBS_FLEN_W'(rejoin_lead << NODE_BITS);
      min_epoch_len_q <= LBS_SPAN_W'(offset_h(CFG, ctrl.lambda)) + LBS_SPAN_W'(N);
      lambda_q <= ctrl.lambda;
      switch_seen_q <= switch_ctrl;
      ev.drift <= drift;
      // Every move to unlocked from service or syncing, whatever the cause
      ev.lock_lost <= go_unlocked && ((state_q != LBS_NODE_UNLOCKED) || provisional_q);
      ev.relocked <= relocked;
      ev.in_service <= in_service_event;
      ev.switch_skipped <= ((state_q == LBS_NODE_IN_SERVICE) && boundary && skipped_live) ||
          (catching_q && !finishing_q && skipped_shadow) ||
          (finishing_q && boundary && skipped_finish) || (skipped_late && (switch_ctrl == switch_seen_q));
    end
  end

  // Output
  always_comb begin
    slot_time = cur_q;
    slot_time.node_state = state_q;
    slot_time.locked = locked_q;
    slot_time.tx_enable = (state_q != LBS_NODE_UNLOCKED) || provisional_q;
    slot_time.tx_hold      = go_unlocked || cur_jump || (state_next != state_q) ||
        (provisional_next != provisional_q);
    slot_time.input_enable = input_enable_q;
    slot_time.reset_flag = reset_flag_q;
    slot_time.rejoin_valid = rejoin_valid_q;
    slot_time.rejoin_frame = rejoin_frame_q;
  end

`ifndef SYNTHESIS
  // Input role only in service, and frames never shorter than a round
  assert property (@(posedge clk) disable iff (!rst_n)
      input_enable_q |-> (state_q == LBS_NODE_IN_SERVICE));
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == LBS_NODE_IN_SERVICE) |-> (cur_q.frame_len >= LBS_FLEN_W'(N)));
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == LBS_NODE_IN_SERVICE) |-> (LBS_FLEN_W'(cur_q.pos) < cur_q.frame_len));
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == LBS_NODE_IN_SERVICE) |-> (cur_q.frame_len <= LBS_FLEN_W'(LBS_BVN_MAX_FRAME)));
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == LBS_NODE_IN_SERVICE) |-> (cur_q.frame_start == (cur_q.pos == '0)));

  // Age and span of the epoch in force match the full slot counts, saturated
  logic [LBS_SLOT_W-1:0] age_check;
  logic [LBS_SLOT_W-1:0] span_check;

  always_comb begin
    age_check  = cur_q.slot - cur_q.epoch_slot;
    span_check = age_check - LBS_SLOT_W'(cur_q.pos) + LBS_SLOT_W'(cur_q.frame_len);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == LBS_NODE_IN_SERVICE) |-> (cur_q.epoch_age == ((age_check >> LBS_AGE_W) != '0 ?
      '1 : LBS_AGE_W'(age_check))));
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == LBS_NODE_IN_SERVICE) |-> (cur_q.epoch_span == ((span_check >> LBS_SPAN_W) != '0 ?
      '1 : LBS_SPAN_W'(span_check))));
  // Slot count advances by one per slot in service
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == LBS_NODE_IN_SERVICE) && cur_q.odd && (state_next == LBS_NODE_IN_SERVICE)
      |=> (cur_q.slot == $past(
      cur_q.slot
  ) + 1'b1));
  // Catch-up converges, and rejoin is announced exactly while waiting for the rejoin frame
  assert property (@(posedge clk) disable iff (!rst_n)
      catching_q |-> (deficit_q <= DEFICIT_W'(LBS_LAMBDA_W'('1)) + DEFICIT_W'(4)));
  assert property (@(posedge clk) disable iff (!rst_n)
      rejoin_valid_q |-> (state_q == LBS_NODE_IN_SERVICE) && !input_enable_q);
  // Service starts in an odd cycle, so the rejoin frame is the frame of the entry slot itself
  assert property (@(posedge clk) disable iff (!rst_n) entering_q |-> !cur_q.odd && !boundary);
  // The rejoin frame lies within the peers' wait counters, and its start leaves the peers the
  // slot budget. Short frames give at least R - N + 1 slots, as every frame has N slots or more.
  logic [LBS_SLOT_W-1:0] entry_slot_check;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) entry_slot_check <= '0;
    else if (entering_q) entry_slot_check <= cur_q.slot;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      rejoin_valid_q |-> ((rejoin_frame_q - cur_q.frame) >> LBS_REJOIN_WAIT_W) == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == LBS_NODE_IN_SERVICE) && !misalign && boundary && cur_stepped.frame_start &&
      rejoin_valid_q && rejoin_due_q
      |-> (cur_stepped.slot - entry_slot_check) >= LBS_SLOT_W'(rejoin_slots_q - LBS_FLEN_W'(N - 1)));
  // A slot phase taken from a cell puts the receive count exactly lambda behind
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q != LBS_NODE_SYNCING) && (state_next == LBS_NODE_SYNCING)
      |=> (cur_q.slot - cur_q.rx_slot) == LBS_SLOT_W'($past(
      lambda_q
  )));
  // Right after a lock loss only a status cell gives the slot phase
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == LBS_NODE_UNLOCKED) && (state_next == LBS_NODE_SYNCING) && !echo_done
      |-> rx_good.is_status);
  // A provisional master is unlocked at its receive checks and holds the marker lock
  assert property (@(posedge clk) disable iff (!rst_n)
      provisional_q |-> (state_q == LBS_NODE_UNLOCKED) && locked_q);
  // Phase alternates while locked
  assert property (@(posedge clk) disable iff (!rst_n)
      locked_q && locked_next |=> (cur_q.odd != $past(
      cur_q.odd
  )));
`endif

endmodule
