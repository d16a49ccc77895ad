// Agreement of the CIOQ scheduler on which captured rows count. We keep one record per round in
// flight, opened at the start of its count window, filled by the count parts of that window and
// the list parts of its list window, and closed at the decision point. There the vetoes give the
// rows to apply, and what the node found (held, h and m) waits for the round's apply point, where
// the voter state changes and is written for the match round that begins there.
module lbs_cioq_agree
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter type time_t = lbs_time_t,
    parameter type step_t = lbs_cioq_step_t,
    parameter type ev_t = lbs_cioq_ev_t,
    localparam int unsigned N = CFG.nodes,
    localparam int unsigned NODE_BITS = $clog2(CFG.nodes),
    localparam int unsigned K = cioq_slice_rounds(CFG),
    localparam int unsigned SLICE_W = $clog2(K),
    localparam int unsigned A = cioq_apply_rounds(CFG),
    // Rounds in flight with a record, and rounds of the voter state kept, both powers of two
    parameter int unsigned RING = 4,
    parameter int unsigned VOTE_RING = 4,
    localparam int unsigned RING_W = $clog2(RING),
    localparam int unsigned VOTE_W = $clog2(VOTE_RING)
) (
    input logic clk,
    input logic rst_n,
    input logic time_ok, // the time base ran on by one cycle

    // Only the slots, the cycle phase, the lock and the node state are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input time_t slot_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NODE_BITS-1:0] self_id,
    input logic cioq_on,
    input logic [SLICE_W-1:0] rx_slice,  // slice of the receive slot's round

    // Steps give each round's frame: its first round and its excluded nodes
    input logic  step_valid,
    // Only the frame start, the slot's round and the excluded set are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input step_t step,
    /* verilator lint_on UNUSEDSIGNAL */

    // Excluded nodes of a round, for the capture
    input  logic [RING_W-1:0] query_round,
    output logic [     N-1:0] query_excl,

    // Parts of a received block, placed by their rounds
    input logic                       count_valid,
    input logic [         RING_W-1:0] count_index,
    input logic [      NODE_BITS-1:0] count_src,
    input logic                       count_sig_differs,
    input logic                       list_valid,
    input logic [         RING_W-1:0] list_index,
    input logic [      NODE_BITS-1:0] list_src,
    input logic [LBS_CIOQ_MISS_W-1:0] list_missed,
    input logic                       list_voter,

    // This node's missed list of a round, for its transmitted list parts
    input  logic [         RING_W-1:0] tx_list_index,
    output logic [LBS_CIOQ_MISS_W-1:0] tx_missed,

    // Voter state by round, bit r mod VOTE_RING
    output logic [VOTE_RING-1:0] voter_round,

    // Rows of the decided round's slice that are not applied
    output logic               zero_valid,
    output logic [SLICE_W-1:0] zero_slice,
    output logic [      N-1:0] zero_rows,

    output logic voter,
    output logic holding,
    output ev_t  ev
);

  localparam int unsigned W = LBS_CIOQ_WINDOW_LEAD;
  localparam int unsigned DELTA = LBS_CIOQ_LIST_LAG;
  localparam int unsigned HOLD_ROUNDS = K + A;
  localparam int unsigned HOLD_W = $clog2(HOLD_ROUNDS + 1);
  localparam int unsigned COUNT_W = NODE_BITS + 1;
  localparam logic [N-1:0] ALL_ROWS = '1;

  typedef enum logic [1:0] {
    WAITING = 2'd0,
    HOLDING = 2'd1,
    VOTER   = 2'd2
  } vote_state_e;

  // Slot offsets of the opening, the close and the decision, each with the rounds back to the
  // record's round folded in, so that the record's round is (rx_slot - offset) / N
  localparam int unsigned OPEN_OFFSET = W + N;
  localparam int unsigned CLOSE_OFFSET = W + 1 + 2 * N;
  localparam int unsigned DECIDE_OFFSET = W + DELTA + 1 + 3 * N;
  localparam int unsigned DECIDE_BACK = (DECIDE_OFFSET / N) % K;
  localparam int unsigned INDEX_W = (VOTE_W > RING_W) ? VOTE_W : RING_W;

  // (a - b) mod K for a slice a and a constant b below K
  function automatic logic [SLICE_W-1:0] slice_less(logic [SLICE_W-1:0] value,
                                                    logic [SLICE_W-1:0] back);
    logic [SLICE_W:0] sum;
    sum = {1'b0, value} + (SLICE_W + 1)'(K) - {1'b0, back};
    return (32'(sum) >= K) ? SLICE_W'(32'(sum) - K) : sum[SLICE_W-1:0];
  endfunction

  function automatic logic [LBS_CIOQ_MISS_W-1:0] missed_code(logic [N-1:0] missing);
    logic [LBS_CIOQ_MISS_W-1:0] index;
    index = '0;
    for (int i = 0; i < N; i++) begin
      if (missing[i]) index = index | LBS_CIOQ_MISS_W'(i);
    end
    if (missing == '0) return LBS_CIOQ_MISS_NONE;
    if ($countones(missing) > 1) return LBS_CIOQ_MISS_MANY;
    return index;
  endfunction

  logic         in_service;
  logic         force_wait;
  logic [N-1:0] self;
  logic         next_even;

  always_comb begin
    in_service = slot_time.node_state == LBS_NODE_IN_SERVICE;
    force_wait = !cioq_on || !in_service || !time_ok;
    self = '0;
    self[self_id] = 1'b1;
    next_even = slot_time.odd && slot_time.locked;
  end

  // Excluded set of each round in flight, from the step of its first slot, since a round belongs
  // to the frame that holds that slot. The step comes three slots ahead, before the capture and
  // the opening of the round's record, and an entry is reused only after both.
  logic [  RING-1:0][N-1:0] round_excl;
  logic [RING_W-1:0]        step_index;

  assign step_index = step.mslot[NODE_BITS+:RING_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_excl <= '0;
    end else if (step_valid && (step.mslot[NODE_BITS-1:0] == '0)) begin
      round_excl[step_index] <= step.excluded[N-1:0];
    end
  end

  assign query_excl = round_excl[query_round];

  // Records
  logic [RING-1:0][N-1:0] rec_received;
  logic [RING-1:0][N-1:0] rec_listed;
  logic [RING-1:0][N-1:0] rec_differs;
  logic [RING-1:0][N-1:0] rec_voter;
  logic [RING-1:0][N-1:0] rec_voter_veto;
  logic [RING-1:0]        rec_voter_all;
  logic [RING-1:0][N-1:0] rec_any_veto;
  logic [RING-1:0]        rec_any_all;
  logic [RING-1:0]        rec_voter_heard;
  logic [RING-1:0][N-1:0] rec_excl;
  logic [RING-1:0]        rec_opened;
  logic [RING-1:0][N-1:0] rec_missing;

  always_comb begin
    for (int x = 0; x < RING; x++) begin
      rec_missing[x] = ~rec_received[x] & ~rec_excl[x] & ~self;
    end
  end

  // Count windows this node was in service for from their first transmit slot. For any other
  // window it sends a list of 63 and counts no missed parts.
  localparam int unsigned FULL_OFFSET = W + N;

  logic [NODE_BITS+RING_W-1:0] full_shift;
  logic [            RING-1:0] rec_full;

  assign full_shift = slot_time.slot[NODE_BITS+RING_W-1:0] - (NODE_BITS + RING_W)'(FULL_OFFSET);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_full <= '0;
    end else if (!in_service || !time_ok) begin
      rec_full <= '0;
    end else if (!slot_time.odd && (full_shift[NODE_BITS-1:0] == '0)) begin
      rec_full[full_shift[NODE_BITS+:RING_W]] <= 1'b1;
    end
  end

  // Window triggers: the opening, when the cell of the count window's first slot is on the port,
  // the close, once its last count part has been placed, and the decision, once the last list
  // part has. Each is decoded in the odd cycle before the even cycle it fires in, so that it comes
  // from a flop, and the next cycle's receive slot is then one more than the current one.
  logic [ NODE_BITS+RING_W-1:0] open_shift;
  logic [ NODE_BITS+RING_W-1:0] close_shift;
  logic [NODE_BITS+INDEX_W-1:0] decide_shift;
  logic                         open_q;
  logic [           RING_W-1:0] open_round;
  logic                         close_q;
  logic [           RING_W-1:0] close_index;
  logic                         decide_q;
  logic [          INDEX_W-1:0] decide_round;
  logic                         open_now;
  logic                         close_now;
  logic                         decide_now;

  always_comb begin
    open_shift = slot_time.rx_slot[NODE_BITS+RING_W-1:0] - (NODE_BITS + RING_W)'(OPEN_OFFSET - 1);
    close_shift = slot_time.rx_slot[NODE_BITS+RING_W-1:0] - (NODE_BITS + RING_W)'(CLOSE_OFFSET - 1);
    decide_shift = slot_time.rx_slot[NODE_BITS+INDEX_W-1:0] -
        (NODE_BITS + INDEX_W)'(DECIDE_OFFSET - 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= 1'b0;
      open_round   <= '0;
      close_q      <= 1'b0;
      close_index  <= '0;
      decide_q     <= 1'b0;
      decide_round <= '0;
    end else begin
      open_q       <= next_even && (open_shift[NODE_BITS-1:0] == '0);
      open_round   <= open_shift[NODE_BITS+:RING_W];
      close_q      <= next_even && (close_shift[NODE_BITS-1:0] == '0);
      close_index  <= close_shift[NODE_BITS+:RING_W];
      decide_q     <= next_even && (decide_shift[NODE_BITS-1:0] == '0);
      decide_round <= decide_shift[NODE_BITS+:INDEX_W];
    end
  end

  assign open_now   = open_q && time_ok;
  assign close_now  = close_q && time_ok;
  assign decide_now = decide_q && time_ok;

  // Opening
  logic [RING_W-1:0] open_index;

  assign open_index = open_round[RING_W-1:0];

  // List parts from excluded nodes are ignored, and so is any list part after a sender's first
  logic [        N-1:0] list_named;
  logic                 list_many;
  logic                 list_take;
  logic [NODE_BITS-1:0] list_node;

  always_comb begin
    list_node  = list_missed[NODE_BITS-1:0];
    list_named = '0;
    if (32'(list_missed) < N) list_named[list_node] = 1'b1;
    list_many = list_missed == LBS_CIOQ_MISS_MANY;
    list_take = list_valid && !rec_excl[list_index][list_src] && !rec_listed[list_index][list_src];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_received    <= '0;
      rec_listed      <= '0;
      rec_differs     <= '0;
      rec_voter       <= '0;
      rec_voter_veto  <= '0;
      rec_voter_all   <= '0;
      rec_any_veto    <= '0;
      rec_any_all     <= '0;
      rec_voter_heard <= '0;
      rec_excl        <= '0;
      rec_opened      <= '0;
    end else begin
      // The record's fields take the decode as it is, and only the opened bit waits for the time
      // check, which keeps that compare off the wide enables.
      if (!time_ok) rec_opened <= '0;
      if (open_q) begin
        rec_received[open_index]    <= '0;
        rec_listed[open_index]      <= '0;
        rec_differs[open_index]     <= '0;
        rec_voter[open_index]       <= '0;
        rec_voter_veto[open_index]  <= '0;
        rec_voter_all[open_index]   <= 1'b0;
        rec_any_veto[open_index]    <= '0;
        rec_any_all[open_index]     <= 1'b0;
        rec_voter_heard[open_index] <= 1'b0;
        rec_excl[open_index]        <= round_excl[open_index];
        rec_opened[open_index]      <= time_ok;
      end
      if (count_valid && !rec_received[count_index][count_src]) begin
        rec_received[count_index][count_src] <= 1'b1;
        rec_differs[count_index][count_src]  <= count_sig_differs;
      end
      if (list_take) begin
        rec_listed[list_index][list_src] <= 1'b1;
        rec_voter[list_index][list_src] <= list_voter;
        rec_any_veto[list_index] <= rec_any_veto[list_index] | list_named;
        rec_any_all[list_index] <= rec_any_all[list_index] || list_many;
        if (list_voter) begin
          rec_voter_heard[list_index] <= 1'b1;
          rec_voter_veto[list_index]  <= rec_voter_veto[list_index] | list_named;
          rec_voter_all[list_index]   <= rec_voter_all[list_index] || list_many;
        end
      end
    end
  end

  assign tx_missed = rec_full[tx_list_index] ? missed_code(
      rec_missing[tx_list_index]
  ) : LBS_CIOQ_MISS_MANY;

  // Decision, first cycle: the round's record and our own voter state, taken into flops. A
  // record not opened since the time base last jumped holds nothing received.
  logic [ RING_W-1:0] decide_index;
  logic               sel_valid;
  logic [ VOTE_W-1:0] sel_round;
  logic [SLICE_W-1:0] sel_slice;
  logic               sel_own_voter;
  logic               sel_full;
  logic [      N-1:0] sel_missing;
  logic [      N-1:0] sel_received;
  logic [      N-1:0] sel_differs;
  logic [      N-1:0] sel_voter;
  logic [      N-1:0] sel_voter_veto;
  logic               sel_voter_all;
  logic [      N-1:0] sel_any_veto;
  logic               sel_any_all;
  logic               sel_heard;
  logic [      N-1:0] sel_excl;
  logic               sel_opened;
  logic               decide_opened;

  assign decide_index  = decide_round[RING_W-1:0];
  assign decide_opened = rec_opened[decide_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid      <= 1'b0;
      sel_round      <= '0;
      sel_slice      <= '0;
      sel_own_voter  <= 1'b0;
      sel_full       <= 1'b0;
      sel_missing    <= '0;
      sel_received   <= '0;
      sel_differs    <= '0;
      sel_voter      <= '0;
      sel_voter_veto <= '0;
      sel_voter_all  <= 1'b0;
      sel_any_veto   <= '0;
      sel_any_all    <= 1'b0;
      sel_heard      <= 1'b0;
      sel_excl       <= '0;
      sel_opened     <= 1'b0;
    end else begin
      sel_valid <= decide_now;
      if (decide_q) begin
        sel_round      <= decide_round[VOTE_W-1:0];
        sel_slice      <= slice_less(rx_slice, SLICE_W'(DECIDE_BACK));
        sel_own_voter  <= voter_round[decide_round[VOTE_W-1:0]];
        sel_full       <= rec_full[decide_index];
        sel_missing    <= decide_opened ? rec_missing[decide_index] : ~self;
        sel_received   <= decide_opened ? rec_received[decide_index] : '0;
        sel_differs    <= rec_differs[decide_index];
        sel_voter      <= decide_opened ? rec_voter[decide_index] : '0;
        sel_voter_veto <= rec_voter_veto[decide_index];
        sel_voter_all  <= rec_voter_all[decide_index];
        sel_any_veto   <= decide_opened ? rec_any_veto[decide_index] : '0;
        sel_any_all    <= decide_opened && rec_any_all[decide_index];
        sel_heard      <= decide_opened && rec_voter_heard[decide_index];
        sel_excl       <= rec_excl[decide_index];
        sel_opened     <= decide_opened;
      end
    end
  end

  // Decision, second cycle: vetoes, applied rows, the peers counted in h and m, and the hold test.
  // Our own list of a window we were not in service for from its start is 63.
  logic         own_many;
  logic [N-1:0] own_veto;
  logic         heard;
  logic [N-1:0] vetoed;
  logic [N-1:0] received;
  logic [N-1:0] others;
  logic [N-1:0] peers;
  logic [N-1:0] applied;

  always_comb begin
    own_many = !sel_full || ($countones(sel_missing) > 1);
    own_veto = own_many ? '0 : sel_missing;

    heard = sel_heard || sel_own_voter;
    if (heard) begin
      vetoed = sel_voter_veto | (sel_own_voter ? own_veto : '0);
      if (sel_voter_all || (sel_own_voter && own_many)) vetoed = ALL_ROWS;
    end else begin
      vetoed = sel_any_veto | own_veto;
      if (sel_any_all || own_many) vetoed = ALL_ROWS;
    end

    received = sel_received | self;
    others = ~sel_excl & ~self;
    applied = received & ~vetoed & ~sel_excl;
    peers = others & sel_received & sel_voter;
  end

  logic               v_valid;
  logic [ VOTE_W-1:0] v_round;
  logic [SLICE_W-1:0] v_slice;
  logic [      N-1:0] v_applied;
  logic [      N-1:0] v_vetoed;
  logic [      N-1:0] v_peers;
  logic [      N-1:0] v_differ;
  logic               v_held;
  logic               v_opened;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_valid   <= 1'b0;
      v_round   <= '0;
      v_slice   <= '0;
      v_applied <= '0;
      v_vetoed  <= '0;
      v_peers   <= '0;
      v_differ  <= '0;
      v_held    <= 1'b0;
      v_opened  <= 1'b0;
    end else begin
      v_valid <= sel_valid;
      if (sel_valid) begin
        v_round   <= sel_round;
        v_slice   <= sel_slice;
        v_applied <= applied;
        v_vetoed  <= received & vetoed & ~sel_excl;
        v_peers   <= peers;
        v_differ  <= peers & sel_differs;
        v_held    <= (others & ~vetoed & ~sel_received) == '0;
        v_opened  <= sel_opened;
      end
    end
  end

  // A decision still in the pipeline when the time jumps belongs to the old time, and the
  // records it would write were cleared by the jump, so none lands until the time has run on
  // for as long as the pipeline is deep.
  logic [3:0] settle_q;
  logic       settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle_q <= '0;
    else settle_q <= {settle_q[2:0], time_ok};
  end

  assign settled = time_ok && (settle_q == '1);

  // Decision, third cycle: the counts of vetoed rows, h and m
  logic               d_valid;
  logic [ VOTE_W-1:0] d_round;
  logic [SLICE_W-1:0] d_slice;
  logic [      N-1:0] d_applied;
  logic [COUNT_W-1:0] d_vetoed;
  logic [COUNT_W-1:0] d_heard;
  logic [COUNT_W-1:0] d_differ;
  logic               d_held;
  logic               d_opened;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid   <= 1'b0;
      d_round   <= '0;
      d_slice   <= '0;
      d_applied <= '0;
      d_vetoed  <= '0;
      d_heard   <= '0;
      d_differ  <= '0;
      d_held    <= 1'b0;
      d_opened  <= 1'b0;
    end else begin
      d_valid <= v_valid && settled;
      if (v_valid) begin
        d_round   <= v_round;
        d_slice   <= v_slice;
        d_applied <= v_applied;
        d_vetoed  <= COUNT_W'($countones(v_vetoed));
        d_heard   <= COUNT_W'($countones(v_peers));
        d_differ  <= COUNT_W'($countones(v_differ));
        d_held    <= v_held;
        d_opened  <= v_opened;
      end
    end
  end

  // What the decision found, kept by round until the round's apply point
  logic [VOTE_RING-1:0]              found_valid;
  logic [VOTE_RING-1:0]              found_held;
  logic [VOTE_RING-1:0]              found_in_step;
  logic [VOTE_RING-1:0][COUNT_W-1:0] found_differ;

  // Apply point of round r at match slot (r + A)N, taken in the odd cycle of transmit slot
  // (r + A)N - 3, where the step of that match slot tells whether it starts a frame. The pick of
  // the match slot is made in the next cycle with the new state.
  logic                              apply_point;
  logic                              apply_first;
  logic [   VOTE_W-1:0]              apply_round;
  logic [   VOTE_W-1:0]              apply_found;
  logic                              use_valid;
  logic                              use_held;
  logic                              use_in_step;
  logic [  COUNT_W-1:0]              use_differ;
  logic [NODE_BITS-1:0]              apply_low;

  always_comb begin
    apply_low = slot_time.slot[NODE_BITS-1:0];
    apply_point = slot_time.odd && time_ok && (apply_low == NODE_BITS'((N - 3) % N));
    apply_first = step_valid && step.frame_start;
    apply_round = slot_time.slot[NODE_BITS+:VOTE_W] + 1'b1;
    apply_found = apply_round - VOTE_W'(A % VOTE_RING);
    use_valid = found_valid[apply_found];
    use_held = use_valid && found_held[apply_found];
    use_in_step = found_in_step[apply_found];
    use_differ = found_differ[apply_found];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_valid   <= '0;
      found_held    <= '0;
      found_in_step <= '0;
      found_differ  <= '0;
    end else if (!time_ok) begin
      found_valid <= '0;
    end else begin
      if (apply_point) found_valid[apply_found] <= 1'b0;
      if (d_valid) begin
        found_valid[d_round]   <= d_opened;
        found_held[d_round]    <= d_held;
        found_in_step[d_round] <= {1'b0, d_differ} <= {1'b0, d_heard} - {1'b0, d_differ};
        found_differ[d_round]  <= d_differ;
      end
    end
  end

  // State at the apply point. A waiting node starts holding at a frame start's apply point and
  // a holding node restarts its count of held rounds there.
  vote_state_e              state;
  vote_state_e              state_next;
  logic        [HOLD_W-1:0] held_rounds;
  logic        [HOLD_W-1:0] held_next;
  logic        [HOLD_W-1:0] held_base;
  logic                     out_of_step;
  logic                     judged;

  always_comb begin
    state_next = state;
    held_next = held_rounds;
    held_base = apply_first ? '0 : held_rounds;
    out_of_step = 1'b0;
    judged = (state == HOLDING) || ((state == WAITING) && apply_first);

    if (apply_point) begin
      if (state == VOTER) begin
        if (use_valid && !use_in_step) begin
          state_next  = WAITING;
          out_of_step = 1'b1;
        end
      end else if (judged) begin
        if (!use_held) begin
          state_next = WAITING;
          held_next  = '0;
        end else begin
          held_next  = (32'(held_base) < HOLD_ROUNDS) ? held_base + 1'b1 : held_base;
          state_next = (32'(held_next) >= HOLD_ROUNDS && use_in_step) ? VOTER : HOLDING;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= WAITING;
      held_rounds <= '0;
      voter_round <= '0;
      voter       <= 1'b0;
      holding     <= 1'b0;
    end else if (force_wait) begin
      state       <= WAITING;
      held_rounds <= '0;
      voter_round <= '0;
      voter       <= 1'b0;
      holding     <= 1'b0;
    end else begin
      state       <= state_next;
      held_rounds <= held_next;
      if (apply_point) voter_round[apply_round] <= state_next == VOTER;
      voter   <= state == VOTER;
      holding <= state == HOLDING;
    end
  end

  // Rows not applied, whatever the voter state, so that every node's counts stay alike
  assign zero_valid = d_valid;
  assign zero_slice = d_slice;
  assign zero_rows  = ~d_applied;

  // Events, while the bit is in effect and the node in service
  ev_t ev_next;

  always_comb begin
    ev_next = '0;
    if (close_now && rec_opened[close_index] && rec_full[close_index])
      ev_next.missed = (LBS_NODE_W + 1)'($countones(rec_missing[close_index]));
    if (d_valid && d_opened) ev_next.vetoed = (LBS_NODE_W + 1)'(d_vetoed);
    if (apply_point && (state == VOTER) && use_valid) begin
      ev_next.sig = (LBS_NODE_W + 1)'(use_differ);
      ev_next.out_of_step = out_of_step;
    end
    if (force_wait) ev_next = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ev <= '0;
    else ev <= ev_next;
  end

`ifndef SYNTHESIS
  // Window bookkeeping: a record opens, closes and is decided in that order, each once.
  // Records not opened since reset or a time jump are left out, because blocks arrive at once.
  logic [RING-1:0] sva_open;
  logic [RING-1:0] sva_closed;
  logic [RING-1:0] sva_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_open   <= '0;
      sva_closed <= '0;
      sva_seen   <= '0;
    end else if (!time_ok) begin
      sva_open   <= '0;
      sva_closed <= '0;
      sva_seen   <= '0;
    end else begin
      if (open_now) sva_seen[open_index] <= 1'b1;
      if (decide_now) sva_open[decide_index] <= 1'b0;
      if (close_now) sva_closed[close_index] <= 1'b1;
      if (open_now) begin
        sva_open[open_index]   <= 1'b1;
        sva_closed[open_index] <= 1'b0;
      end
    end
  end

  a_open_after_decide :
  assert property (@(posedge clk) disable iff (!rst_n) open_now |-> !sva_open[open_index]);
  a_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(open_now && close_now) && !(open_now && decide_now) &&
      !(close_now && decide_now && (close_index == decide_index)));
  a_decide_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_now && sva_open[decide_index] |-> sva_closed[decide_index]);
  a_count_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_valid && sva_seen[count_index] |-> sva_open[count_index] && !sva_closed[count_index]);
  a_list_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_valid && sva_seen[list_index] |-> sva_open[list_index] && sva_closed[list_index]);
  a_parts_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_valid && list_valid |-> count_index != list_index);
  a_no_self_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_valid |-> !self[count_src]);
  a_no_self_list :
  assert property (@(posedge clk) disable iff (!rst_n) list_valid |-> !self[list_src]);
  a_vote_counts :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid |-> d_differ <= d_heard);
  a_voter_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != VOTER && state_next == VOTER |-> apply_point && use_held && judged);
  // A decision lands at least three slots before its own round's apply point while the receive
  // count trails by no more than the mode's largest latency. A larger LAMBDA is legal with the
  // mode off, and at 9 slots the two meet.
  a_found_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_point && d_valid &&
      (LBS_SLOT_W'(slot_time.slot - slot_time.rx_slot) <= LBS_SLOT_W'(LBS_CIOQ_LAMBDA_MAX)) |->
      apply_found != d_round);
`endif

endmodule
