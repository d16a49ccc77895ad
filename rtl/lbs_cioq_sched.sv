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

    // Own block for the first-stage cell of transmit slot slot_time.slot + 3, made in the even
    // cycle and held from the odd cycle to the end of the next even cycle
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

  // Row rotated left by d, so that bit p holds output (p + d) mod N
  function automatic logic [N-1:0] rotate_in(logic [N-1:0] row, logic [NODE_BITS-1:0] d);
    logic [N-1:0] rotated;
    for (int p = 0; p < N; p++) rotated[p] = row[NODE_BITS'(p)+d];
    return rotated;
  endfunction

  // Rotated row back to outputs: bit k takes rotated bit (k - d) mod N
  function automatic logic [N-1:0] rotate_out(logic [N-1:0] row, logic [NODE_BITS-1:0] d);
    logic [N-1:0] rotated;
    for (int k = 0; k < N; k++) rotated[k] = row[NODE_BITS'(k)-d];
    return rotated;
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

  // The signature is linear in the running value and the slot's bits, so each result bit is
  // the parity of those bits under a constant mask, worked out here from the serial rule with
  // the running value in the low SIG_W bits and input bit j above them.
  function automatic logic [SIG_W-1:0][SIG_BITS+SIG_W-1:0] sig_masks();
    logic [SIG_W-1:0][SIG_BITS+SIG_W-1:0] depends;
    logic [SIG_BITS+SIG_W-1:0] feedback;
    for (int b = 0; b < SIG_W; b++) depends[b] = (SIG_BITS + SIG_W)'(1) << b;
    for (int j = SIG_BITS - 1; j >= 0; j--) begin
      feedback = depends[SIG_W-1] ^ ((SIG_BITS + SIG_W)'(1) << (SIG_W + j));
      for (int b = SIG_W - 1; b > 0; b--) begin
        depends[b] = depends[b-1] ^ (SIG_POLY[b] ? feedback : '0);
      end
      depends[0] = SIG_POLY[0] ? feedback : '0;
    end
    return depends;
  endfunction

  localparam logic [SIG_W-1:0][SIG_BITS+SIG_W-1:0] SIG_MASKS = sig_masks();

  logic                 in_service;
  logic                 next_even;
  logic                 next_odd;
  logic [NODE_BITS-1:0] self_id;
  logic [NODE_BITS-1:0] slot_low;
  logic [NODE_BITS-1:0] next_low;

  always_comb begin
    in_service = slot_time.node_state == LBS_NODE_IN_SERVICE;
    next_even  = slot_time.locked && slot_time.odd;
    next_odd   = slot_time.locked && !slot_time.odd;
    slot_low   = slot_time.slot[NODE_BITS-1:0];
    next_low   = slot_time.odd ? slot_low + 1'b1 : slot_low;
  end

  // The node number is static, and a flop keeps it off the decision's paths
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) self_id <= '0;
    else self_id <= node_id[NODE_BITS-1:0];
  end

  // Slices of the rounds of the transmit and receive slots
  logic [SLICE_W-1:0] tx_slice;
  logic [SLICE_W-1:0] rx_slice;
  logic [SLICE_W-1:0] next_slice;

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

  always_comb begin
    next_slice = tx_slice;
    if (slot_time.odd && (slot_low == NODE_BITS'(N - 1))) begin
      next_slice = (32'(tx_slice) == K - 1) ? '0 : tx_slice + 1'b1;
    end
  end

  // Time base continuity. The time jumps at a relock, a timing relearn and a reset, and a
  // decode made a cycle ahead of a jump is wrong, so every decode fires only in a cycle whose
  // time follows on from the one before.
  localparam int unsigned TRACK_W = 12;

  logic               time_seen;
  logic               time_ok;
  logic [TRACK_W-1:0] expect_slot;
  logic [TRACK_W-1:0] expect_rx_slot;
  logic               expect_odd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_seen      <= 1'b0;
      expect_slot    <= '0;
      expect_rx_slot <= '0;
      expect_odd     <= 1'b0;
    end else begin
      time_seen      <= slot_time.locked;
      expect_slot    <= slot_time.slot[TRACK_W-1:0] + TRACK_W'(slot_time.odd);
      expect_rx_slot <= slot_time.rx_slot[TRACK_W-1:0] + TRACK_W'(slot_time.odd);
      expect_odd     <= !slot_time.odd;
    end
  end

  assign time_ok = slot_time.locked && time_seen && (slot_time.odd == expect_odd) &&
      (slot_time.slot[TRACK_W-1:0] == expect_slot) &&
      (slot_time.rx_slot[TRACK_W-1:0] == expect_rx_slot);

  // Everything below runs on decodes of the time base made a cycle ahead, so that they come
  // from flops, and each is used only while the time has run on by one cycle.
  logic               tick;
  logic               odd_tick;
  logic               capture;
  logic               tick_q;
  logic               odd_tick_q;
  logic               capture_q;
  logic [ SLICES-1:0] start_hits_q;
  logic [ SLICES-1:0] apply_hits_q;
  logic [ RING_W-1:0] capture_round;
  logic [ VOTE_W-1:0] capture_vote_index;
  logic               capture_parity;
  logic [SLICE_W-1:0] capture_slice;
  logic [ SLICES-1:0] start_hits;
  logic [ SLICES-1:0] apply_hits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q             <= 1'b0;
      odd_tick_q         <= 1'b0;
      capture_q          <= 1'b0;
      capture_round      <= '0;
      capture_vote_index <= '0;
      capture_parity     <= 1'b0;
      capture_slice      <= '0;
      start_hits_q       <= '0;
      apply_hits_q       <= '0;
    end else begin
      tick_q             <= next_even;
      odd_tick_q         <= next_odd;
      capture_q          <= next_odd && (slot_low == NODE_BITS'(N - 1));
      capture_round      <= slot_time.slot[NODE_BITS+:RING_W];
      capture_vote_index <= slot_time.slot[NODE_BITS+:VOTE_W];
      capture_parity     <= slot_time.slot[NODE_BITS];
      capture_slice      <= tx_slice;
      for (int x = 0; x < SLICES; x++) begin
        // The capture of round r counts grants from match slot (r + 1)N, folded at slot
        // (r + 1)N - 2, and its apply loads the counts of match slot (r + A)N at (r + A)N - 4.
        start_hits_q[x] <= next_even && (next_low == NODE_BITS'(N - 2)) &&
            (next_slice == SLICE_W'(x));
        apply_hits_q[x] <= next_even && (next_low == NODE_BITS'((N - 4) % N)) && (slice_less(
            next_slice, SLICE_W'((A - 1) % K)
        ) == SLICE_W'(x));
      end
    end
  end

  // The request of a slot takes the grants of the slot before as one diagonal behind its own.
  // A jump in an odd cycle leaves the next even cycle's arbiter on a diagonal of the old time and
  // the one after on the new time, so we start no arbiter in the even cycle after a jump, and the
  // first one on the new time takes no grants from before it.
  logic time_ok_q;
  logic arb_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) time_ok_q <= 1'b0;
    else time_ok_q <= time_ok;
  end

  always_comb begin
    tick       = tick_q && time_ok;
    arb_start  = tick && time_ok_q;
    odd_tick   = odd_tick_q && time_ok;
    capture    = capture_q && time_ok;
    start_hits = time_ok ? start_hits_q : '0;
    apply_hits = time_ok ? apply_hits_q : '0;
  end

  // Arbiter inputs for match slot t, taken from the step of t - 1 in the odd cycle of slot t - 4.
  // The frame start of t is that step's frame end, and a frame start or an excluded intermediate
  // leaves the matching empty. The counts are cleared at the frame start in the same even cycle.
  //
  // The arbiter works on rows rotated by d = t mod N. We rotate the count flags here, in the odd
  // cycle, and keep the grants of t - 1 as the arbiter left them, rotated by d - 1, so that the
  // request of t is one multiplexer between flops and no shifter sits in the recurrence.
  logic [        N-1:0][N-1:0] grant;
  logic [        N-1:0][N-1:0] grant_rotated;
  logic                        grant_valid;
  logic [        N-1:0][N-1:0] ge1;
  logic [        N-1:0][N-1:0] ge2;

  logic [NODE_BITS-1:0]        diagonal;
  logic [NODE_BITS-1:0]        step_diagonal;
  logic [NODE_BITS-1:0]        step_mid;
  logic [        N-1:0]        step_excl;
  logic                        step_kill;
  logic [        N-1:0]        row_allow;
  logic [        N-1:0]        col_allow_rotated;
  logic [        N-1:0][N-1:0] ge1_rotated;
  logic [        N-1:0][N-1:0] ge2_rotated;
  logic                        run_ok;
  logic                        count_clear;

  // The step of t - 1 comes in the odd cycle of slot t - 4, so its diagonal t mod N is the slot
  // plus 4, registered in the even cycle so that the rotations start from a flop.
  logic [NODE_BITS-1:0]        ahead_diagonal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ahead_diagonal <= '0;
    else ahead_diagonal <= next_low + NODE_BITS'(4 % N);
  end

  always_comb begin
    step_diagonal = ahead_diagonal;
    step_mid = -step_diagonal;
    step_excl = step.excluded[N-1:0];
    step_kill = step.frame_end || step_excl[step_mid];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diagonal          <= '0;
      row_allow         <= '0;
      col_allow_rotated <= '0;
      ge1_rotated       <= '0;
      ge2_rotated       <= '0;
      run_ok            <= 1'b0;
      count_clear       <= 1'b0;
    end else begin
      run_ok      <= step_valid;
      count_clear <= step_valid && step.frame_end;
      if (step_valid) begin
        diagonal          <= step_diagonal;
        row_allow         <= step_kill ? '0 : ~step_excl;
        col_allow_rotated <= rotate_in(~step_excl, step_diagonal);
        for (int i = 0; i < N; i++) begin
          ge1_rotated[i] <= rotate_in(ge1[i], step_diagonal);
          ge2_rotated[i] <= rotate_in(ge2[i], step_diagonal);
        end
      end else if (odd_tick) begin
        row_allow <= '0;
      end
    end
  end

  logic [N-1:0][N-1:0] req_rotated;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int p = 0; p < N; p++) begin
        req_rotated[i][p] = grant_rotated[i][(p+1)%N] ? ge2_rotated[i][p] : ge1_rotated[i][p];
      end
    end
  end

  lbs_cioq_arb #(
      .CFG(CFG)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (arb_start),
      .req          (req_rotated),
      .diagonal     (diagonal),
      .row_allow    (row_allow),
      .col_allow    (col_allow_rotated),
      .grant_valid  (grant_valid),
      .grant        (grant),
      .grant_rotated(grant_rotated)
  );

  // Capture of this node's counts for round r, in the odd cycle of slot (r + 1)N - 1. A count is
  // 0 for a destination held down, excluded or missing, and all are 0 while we are not a voter.
  logic    [VOTE_RING-1:0] voter_round;
  logic    [        N-1:0] capture_excl;
  logic                    capture_voter;
  counts_t                 capture_counts;
  counts_t                 own_counts     [2];
  logic                    own_parity;
  logic    [        N-1:0] own_rows;
  logic    [   SLICES-1:0] own_slices;

  always_comb begin
    capture_voter  = voter_round[capture_vote_index];
    capture_counts = '0;
    for (int x = 0; x < SLICES; x++) begin
      for (int b = 0; b < LBS_CIOQ_SLICE; b++) begin
        if ((capture_slice == SLICE_W'(x)) && (x * LBS_CIOQ_SLICE + b < N) && capture_voter &&
            !dst_down[x*LBS_CIOQ_SLICE+b] && !capture_excl[x*LBS_CIOQ_SLICE+b]) begin
          if (dst_cells[x*LBS_CIOQ_SLICE+b][LBS_CELL_CNT_W-1:CNT_W] != '0) capture_counts[b] = '1;
          else capture_counts[b] = dst_cells[x*LBS_CIOQ_SLICE+b][CNT_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_counts[0] <= '0;
      own_counts[1] <= '0;
      own_parity    <= 1'b0;
      own_rows      <= '0;
      own_slices    <= '0;
    end else begin
      own_rows <= '0;
      for (int x = 0; x < SLICES; x++) own_slices[x] <= capture_slice == SLICE_W'(x);
      if (capture) begin
        own_counts[capture_parity] <= capture_counts;
        own_parity <= capture_parity;
        own_rows[self_id] <= 1'b1;
      end
      // A node that is not voting captures zeros, but a capture from before it left service
      // could still be read for a round of its new time, so both are cleared.
      if (!cioq_on || !in_service) begin
        own_counts[0] <= '0;
        own_counts[1] <= '0;
      end
    end
  end

  // Received blocks, placed in the cycle after they arrive. Only a block of the previous
  // receive slot is taken, as the receiver gives them, so that every part meets its window.
  // The count part's round is (slot - COUNT_OFFSET) / N and the list part's
  // (slot - LIST_OFFSET) / N.
  logic [SIG_W-1:0] sig_ring[RING];
  logic [7:0] rx_age;
  logic rx_take;
  // Slot minus offset: its low bits are the place in the window, and only the round is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NODE_BITS+RING_W-1:0] rx_count_shift;
  logic [NODE_BITS+RING_W-1:0] rx_list_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RING_W-1:0] rx_count_index;
  logic count_borrow;
  logic [LBS_NODE_W-1:0] rx_src_q;
  counts_t rx_count_q;
  logic [LBS_CIOQ_MISS_W-1:0] rx_missed_q;
  logic rx_voter_q;
  logic rx_q_valid;
  logic [RING_W-1:0] count_index;
  logic [RING_W-1:0] list_index;
  logic [SLICE_W-1:0] rx_slice_of_count;
  logic [N-1:0] fold_rows;
  logic [SLICES-1:0] fold_slices;
  logic count_differs;

  always_comb begin
    rx_age = slot_time.rx_slot[7:0] - rx.slot[7:0];
    rx_take = rx_valid && rx.block.present && (32'(rx.src) < N) && (rx.src != node_id) &&
        (rx_age == 8'd1);
    rx_count_shift = rx.slot[NODE_BITS+RING_W-1:0] - (NODE_BITS + RING_W)'(COUNT_OFFSET);
    rx_list_shift = rx.slot[NODE_BITS+RING_W-1:0] - (NODE_BITS + RING_W)'(LIST_OFFSET);
    rx_count_index = rx_count_shift[NODE_BITS+:RING_W];
    // The block's slot is the receive slot before the current one, so its count round is
    // (rx_slot - COUNT_OFFSET - 1) / N
    count_borrow = slot_time.rx_slot[NODE_BITS-1:0] < NODE_BITS'((COUNT_OFFSET + 1) % N);
    rx_slice_of_count =
        slice_less(rx_slice, SLICE_W'(((COUNT_OFFSET + 1) / N) % K) + SLICE_W'(count_borrow));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_src_q      <= '0;
      rx_count_q    <= '0;
      rx_missed_q   <= '0;
      rx_voter_q    <= 1'b0;
      rx_q_valid    <= 1'b0;
      count_index   <= '0;
      list_index    <= '0;
      fold_rows     <= '0;
      fold_slices   <= '0;
      count_differs <= 1'b0;
    end else begin
      rx_q_valid <= rx_take;
      // The counts take the row and slice one-hot, decoded here so that they come from flops
      fold_rows  <= '0;
      if (rx_take) fold_rows[rx.src[NODE_BITS-1:0]] <= 1'b1;
      for (int x = 0; x < SLICES; x++) fold_slices[x] <= rx_slice_of_count == SLICE_W'(x);
      if (rx_take) begin
        rx_src_q <= rx.src;
        rx_count_q <= rx.block.count;
        rx_missed_q <= rx.block.missed;
        rx_voter_q <= rx.block.voter;
        count_index <= rx_count_index;
        list_index <= rx_list_shift[NODE_BITS+:RING_W];
        count_differs <= rx.block.sig != sig_ring[rx_count_index];
      end
    end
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
      .time_ok          (time_ok),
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
      .count_src        (rx_src_q[NODE_BITS-1:0]),
      .count_sig_differs(count_differs),
      .list_valid       (rx_q_valid),
      .list_index       (list_index),
      .list_src         (rx_src_q[NODE_BITS-1:0]),
      .list_missed      (rx_missed_q),
      .list_voter       (rx_voter_q),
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
      .grant      (grant),
      .clear      (tick && count_clear),
      .restart    (!time_ok),
      .start      (start_hits),
      .apply      (apply_hits),
      .fold_rows  (fold_rows),
      .fold_slices(fold_slices),
      .fold_count (rx_count_q),
      .own_rows   (own_rows),
      .own_slices (own_slices),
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
  logic                                 match_step;
  logic                                 match_ok;
  logic [LBS_SLOT_W-1:0]                match_mslot;
  logic [         N-1:0]                row_granted;
  logic [         N-1:0][NODE_BITS-1:0] row_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q       <= 1'b0;
      match_step  <= 1'b0;
      match_ok    <= 1'b0;
      match_mslot <= '0;
    end else begin
      run_q      <= arb_start && run_ok;
      match_step <= step_valid;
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
  logic                                  obs_live_q;
  logic  [         N-1:0][NODE_BITS-1:0] obs_out_q;
  logic  [         N-1:0][        N-1:0] obs_req_early;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q  <= 1'b0;
      pick_q        <= '0;
      obs_valid_q   <= 1'b0;
      obs_mslot_q   <= '0;
      obs_req_q     <= '0;
      obs_granted_q <= '0;
      obs_live_q    <= 1'b0;
      obs_out_q     <= '0;
      obs_req_early <= '0;
    end else begin
      pick_valid_q <= match_step;
      obs_valid_q  <= match_step;
      if (match_step) begin
        pick_q.mslot <= match_mslot;
        pick_q.valid <= grant_valid && match_ok && row_granted[self_id] &&
            voter_round[match_mslot[NODE_BITS+:VOTE_W]] && cioq_on && in_service;
        pick_q.out <= LBS_NODE_W'(row_out[self_id]);
        obs_mslot_q <= match_mslot;
        obs_granted_q <= (grant_valid && match_ok) ? row_granted : '0;
        obs_live_q <= grant_valid && match_ok;
        obs_out_q <= (grant_valid && match_ok) ? row_out : '0;
      end
      // The requests as the arbiter took them, held until the odd cycle of slot t - 2
      if (tick_q) begin
        for (int i = 0; i < N; i++) begin
          obs_req_early[i] <= row_allow[i] ?
              rotate_out(req_rotated[i] & col_allow_rotated, diagonal) : '0;
        end
      end
      if (odd_tick) obs_req_q <= obs_req_early;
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
      obs_req[i][N-1:0]  = obs_live_q ? obs_req_q[i] : '0;
      obs_grant_valid[i] = obs_granted_q[i];
      obs_grant_out[i]   = LBS_NODE_W'(obs_out_q[i]);
    end
  end

  // Signature of each round, over its matchings in order, in the odd cycle of slot t - 2
  logic [   SIG_W-1:0] sig_state;
  logic [   SIG_W-1:0] sig_base;
  logic [   SIG_W-1:0] sig_next;
  logic [SIG_BITS-1:0] sig_bits;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      sig_bits[SIG_BITS-1-6*i-:6] = {obs_granted_q[i], LBS_NODE_W'(obs_out_q[i])};
    end
    sig_base = (obs_mslot_q[NODE_BITS-1:0] == '0) ? SIG_INIT : sig_state;
    for (int b = 0; b < SIG_W; b++) sig_next[b] = ^({sig_bits, sig_base} & SIG_MASKS[b]);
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

  // Own block of slot s, in three steps: the rounds of its two parts from the time of the even
  // cycle of slot s - 4, the parts in the odd cycle, and the block with its slot number from the
  // time of the even cycle of slot s - 3. A node enters service in the odd cycle after its time
  // jumps, so the block of its first cell in service already has the new slot number. Its parts
  // were looked up on the old time, so in the cycle of a jump they are replaced by those of a
  // node that was in service for none of their rounds. The transmitter adds a block only to
  // cells that it sends in service, and valid does not wait for the node state.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NODE_BITS+RING_W-1:0] tx_count_shift;
  logic [NODE_BITS+INDEX_W-1:0] tx_list_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RING_W-1:0] tx_count_round;
  logic [INDEX_W-1:0] tx_list_round;
  lbs_cioq_block_t parts_next;
  lbs_cioq_block_t parts_q;
  logic parts_fresh;
  tx_t tx_next;
  tx_t tx_q;

  always_comb begin
    tx_count_shift = slot_time.slot[NODE_BITS+RING_W-1:0] - (NODE_BITS + RING_W)'(COUNT_OFFSET - 4);
    tx_list_shift = slot_time.slot[NODE_BITS+INDEX_W-1:0] - (NODE_BITS + INDEX_W)'(LIST_OFFSET - 4);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_count_round <= '0;
      tx_list_round  <= '0;
    end else if (!slot_time.odd) begin
      tx_count_round <= tx_count_shift[NODE_BITS+:RING_W];
      tx_list_round  <= tx_list_shift[NODE_BITS+:INDEX_W];
    end
  end

  always_comb begin
    tx_list_index = tx_list_round[RING_W-1:0];
    parts_next = '0;
    parts_next.count = own_counts[tx_count_round[0]];
    parts_next.sig = sig_ring[tx_count_round];
    parts_next.missed = tx_missed;
    parts_next.voter = voter_round[tx_list_round[VOTE_W-1:0]];
    parts_next.present = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parts_q     <= '0;
      parts_fresh <= 1'b0;
    end else if (slot_time.odd) begin
      parts_q     <= parts_next;
      parts_fresh <= time_ok;
    end
  end

  always_comb begin
    tx_next = '0;
    tx_next.valid = cioq_on && slot_time.tx_enable;
    tx_next.slot = slot_plus(slot_time.slot, 3'd3);
    tx_next.block = parts_q;
    if (!time_ok || !parts_fresh) begin
      tx_next.block.count  = '0;
      tx_next.block.sig    = SIG_INIT;
      tx_next.block.missed = LBS_CIOQ_MISS_MANY;
      tx_next.block.voter  = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tx_q <= '0;
    else if (!slot_time.odd) tx_q <= tx_next;
  end

  assign tx_block = tx_q;

`ifndef SYNTHESIS
  // Checks of the time base and the block's slot hold once the time has run on for a few
  // cycles, since a reset, a relock or a timing relearn makes it jump.
  // The logic tracks only the low bits of the time, which a relearn can leave unchanged while
  // the upper bits jump, so these checks also follow the whole slot number.
  logic [LBS_SLOT_W-1:0] sva_ahead;
  logic [           3:0] sva_history;
  logic                  sva_steady;
  logic [LBS_SLOT_W-1:0] sva_expect_slot;
  logic                  sva_time_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_history     <= '0;
      sva_expect_slot <= '0;
    end else begin
      sva_history     <= {sva_history[2:0], sva_time_ok};
      sva_expect_slot <= slot_time.slot + LBS_SLOT_W'(slot_time.odd);
    end
  end

  assign sva_time_ok = time_ok && (slot_time.slot == sva_expect_slot);
  assign sva_ahead   = slot_plus(slot_time.slot, 3'd3);
  assign sva_steady  = sva_time_ok && (sva_history == '1);

  a_step_odd :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> slot_time.odd);
  a_step_diagonal :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid && sva_steady |-> step_diagonal == step.mslot[NODE_BITS-1:0] + 1'b1);
  a_step_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid && sva_steady |-> step.mslot == sva_ahead);
  a_step_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid && sva_steady && $past(
      step_valid, 2
  ) |-> step.mslot == $past(
      step.mslot, 2
  ) + 1'b1);
  a_pick_latency :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> ##2 pick_valid);
  a_pick_has_step :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> $past(step_valid, 2));
  a_grants_even :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> !slot_time.odd);
  a_decodes :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_steady |-> tick == !slot_time.odd && odd_tick == slot_time.odd);
  a_pick_is_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && pick.valid |-> obs_granted_q[self_id] &&
      LBS_NODE_W'(obs_out_q[self_id]) == pick.out && obs_mslot == pick.mslot);
  a_empty_when_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick && (row_allow == '0) |=> ##1 grant == '0);
  // The block is for three slots on in an odd cycle that follows on from its even cycle, the
  // first cycle after a jump included, and holds over the next even cycle
  a_block_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_time.odd && sva_time_ok |-> tx_block.slot == slot_plus(
      slot_time.slot, 3'd3
  ));
  // The block loads only at the edge that ends an even cycle, so it holds from an odd cycle into
  // the next, unless a reset asserts at the edge between them. A one-cycle reset has lifted by
  // the next edge, where the disable no longer covers it, so the sampled rst_n leaves that
  // cycle out.
  a_block_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      slot_time.odd
  ) |-> $stable(
      tx_block
  ));
  a_rx_slot_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid && sva_steady && rx.block.present |-> rx_age == 8'd1);
  a_own_not_received :
  assert property (@(posedge clk) disable iff (!rst_n) rx_q_valid |-> rx_src_q != node_id);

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
        obs_valid && obs_grant_valid[i] |-> obs_req[i][obs_out_q[i]]);
    a_obs_maximal :
    assert property (@(posedge clk) disable iff (!rst_n)
        obs_valid && !obs_grant_valid[i] |-> (obs_req[i][N-1:0] & ~sva_cols) == '0);
  end
`endif

endmodule
