// Agreement of the CIOQ scheduler on which captured rows count. We keep one record per round in
// flight, opened at the start of its count window, filled by the count parts of that window and
// the list parts of its list window, and closed at the decision point. There the vetoes give the
// rows to apply, the signatures and hold rule give the next voter state, and the state is written
// for the round A rounds on, which is the first whose captures, lists and launches it governs.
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
    // Records in flight, and rounds of the voter state kept, both powers of two
    parameter int unsigned RING = 4,
    parameter int unsigned VOTE_RING = 4,
    localparam int unsigned RING_W = $clog2(RING),
    localparam int unsigned VOTE_W = $clog2(VOTE_RING),
    localparam int unsigned ROUND_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Only the receive slot, the cycle phase, the lock and the node state are used.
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
    input  logic [ROUND_W-1:0] query_round,
    output logic [      N-1:0] query_excl,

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
  localparam int unsigned LOW_W = NODE_BITS + ROUND_W;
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
  logic         even;

  always_comb begin
    in_service = slot_time.node_state == LBS_NODE_IN_SERVICE;
    force_wait = !cioq_on || !in_service || !slot_time.locked;
    self = '0;
    self[self_id] = 1'b1;
    even = !slot_time.odd && slot_time.locked;
  end

  // Frames of the rounds in flight: the frame in force at the latest step and the one before.
  // Frames are at least 64 rounds long, so no round in flight lies further back.
  logic               frame_known;
  logic [ROUND_W-1:0] frame_round;
  logic [      N-1:0] frame_excl;
  logic [ROUND_W-1:0] prev_round;
  logic [      N-1:0] prev_excl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_known <= 1'b0;
      frame_round <= '0;
      frame_excl  <= '0;
      prev_round  <= '0;
      prev_excl   <= '0;
    end else if (step_valid) begin
      frame_excl <= step.excluded[N-1:0];
      if (step.frame_start) begin
        frame_known <= 1'b1;
        frame_round <= step.mslot[LOW_W-1:NODE_BITS];
        prev_round  <= frame_round;
        prev_excl   <= frame_excl;
      end
    end
  end

  function automatic logic in_frame(logic [ROUND_W-1:0] round);
    logic [ROUND_W-1:0] since;
    since = round - frame_round;
    return !frame_known || !since[ROUND_W-1];
  endfunction

  assign query_excl = in_frame(query_round) ? frame_excl : prev_excl;

  // Records
  logic [RING-1:0][N-1:0] rec_received;
  logic [RING-1:0][N-1:0] rec_differs;
  logic [RING-1:0][N-1:0] rec_voter;
  logic [RING-1:0][N-1:0] rec_voter_veto;
  logic [RING-1:0]        rec_voter_all;
  logic [RING-1:0][N-1:0] rec_any_veto;
  logic [RING-1:0]        rec_any_all;
  logic [RING-1:0]        rec_voter_heard;
  logic [RING-1:0][N-1:0] rec_excl;
  logic [RING-1:0]        rec_first;
  logic [RING-1:0][N-1:0] rec_missing;

  always_comb begin
    for (int x = 0; x < RING; x++) begin
      rec_missing[x] = ~rec_received[x] & ~rec_excl[x] & ~self;
    end
  end

  // Opening: the cell of the window's first slot is on the port now
  logic               open_now;
  logic [  LOW_W-1:0] open_shift;
  logic [ROUND_W-1:0] open_round;
  logic [ RING_W-1:0] open_index;
  logic               open_in_frame;
  logic [      N-1:0] open_excl;
  logic               open_first;

  always_comb begin
    open_shift = slot_time.rx_slot[LOW_W-1:0] - LOW_W'(OPEN_OFFSET);
    open_now = even && (open_shift[NODE_BITS-1:0] == '0);
    open_round = open_shift[LOW_W-1:NODE_BITS];
    open_index = open_round[RING_W-1:0];
    open_in_frame = in_frame(open_round);
    open_excl = open_in_frame ? frame_excl : prev_excl;
    open_first = frame_known && (open_round == (open_in_frame ? frame_round : prev_round));
  end

  // List parts from excluded nodes are ignored
  logic [        N-1:0] list_named;
  logic                 list_many;
  logic                 list_take;
  logic [NODE_BITS-1:0] list_node;

  always_comb begin
    list_node  = list_missed[NODE_BITS-1:0];
    list_named = '0;
    if (32'(list_missed) < N) list_named[list_node] = 1'b1;
    list_many = list_missed == LBS_CIOQ_MISS_MANY;
    list_take = list_valid && !rec_excl[list_index][list_src];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_received    <= '0;
      rec_differs     <= '0;
      rec_voter       <= '0;
      rec_voter_veto  <= '0;
      rec_voter_all   <= '0;
      rec_any_veto    <= '0;
      rec_any_all     <= '0;
      rec_voter_heard <= '0;
      rec_excl        <= '0;
      rec_first       <= '0;
    end else begin
      if (open_now) begin
        rec_received[open_index]    <= '0;
        rec_differs[open_index]     <= '0;
        rec_voter[open_index]       <= '0;
        rec_voter_veto[open_index]  <= '0;
        rec_voter_all[open_index]   <= 1'b0;
        rec_any_veto[open_index]    <= '0;
        rec_any_all[open_index]     <= 1'b0;
        rec_voter_heard[open_index] <= 1'b0;
        rec_excl[open_index]        <= open_excl;
        rec_first[open_index]       <= open_first;
      end
      if (count_valid && !rec_received[count_index][count_src]) begin
        rec_received[count_index][count_src] <= 1'b1;
        rec_differs[count_index][count_src]  <= count_sig_differs;
      end
      if (list_take) begin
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

  assign tx_missed = missed_code(rec_missing[tx_list_index]);

  // End of a count window: its last count part has been placed
  logic                        close_now;
  logic [NODE_BITS+RING_W-1:0] close_shift;
  logic [          RING_W-1:0] close_index;

  always_comb begin
    close_shift = slot_time.rx_slot[NODE_BITS+RING_W-1:0] - (NODE_BITS + RING_W)'(CLOSE_OFFSET);
    close_now   = even && (close_shift[NODE_BITS-1:0] == '0);
    close_index = close_shift[NODE_BITS+:RING_W];
  end

  // Decision, first cycle: vetoes, applied rows, h, m and the hold test
  logic                         decide_now;
  logic [NODE_BITS+INDEX_W-1:0] decide_shift;
  logic [          INDEX_W-1:0] decide_round;
  logic [           RING_W-1:0] decide_index;
  logic [          SLICE_W-1:0] decide_slice;
  logic                         own_voter;
  logic [                N-1:0] own_missing;
  logic [                N-1:0] own_veto;
  logic                         own_many;
  logic                         heard;
  logic [                N-1:0] vetoed;
  logic [                N-1:0] received;
  logic [                N-1:0] others;
  logic [                N-1:0] peers;
  logic [                N-1:0] applied;

  always_comb begin
    decide_shift = slot_time.rx_slot[NODE_BITS+INDEX_W-1:0] - (NODE_BITS + INDEX_W)'(DECIDE_OFFSET);
    decide_now = even && (decide_shift[NODE_BITS-1:0] == '0);
    decide_round = decide_shift[NODE_BITS+:INDEX_W];
    decide_index = decide_round[RING_W-1:0];
    decide_slice = slice_less(rx_slice, SLICE_W'(DECIDE_BACK));

    own_voter = voter_round[decide_round[VOTE_W-1:0]];
    own_missing = rec_missing[decide_index];
    own_many = $countones(own_missing) > 1;
    own_veto = own_many ? '0 : own_missing;

    heard = rec_voter_heard[decide_index] || own_voter;
    if (heard) begin
      vetoed = rec_voter_veto[decide_index] | (own_voter ? own_veto : '0);
      if (rec_voter_all[decide_index] || (own_voter && own_many)) vetoed = ALL_ROWS;
    end else begin
      vetoed = rec_any_veto[decide_index] | own_veto;
      if (rec_any_all[decide_index] || own_many) vetoed = ALL_ROWS;
    end

    received = rec_received[decide_index] | self;
    others = ~rec_excl[decide_index] & ~self;
    applied = received & ~vetoed & ~rec_excl[decide_index];
    peers = others & rec_received[decide_index] & rec_voter[decide_index];
  end

  logic               d_valid;
  logic [ VOTE_W-1:0] d_target;
  logic [SLICE_W-1:0] d_slice;
  logic [      N-1:0] d_applied;
  logic [COUNT_W-1:0] d_vetoed;
  logic [COUNT_W-1:0] d_heard;
  logic [COUNT_W-1:0] d_differ;
  logic               d_held;
  logic               d_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid   <= 1'b0;
      d_target  <= '0;
      d_slice   <= '0;
      d_applied <= '0;
      d_vetoed  <= '0;
      d_heard   <= '0;
      d_differ  <= '0;
      d_held    <= 1'b0;
      d_first   <= 1'b0;
    end else begin
      d_valid <= decide_now;
      if (decide_now) begin
        d_target  <= decide_round[VOTE_W-1:0] + VOTE_W'(A);
        d_slice   <= decide_slice;
        d_applied <= applied;
        d_vetoed  <= COUNT_W'($countones(received & vetoed & ~rec_excl[decide_index]));
        d_heard   <= COUNT_W'($countones(peers));
        d_differ  <= COUNT_W'($countones(peers & rec_differs[decide_index]));
        d_held    <= (others & ~vetoed & ~rec_received[decide_index]) == '0;
        d_first   <= rec_first[decide_index];
      end
    end
  end

  // Decision, second cycle: the state, written for round r + A
  vote_state_e              state;
  vote_state_e              state_next;
  logic        [HOLD_W-1:0] held_rounds;
  logic        [HOLD_W-1:0] held_next;
  logic                     out_of_step;
  logic                     in_step;

  always_comb begin
    state_next = state;
    held_next = held_rounds;
    out_of_step = 1'b0;
    in_step = {1'b0, d_differ} <= {1'b0, d_heard} - {1'b0, d_differ};

    if (d_valid) begin
      if (state == VOTER) begin
        if (!in_step) begin
          state_next  = WAITING;
          out_of_step = 1'b1;
        end
      end else if (state == HOLDING || d_first) begin
        if (!d_held) begin
          state_next = WAITING;
          held_next  = '0;
        end else begin
          if (state == WAITING) held_next = HOLD_W'(1);
          else if (32'(held_rounds) < HOLD_ROUNDS) held_next = held_rounds + 1'b1;
          state_next = (32'(held_next) >= HOLD_ROUNDS && in_step) ? VOTER : HOLDING;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= WAITING;
      held_rounds <= '0;
      voter_round <= '0;
    end else if (force_wait) begin
      state       <= WAITING;
      held_rounds <= '0;
      voter_round <= '0;
    end else begin
      state       <= state_next;
      held_rounds <= held_next;
      if (d_valid) voter_round[d_target] <= state_next == VOTER;
    end
  end

  assign voter = state == VOTER;
  assign holding = state == HOLDING;

  // Rows not applied, whatever the voter state, so that every node's counts stay alike
  assign zero_valid = d_valid;
  assign zero_slice = d_slice;
  assign zero_rows = ~d_applied;

  // Events, while the bit is in effect and the node in service
  ev_t ev_next;

  always_comb begin
    ev_next = '0;
    if (close_now) ev_next.missed = (LBS_NODE_W + 1)'($countones(rec_missing[close_index]));
    if (d_valid) begin
      ev_next.vetoed = (LBS_NODE_W + 1)'(d_vetoed);
      if (state == VOTER) begin
        ev_next.sig = (LBS_NODE_W + 1)'(d_differ);
        ev_next.out_of_step = out_of_step;
      end
    end
    if (force_wait) ev_next = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ev <= '0;
    else ev <= ev_next;
  end

`ifndef SYNTHESIS
  // Window bookkeeping: a record opens, closes and is decided in that order, each once
  // Records not opened since reset are left out, because blocks arrive from the first cycle.
  logic [RING-1:0] sva_open;
  logic [RING-1:0] sva_closed;
  logic [RING-1:0] sva_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
      !(open_now && close_now) && !(open_now && decide_now) && !(close_now && decide_now));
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
  a_no_second_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_valid |-> !rec_received[count_index][count_src]);
  a_no_self_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_valid |-> !self[count_src]);
  a_no_self_list :
  assert property (@(posedge clk) disable iff (!rst_n) list_valid |-> !self[list_src]);
  a_vote_counts :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid |-> d_differ <= d_heard);
  a_voter_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != VOTER && state_next == VOTER |-> d_valid && d_held && state == HOLDING);
`endif

endmodule
