// Replicated CIOQ scheduler. Every node keeps the whole N x N request state and computes one
// maximal matching per match slot with a wrapped wavefront, three slots ahead, so that all nodes
// that hold the same agreed blocks make the same matchings and each acts on its own row. Each
// slot the arbiter's two halves run in the two cycles of slot t - 3, the grants come back for the
// count update and the next request in slot t - 2, and this node's grant goes to the schedule table
// in its odd cycle. Captures, request blocks and the agreement run on the round boundaries.
module lbs_cioq_sched
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter type time_t = lbs_time_t,
    parameter type step_t = lbs_cioq_step_t,
    parameter type pick_t = lbs_cioq_pick_t,
    parameter type rx_t = lbs_cioq_rx_t,
    parameter type tx_t = lbs_cioq_tx_t,
    parameter type ev_t = lbs_cioq_ev_t
) (
    input logic clk,
    input logic rst_n,
    // Only the slot counts, the cycle phase, the lock and the node state are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input time_t slot_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [LBS_NODE_W-1:0] node_id,
    input logic cioq_on,

    // Capture inputs, sampled in the odd cycle of transmit slot (r + 1)N - 1 for round r
    input logic [LBS_MAX_NODES-1:0][LBS_CELL_CNT_W-1:0] dst_cells,
    input logic [LBS_MAX_NODES-1:0]                     dst_down,

    // Step of match slot t, in the odd cycle of slot t - 3
    input logic  step_valid,
    // The active flag is for the schedule table's own use.
    /* verilator lint_off UNUSEDSIGNAL */
    input step_t step,
    /* verilator lint_on UNUSEDSIGNAL */

    // This node's grant for match slot t, in the odd cycle of slot t - 2
    output logic  pick_valid,
    output pick_t pick,

    // Blocks of good first-stage cells
    input logic rx_valid,
    input rx_t  rx,

    // Own block for the first-stage cell of transmit slot slot_time.slot + 4
    output tx_t tx_block,

    output logic voter,
    output logic holding,
    output ev_t  ev,

    // Request matrix and matching of match slot obs_mslot, in the odd cycle of slot obs_mslot - 2
    output logic                                        obs_valid,
    output logic [   LBS_SLOT_W-1:0]                    obs_mslot,
    output logic [LBS_MAX_NODES-1:0][LBS_MAX_NODES-1:0] obs_req,
    output logic [LBS_MAX_NODES-1:0]                    obs_grant_valid,
    output logic [LBS_MAX_NODES-1:0][   LBS_NODE_W-1:0] obs_grant_out
);

  localparam int unsigned N = CFG.nodes;
  localparam int unsigned NODE_BITS = $clog2(CFG.nodes);
  localparam int unsigned K = cioq_slice_rounds(CFG);
  localparam int unsigned SLICE_W = $clog2(K);
  localparam int unsigned A = cioq_apply_rounds(CFG);
  localparam int unsigned SLICES = cioq_slices(CFG);
  localparam int unsigned W = LBS_CIOQ_WINDOW_LEAD;
  localparam int unsigned DELTA = LBS_CIOQ_LIST_LAG;
  localparam int unsigned CNT_W = LBS_CIOQ_CNT_W;
  localparam int unsigned SIG_W = LBS_CIOQ_SIG_W;
  localparam int unsigned ROUND_W = 8;

  // A record lives from its count window to its decision, 2N + Delta + 3 slots, and the voter
  // state of a round is written A rounds ahead of it.
  localparam int unsigned RING = (2 * N + DELTA + 3 <= 3 * N) ? 4 : 8;
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned VOTE_RING = (A <= 4) ? 4 : ((A <= 8) ? 8 : 16);
  localparam int unsigned VOTE_W = $clog2(VOTE_RING);
  localparam int unsigned INDEX_W = (VOTE_W > RING_W) ? VOTE_W : RING_W;

  // Offsets that give a part's round from its slot, (slot - offset) / N
  localparam int unsigned COUNT_OFFSET = W + N;
  localparam int unsigned LIST_OFFSET = W + DELTA + 2 * N;

  localparam logic [SIG_W-1:0] SIG_POLY = 16'h1021;
  localparam logic [SIG_W-1:0] SIG_INIT = 16'hffff;
  localparam int unsigned SIG_BITS = 6 * N;

  typedef logic [LBS_CIOQ_SLICE-1:0][CNT_W-1:0] counts_t;

  // (a - b) mod K for a slice a and a constant b below K
  function automatic logic [SLICE_W-1:0] slice_less(logic [SLICE_W-1:0] value,
                                                    logic [SLICE_W-1:0] back);
    logic [SLICE_W:0] sum;
    sum = {1'b0, value} + (SLICE_W + 1)'(K) - {1'b0, back};
    return (32'(sum) >= K) ? SLICE_W'(32'(sum) - K) : sum[SLICE_W-1:0];
  endfunction

  // Slot plus a small step. The upper bits toggle on the carry when every bit below them is
  // set, which keeps synthesis from building a 48-bit ripple chain.
  function automatic logic [LBS_SLOT_W-1:0] slot_plus(logic [LBS_SLOT_W-1:0] value,
                                                      logic [2:0] amount);
    logic [3:0] low;
    logic [LBS_SLOT_W-1:0] below;
    logic [LBS_SLOT_W-1:0] result;
    low = {1'b0, value[2:0]} + {1'b0, amount};
    result = value;
    result[2:0] = low[2:0];
    for (int unsigned i = 3; i < LBS_SLOT_W; i++) begin
      below = (LBS_SLOT_W'(1) << i) - LBS_SLOT_W'(8);
      result[i] = value[i] ^ (low[3] && ((value & below) == below));
    end
    return result;
  endfunction

  // One match slot of the signature: for each input, its grant bit and output, first bit first
  function automatic logic [SIG_W-1:0] sig_step(logic [SIG_W-1:0] crc, logic [SIG_BITS-1:0] bits);
    logic [SIG_W-1:0] state;
    state = crc;
    for (int j = SIG_BITS - 1; j >= 0; j--) begin
      state = {state[SIG_W-2:0], 1'b0} ^ ((state[SIG_W-1] ^ bits[j]) ? SIG_POLY : '0);
    end
    return state;
  endfunction

  logic                 in_service;
  logic                 locked;
  logic                 tick;
  logic                 odd_tick;
  logic [NODE_BITS-1:0] self_id;
  logic [NODE_BITS-1:0] slot_low;

  always_comb begin
    in_service = slot_time.node_state == LBS_NODE_IN_SERVICE;
    locked     = slot_time.locked;
    tick       = locked && !slot_time.odd;
    odd_tick   = locked && slot_time.odd;
    self_id    = node_id[NODE_BITS-1:0];
    slot_low   = slot_time.slot[NODE_BITS-1:0];
  end

  // Slices of the rounds of the transmit and receive slots
  logic [SLICE_W-1:0] tx_slice;
  logic [SLICE_W-1:0] rx_slice;

  lbs_cioq_round #(
      .CFG(CFG)
  ) u_tx_round (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot_time.slot),
      .bump (slot_time.odd),
      .slice(tx_slice)
  );

  lbs_cioq_round #(
      .CFG(CFG)
  ) u_rx_round (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot_time.rx_slot),
      .bump (slot_time.odd),
      .slice(rx_slice)
  );

  // Latest step, that of match slot t - 1 when the arbiter of t starts
  // The active flag is not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  step_t step_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  step_fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q       <= '0;
      step_fresh_q <= 1'b0;
    end else begin
      step_fresh_q <= step_valid;
      if (step_valid) step_q <= step;
    end
  end

  // Arbiter inputs in the even cycle of slot t - 3. The requests are the flags of the counts
  // before the grants of t - 1, chosen by those grants.
  logic [        N-1:0][N-1:0] grant;
  logic                        grant_valid;
  logic [        N-1:0][N-1:0] ge1;
  logic [        N-1:0][N-1:0] ge2;
  logic [        N-1:0][N-1:0] req;
  logic                        run;
  logic [NODE_BITS-1:0]        diagonal;
  logic [NODE_BITS-1:0]        mid;
  logic                        kill;
  logic [        N-1:0]        excl;
  logic [        N-1:0]        row_allow;
  logic [        N-1:0]        col_allow;

  always_comb begin
    run = tick && step_fresh_q;
    diagonal = step_q.mslot[NODE_BITS-1:0] + 1'b1;
    mid = -diagonal;
    excl = step_q.excluded[N-1:0];
    kill = step_q.frame_end || excl[mid];
    row_allow = (run && !kill) ? ~excl : '0;
    col_allow = ~excl;
    for (int i = 0; i < N; i++) begin
      for (int k = 0; k < N; k++) req[i][k] = grant[i][k] ? ge2[i][k] : ge1[i][k];
    end
  end

  lbs_cioq_arb #(
      .CFG(CFG)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (tick),
      .req        (req),
      .diagonal   (diagonal),
      .row_allow  (row_allow),
      .col_allow  (col_allow),
      .grant_valid(grant_valid),
      .grant      (grant)
  );

  // Count controls, in the even cycle of transmit slot u, which folds the grants of u + 2.
  // The capture of round r starts counting grants from match slot (r + 1)N, and its apply loads
  // the counts for match slot (r + A)N.
  logic               count_clear;
  logic               count_start;
  logic               count_arm;
  logic               count_apply;
  logic [SLICE_W-1:0] apply_slice;

  always_comb begin
    count_clear = tick && step_fresh_q && step_q.frame_end;
    count_start = tick && (slot_low == NODE_BITS'(N - 2));
    count_arm   = !(step_fresh_q && step_q.frame_start);
    count_apply = tick && (slot_low == NODE_BITS'(N - 4));
    apply_slice = slice_less(tx_slice, SLICE_W'((A - 1) % K));
  end

  // Capture of this node's counts for round r, in the odd cycle of slot (r + 1)N - 1. A count is
  // 0 for a destination held down, excluded or missing, and all are 0 while we are not a voter.
  logic    [VOTE_RING-1:0] voter_round;
  logic    [  ROUND_W-1:0] capture_round;
  logic    [        N-1:0] capture_excl;
  logic                    capture;
  logic                    capture_voter;
  counts_t                 capture_counts;
  counts_t                 own_counts     [2];
  logic                    own_valid;
  logic                    own_parity;
  logic    [  SLICE_W-1:0] own_slice;

  always_comb begin
    capture = odd_tick && (slot_low == NODE_BITS'(N - 1));
    capture_round = slot_time.slot[NODE_BITS+:ROUND_W];
    capture_voter = voter_round[slot_time.slot[NODE_BITS+:VOTE_W]];
    capture_counts = '0;
    for (int s = 0; s < SLICES; s++) begin
      for (int b = 0; b < LBS_CIOQ_SLICE; b++) begin
        if ((tx_slice == SLICE_W'(s)) && (s * LBS_CIOQ_SLICE + b < N) && capture_voter &&
            !dst_down[s*LBS_CIOQ_SLICE+b] && !capture_excl[s*LBS_CIOQ_SLICE+b]) begin
          if (dst_cells[s*LBS_CIOQ_SLICE+b][LBS_CELL_CNT_W-1:CNT_W] != '0) capture_counts[b] = '1;
          else capture_counts[b] = dst_cells[s*LBS_CIOQ_SLICE+b][CNT_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_counts[0] <= '0;
      own_counts[1] <= '0;
      own_valid     <= 1'b0;
      own_parity    <= 1'b0;
      own_slice     <= '0;
    end else begin
      own_valid <= capture;
      if (capture) begin
        own_counts[slot_time.slot[NODE_BITS]] <= capture_counts;
        own_parity <= slot_time.slot[NODE_BITS];
        own_slice <= tx_slice;
      end
    end
  end

  // Received blocks, placed in the cycle after they arrive. Only a block of the previous
  // receive slot is taken, as the receiver gives them, so that every part meets its window.
  rx_t        rx_q;
  logic       rx_q_valid;
  logic [7:0] rx_age;
  logic       rx_take;

  always_comb begin
    rx_age = slot_time.rx_slot[7:0] - rx.slot[7:0];
    rx_take = rx_valid && rx.block.present && (32'(rx.src) < N) && (rx.src != node_id) &&
        (rx_age == 8'd1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_q       <= '0;
      rx_q_valid <= 1'b0;
    end else begin
      rx_q_valid <= rx_take;
      if (rx_take) rx_q <= rx;
    end
  end

  // Slot minus offset: its low bits are the place in the window, and only the round is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NODE_BITS+RING_W-1:0] count_shift;
  logic [NODE_BITS+RING_W-1:0] list_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [          RING_W-1:0] count_index;
  logic [          RING_W-1:0] list_index;
  logic                        count_borrow;
  logic [         SLICE_W-1:0] count_slice;
  logic [           SIG_W-1:0] sig_ring     [RING];

  always_comb begin
    count_shift = rx_q.slot[NODE_BITS+RING_W-1:0] - (NODE_BITS + RING_W)'(COUNT_OFFSET);
    list_shift = rx_q.slot[NODE_BITS+RING_W-1:0] - (NODE_BITS + RING_W)'(LIST_OFFSET);
    count_index = count_shift[NODE_BITS+:RING_W];
    list_index = list_shift[NODE_BITS+:RING_W];
    // The block's slot is the receive slot before the current one, so its count round is
    // (rx_slot - COUNT_OFFSET - 1) / N
    count_borrow = slot_time.rx_slot[NODE_BITS-1:0] < NODE_BITS'((COUNT_OFFSET + 1) % N);
    count_slice =
        slice_less(rx_slice, SLICE_W'(((COUNT_OFFSET + 1) / N) % K) + SLICE_W'(count_borrow));
  end

  // Agreement
  logic [         RING_W-1:0] tx_list_index;
  logic [LBS_CIOQ_MISS_W-1:0] tx_missed;
  logic                       zero_valid;
  logic [        SLICE_W-1:0] zero_slice;
  logic [              N-1:0] zero_rows;

  lbs_cioq_agree #(
      .CFG      (CFG),
      .time_t   (time_t),
      .step_t   (step_t),
      .ev_t     (ev_t),
      .RING     (RING),
      .VOTE_RING(VOTE_RING)
  ) u_agree (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_time        (slot_time),
      .self_id          (self_id),
      .cioq_on          (cioq_on),
      .rx_slice         (rx_slice),
      .step_valid       (step_valid),
      .step             (step),
      .query_round      (capture_round),
      .query_excl       (capture_excl),
      .count_valid      (rx_q_valid),
      .count_index      (count_index),
      .count_src        (rx_q.src[NODE_BITS-1:0]),
      .count_sig_differs(rx_q.block.sig != sig_ring[count_index]),
      .list_valid       (rx_q_valid),
      .list_index       (list_index),
      .list_src         (rx_q.src[NODE_BITS-1:0]),
      .list_missed      (rx_q.block.missed),
      .list_voter       (rx_q.block.voter),
      .tx_list_index    (tx_list_index),
      .tx_missed        (tx_missed),
      .voter_round      (voter_round),
      .zero_valid       (zero_valid),
      .zero_slice       (zero_slice),
      .zero_rows        (zero_rows),
      .voter            (voter),
      .holding          (holding),
      .ev               (ev)
  );

  // Counts
  lbs_cioq_counts #(
      .CFG(CFG)
  ) u_counts (
      .clk        (clk),
      .rst_n      (rst_n),
      .update     (tick),
      .grant      (grant),
      .clear      (count_clear),
      .start      (count_start),
      .start_slice(tx_slice),
      .start_arm  (count_arm),
      .apply      (count_apply),
      .apply_slice(apply_slice),
      .fold_valid (rx_q_valid),
      .fold_row   (rx_q.src[NODE_BITS-1:0]),
      .fold_slice (count_slice),
      .fold_count (rx_q.block.count),
      .own_valid  (own_valid),
      .own_row    (self_id),
      .own_slice  (own_slice),
      .own_count  (own_counts[own_parity]),
      .zero_valid (zero_valid),
      .zero_slice (zero_slice),
      .zero_rows  (zero_rows),
      .ge1        (ge1),
      .ge2        (ge2)
  );

  // Matching results. The step of t comes in the odd cycle of the arbiter's slot, and the
  // grants of t in the next cycle, where this node's row becomes the pick.
  logic                                 run_q;
  logic [         N-1:0]                row_allow_q;
  logic [         N-1:0]                col_allow_q;
  logic                                 match_step;
  logic                                 match_ok;
  logic [LBS_SLOT_W-1:0]                match_mslot;
  logic [         N-1:0]                row_granted;
  logic [         N-1:0][NODE_BITS-1:0] row_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q       <= 1'b0;
      row_allow_q <= '0;
      col_allow_q <= '0;
      match_step  <= 1'b0;
      match_ok    <= 1'b0;
      match_mslot <= '0;
    end else begin
      run_q      <= run;
      match_step <= step_valid;
      if (tick) begin
        row_allow_q <= row_allow;
        col_allow_q <= col_allow;
      end
      if (step_valid) begin
        match_ok    <= run_q;
        match_mslot <= step.mslot;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      row_granted[i] = grant[i] != '0;
      row_out[i] = '0;
      for (int k = 0; k < N; k++) begin
        if (grant[i][k]) row_out[i] = row_out[i] | NODE_BITS'(k);
      end
    end
  end

  logic                                  pick_valid_q;
  pick_t                                 pick_q;
  logic                                  obs_valid_q;
  logic  [LBS_SLOT_W-1:0]                obs_mslot_q;
  logic  [         N-1:0][        N-1:0] obs_req_q;
  logic  [         N-1:0]                obs_granted_q;
  logic  [         N-1:0][NODE_BITS-1:0] obs_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q  <= 1'b0;
      pick_q        <= '0;
      obs_valid_q   <= 1'b0;
      obs_mslot_q   <= '0;
      obs_req_q     <= '0;
      obs_granted_q <= '0;
      obs_out_q     <= '0;
    end else begin
      pick_valid_q <= match_step;
      obs_valid_q  <= match_step && grant_valid && match_ok;
      if (match_step) begin
        pick_q.mslot <= match_mslot;
        pick_q.valid  <= grant_valid && match_ok && row_granted[self_id] &&
            voter_round[match_mslot[NODE_BITS+:VOTE_W]];
        pick_q.out <= LBS_NODE_W'(row_out[self_id]);
        obs_mslot_q <= match_mslot;
        obs_granted_q <= row_granted;
        obs_out_q <= row_out;
      end
      // In the odd cycle of slot t - 3 the flags hold the counts before the grants of t
      if (odd_tick) begin
        for (int i = 0; i < N; i++) begin
          obs_req_q[i] <= row_allow_q[i] ? (ge1[i] & col_allow_q) : '0;
        end
      end
    end
  end

  assign pick_valid = pick_valid_q;
  assign pick       = pick_q;

  always_comb begin
    obs_valid       = obs_valid_q;
    obs_mslot       = obs_mslot_q;
    obs_req         = '0;
    obs_grant_valid = '0;
    obs_grant_out   = '0;
    for (int i = 0; i < N; i++) begin
      obs_req[i][N-1:0]  = obs_req_q[i];
      obs_grant_valid[i] = obs_granted_q[i];
      obs_grant_out[i]   = LBS_NODE_W'(obs_out_q[i]);
    end
  end

  // Signature of each round, over its matchings in order, in the odd cycle of slot t - 2
  logic [SIG_W-1:0]    sig_state;
  logic [SIG_W-1:0]    sig_next;
  logic [SIG_BITS-1:0] sig_bits;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      sig_bits[SIG_BITS-1-6*i-:6] = {obs_granted_q[i], LBS_NODE_W'(obs_out_q[i])};
    end
    sig_next = sig_step((obs_mslot_q[NODE_BITS-1:0] == '0) ? SIG_INIT : sig_state, sig_bits);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sig_state <= SIG_INIT;
      for (int x = 0; x < RING; x++) sig_ring[x] <= '0;
    end else if (obs_valid_q) begin
      sig_state <= sig_next;
      if (obs_mslot_q[NODE_BITS-1:0] == NODE_BITS'(N - 1)) begin
        sig_ring[obs_mslot_q[NODE_BITS+:RING_W]] <= sig_next;
      end
    end
  end

  // Own block, registered for the slot of the next cycle. Its count part is that of the count
  // window holding the block's slot s, round (s - W) / N - 1, and its list part that of the list
  // window, round (s - W - Delta) / N - 2.
  logic [       LBS_SLOT_W-1:0] block_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ NODE_BITS+RING_W-1:0] tx_count_shift;
  logic [NODE_BITS+INDEX_W-1:0] tx_list_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [           RING_W-1:0] tx_count_round;
  logic [          INDEX_W-1:0] tx_list_round;
  tx_t                          tx_next;
  tx_t                          tx_q;

  always_comb begin
    block_slot = slot_plus(slot_time.slot, slot_time.odd ? 3'd5 : 3'd4);
    tx_count_shift = block_slot[NODE_BITS+RING_W-1:0] - (NODE_BITS + RING_W)'(COUNT_OFFSET);
    tx_list_shift = block_slot[NODE_BITS+INDEX_W-1:0] - (NODE_BITS + INDEX_W)'(LIST_OFFSET);
    tx_count_round = tx_count_shift[NODE_BITS+:RING_W];
    tx_list_round = tx_list_shift[NODE_BITS+:INDEX_W];
    tx_list_index = tx_list_round[RING_W-1:0];

    tx_next = '0;
    tx_next.valid = cioq_on && in_service;
    tx_next.slot = block_slot;
    tx_next.block.count = own_counts[tx_count_round[0]];
    tx_next.block.sig = sig_ring[tx_count_round];
    tx_next.block.missed = tx_missed;
    tx_next.block.voter = voter_round[tx_list_round[VOTE_W-1:0]];
    tx_next.block.present = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tx_q <= '0;
    else tx_q <= tx_next;
  end

  assign tx_block = tx_q;

`ifndef SYNTHESIS
  logic [LBS_SLOT_W-1:0] sva_ahead;

  assign sva_ahead = slot_plus(slot_time.slot, 3'd3);

  a_step_odd :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> slot_time.odd);
  a_step_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid && locked |-> step.mslot == sva_ahead);
  a_step_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid && $past(
      step_valid, 2
  ) |-> step.mslot == $past(
      step.mslot, 2
  ) + 1'b1);
  a_pick_latency :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid && locked |-> ##2 pick_valid);
  a_pick_has_step :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> $past(step_valid, 2));
  a_grants_even :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> !slot_time.odd);
  a_pick_is_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && pick.valid |-> obs_granted_q[self_id] &&
      LBS_NODE_W'(obs_out_q[self_id]) == pick.out && obs_mslot == pick.mslot);
  a_empty_when_mid_excluded :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick && step_fresh_q && excl[mid] |=> ##1 grant == '0);
  a_block_stable :
  assert property (@(posedge clk) disable iff (!rst_n) locked && slot_time.odd && $past(
      locked
  ) |-> tx_block.slot == $past(
      tx_block.slot
  ));
  a_rx_slot_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid && locked && rx.block.present |-> rx_age == 8'd1);
  a_own_not_received :
  assert property (@(posedge clk) disable iff (!rst_n) rx_q_valid |-> rx_q.src != node_id);

  logic [N-1:0] sva_cols;

  always_comb begin
    sva_cols = '0;
    for (int i = 0; i < N; i++) begin
      if (obs_grant_valid[i]) sva_cols[obs_out_q[i]] = 1'b1;
    end
  end

  for (genvar i = 0; i < N; i++) begin : gen_row_checks
    a_obs_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        obs_valid && obs_grant_valid[i] |-> obs_req_q[i][obs_out_q[i]]);
    a_obs_maximal :
    assert property (@(posedge clk) disable iff (!rst_n)
        obs_valid && !obs_grant_valid[i] |-> (obs_req_q[i] & ~sva_cols) == '0);
  end
`endif

endmodule
