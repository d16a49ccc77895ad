// Unit testbench of the intermediate store

`ifndef LBS_TB_CFG
`define LBS_TB_CFG LBS_CFG_N4
`endif

// Storage array of the store's RAM, for error injection
`ifndef LBS_MID_MEM
`define LBS_MID_MEM u_dut.u_store.gen_flops.mem_q
`endif

module tb_lbs_mid;
  import lbs_pkg::*;

  localparam lbs_cfg_t CFG = lbs_pkg::`LBS_TB_CFG;
  localparam int N = CFG.nodes;
  localparam int NODE_BITS = $clog2(N);
  localparam int CODE_W = CFG.secded ? LBS_CELL_W + secded_check_bits(LBS_CELL_W) : LBS_CELL_W;

  // Pipeline constants of the specification, kept apart from the package on purpose
  localparam int L_SLOTS = 6;
  localparam int M_SLOTS = 1;
  localparam longint START_SLOT = 10000;
  localparam longint JUMP_SLOTS = 1000;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  lbs_time_t       slot_time;
  lbs_ctrl_t       ctrl;
  lbs_peer_state_e peer_state   [LBS_MAX_NODES];
  logic            mid_wr_valid;
  lbs_mid_wr_t     mid_wr;
  logic            mid_rd_valid;
  lbs_mid_rd_t     mid_rd;
  lbs_mid_ev_t     ev;

  lbs_mid #(
      .CFG(CFG)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot_time   (slot_time),
      .ctrl        (ctrl),
      .peer_state  (peer_state),
      .mid_wr_valid(mid_wr_valid),
      .mid_wr      (mid_wr),
      .mid_rd_valid(mid_rd_valid),
      .mid_rd      (mid_rd),
      .ev          (ev)
  );

  // Model state
  typedef struct {
    longint                mslot;
    int                    out;
    int                    input_node;
    longint                arrive;
    longint                drain;
    logic [LBS_CELL_W-1:0] word;
  } cell_t;

  typedef struct {
    int addr;
    int first_bit;
    int second_bit;
    bit double_flip;
  } flip_t;

  typedef struct {
    int              out;
    longint          from_slot;
    longint          to_slot;
    lbs_peer_state_e state;
  } fence_t;

  typedef struct {
    int conflict;
    int sec;
    int ded;
    int fenced;
    int stale;
  } counts_t;

  int                       errors = 0;
  string                    test_name;
  int                       lambda;
  int                       node;
  longint                   cycle;
  bit                       in_reset;
  cell_t                    batch        [ $];
  cell_t                    arrivals     [longint];
  logic    [LBS_CELL_W-1:0] expected     [longint];
  flip_t                    flips        [longint] [$];
  fence_t                   fences       [ $];
  longint                   syncing_from [ $];
  longint                   syncing_to   [ $];
  counts_t                  want;
  counts_t                  got;
  int                       delivered;
  int                       distance_seen[];
  int                       flip_rate;
  int                       pair_seen    [ N]      [N] [2];

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // Reference formulas
  function automatic int offset_h();
    return L_SLOTS + N - 1 + lambda + M_SLOTS;
  endfunction

  function automatic int offset_d(int k);
    int h = offset_h();
    return h + (((k - h) % N) + N) % N;
  endfunction

  function automatic longint launch_slot(longint t, int i);
    for (longint s = t + L_SLOTS; s < t + L_SLOTS + N; s++) begin
      if ((s + t + i) % N == 0) return s;
    end
    $fatal(1, "no launch slot for t=%0d i=%0d", t, i);
    return -1;
  endfunction

  function automatic lbs_peer_state_e state_at(int k, longint slot);
    lbs_peer_state_e st = LBS_PEER_UP;
    foreach (fences[f]) begin
      if (fences[f].out == k && slot >= fences[f].from_slot && slot < fences[f].to_slot)
        st = fences[f].state;
    end
    return st;
  endfunction

  function automatic bit in_service_at(longint slot);
    foreach (syncing_from[w]) if (slot >= syncing_from[w] && slot < syncing_to[w]) return 0;
    return 1;
  endfunction

  // Leaving service dooms every held cell and every cell written before service returns. The
  // drain decision of slot s is taken in the even cycle of slot s-1.
  function automatic bit stale_by_service(longint arrive, longint drain);
    foreach (syncing_from[w]) begin
      if (drain > syncing_from[w] && (arrive < syncing_to[w] || drain - 1 < syncing_to[w]))
        return 1;
    end
    return 0;
  endfunction

  // A cell that passed its drain decision is still dropped as stale if the node leaves service in
  // its drain slot, because the transmitter no longer sends it
  function automatic bit left_at_drain(longint drain);
    foreach (syncing_from[w]) if (drain == syncing_from[w]) return 1;
    return 0;
  endfunction

  function automatic bit output_up_at_drain(int k, longint drain);
    return k == node || state_at(k, drain - 1) == LBS_PEER_UP;
  endfunction

  function automatic longint first_round(longint after);
    longint t = after;
    while (((t + node) % N) != 0) t++;
    return t;
  endfunction

  function automatic logic [LBS_CELL_W-1:0] random_word(longint t, int k, int i);
    logic [LBS_CELL_W-1:0] w;
    for (int b = 0; b < LBS_CELL_W / 32; b++) w[b*32+:32] = $urandom;
    w[63:0] = {16'(i), 16'(k), 32'(t)};
    return w;
  endfunction

  function automatic void add_cell(longint t, int i, int k);
    cell_t c;
    c.mslot = t;
    c.out = k;
    c.input_node = i;
    c.arrive = launch_slot(t, i) + lambda + 1;
    if (t + offset_d(k) - launch_slot(t, i) > 2 * N - 2 + lambda + M_SLOTS)
      fail($sformatf("t=%0d i=%0d k=%0d: launch to delivery over the bound", t, i, k));
    pair_seen[i][k][(t/N)%2]++;
    c.drain = t + offset_d(k);
    c.word  = random_word(t, k, i);
    batch.push_back(c);
  endfunction

  // A round of match slot t with output map[i] for input i
  function automatic void add_round(longint t, int map[]);
    for (int i = 0; i < N; i++) add_cell(t, i, map[i]);
  endfunction

  // Rule model: per (t, k) the earliest arrival owns the entry and later ones are conflicts.
  // The owner is dropped if its output is unusable at the drain, or on a double-bit error.
  function automatic void commit(longint not_before = 0);
    cell_t owners[string];
    batch.sort(c) with (c.arrive);
    foreach (batch[n]) begin
      cell_t c = batch[n];
      string key = $sformatf("%0d/%0d", c.mslot, c.out);
      if (c.arrive < not_before) continue;
      if (arrivals.exists(c.arrive)) $fatal(1, "two arrivals in slot %0d", c.arrive);
      arrivals[c.arrive] = c;
      if (owners.exists(key)) begin
        want.conflict++;
        continue;
      end
      owners[key] = c;
      distance_seen[c.drain-c.arrive]++;
      if (stale_by_service(c.arrive, c.drain)) begin
        want.stale++;
        continue;
      end
      if (!output_up_at_drain(c.out, c.drain)) begin
        want.fenced++;
        continue;
      end
      if (CFG.secded && flip_rate > 0 && c.drain - c.arrive >= 2 && ($urandom_range(
              99
          ) < flip_rate)) begin
        flip_t f;
        f.addr = ((c.mslot / N) % 2) * N + c.out;
        f.first_bit = $urandom_range(CODE_W - 1);
        do f.second_bit = $urandom_range(CODE_W - 1); while (f.second_bit == f.first_bit);
        f.double_flip = $urandom_range(1);
        flips[c.arrive+1].push_back(f);
        if (f.double_flip) begin
          want.ded++;
          continue;
        end
        want.sec++;
      end
      if (left_at_drain(c.drain)) begin
        want.stale++;
        continue;
      end
      if (expected.exists(c.drain)) $fatal(1, "two cells drained in slot %0d", c.drain);
      expected[c.drain] = c.word;
    end
    batch.delete();
  endfunction

  function automatic longint last_drain();
    longint last = 0;
    foreach (expected[s]) if (s > last) last = s;
    foreach (arrivals[s]) if (arrivals[s].drain > last) last = arrivals[s].drain;
    return last;
  endfunction

  // One cycle: drive the inputs at the falling edge, then check the outputs
  task automatic step();
    longint slot;
    bit     odd;
    @(negedge clk);
    slot                   = cycle >> 1;
    odd                    = cycle[0];

    slot_time              = '0;
    slot_time.slot         = LBS_SLOT_W'(slot);
    slot_time.rx_slot      = LBS_SLOT_W'(slot - lambda);
    slot_time.odd          = odd;
    slot_time.locked       = 1'b1;
    slot_time.tx_enable    = 1'b1;
    slot_time.input_enable = in_service_at(slot);
    slot_time.node_state   = in_service_at(slot) ? LBS_NODE_IN_SERVICE : LBS_NODE_SYNCING;
    // The slot timer holds the transmitter in the cycle before a state change
    slot_time.tx_hold      = odd && (in_service_at(slot) != in_service_at(slot + 1));
    for (int k = 0; k < LBS_MAX_NODES; k++) begin
      peer_state[k] = (k < N) ? state_at(k, slot) : LBS_PEER_DOWN;
    end

    mid_wr_valid = 1'b0;
    mid_wr = '0;
    if (!odd && arrivals.exists(slot)) begin
      if (!in_reset) begin
        mid_wr_valid = 1'b1;
        mid_wr.mslot = LBS_SLOT_W'(arrivals[slot].mslot);
        mid_wr.dst   = LBS_NODE_W'(arrivals[slot].out);
        mid_wr.word  = arrivals[slot].word;
      end
      arrivals.delete(slot);
    end

    if (!odd && flips.exists(slot)) begin
      flip_t now_flips[$] = flips[slot];
      foreach (now_flips[f]) begin
        `LBS_MID_MEM[now_flips[f].addr][now_flips[f].first_bit] ^= 1'b1;
        if (now_flips[f].double_flip)
          `LBS_MID_MEM[now_flips[f].addr][now_flips[f].second_bit] ^= 1'b1;
      end
      flips.delete(slot);
    end

    #1;
    if (!odd && expected.exists(slot)) begin
      if (!mid_rd_valid) begin
        fail($sformatf("slot %0d: expected cell (t=%0d) missing", slot, expected[slot][31:0]));
      end else if (mid_rd.word !== expected[slot]) begin
        fail($sformatf(
             "slot %0d: wrong cell, got t=%0d k=%0d i=%0d",
             slot,
             mid_rd.word[31:0],
             mid_rd.word[47:32],
             mid_rd.word[63:48]
             ));
      end else begin
        delivered++;
      end
      expected.delete(slot);
    end else if (mid_rd_valid) begin
      fail($sformatf(
           "slot %0d odd=%0d: unexpected cell t=%0d k=%0d i=%0d",
           slot,
           odd,
           mid_rd.word[31:0],
           mid_rd.word[47:32],
           mid_rd.word[63:48]
           ));
    end

    got.conflict += ev.conflict;
    got.sec += ev.sec;
    got.ded += ev.ded;
    got.fenced += ev.fenced_drop;
    got.stale += ev.stale_drop;
    cycle++;
  endtask

  task automatic run_to(longint slot);
    while ((cycle >> 1) < slot) step();
  endtask

  // Reset from an even cycle for four cycles; the next even cycle is the first one after it
  task automatic do_reset();
    if (cycle[0]) step();
    in_reset = 1'b1;
    rst_n = 1'b0;
    repeat (4) step();
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic check_counts(string phase);
    if (got != want) begin
      fail($sformatf(
           "%s: events conflict %0d/%0d sec %0d/%0d ded %0d/%0d fenced %0d/%0d stale %0d/%0d",
           phase,
           got.conflict,
           want.conflict,
           got.sec,
           want.sec,
           got.ded,
           want.ded,
           got.fenced,
           want.fenced,
           got.stale,
           want.stale
           ));
    end
    if (expected.size() != 0) fail($sformatf("%s: %0d cells never left", phase, expected.size()));
  endtask

  // Traffic patterns
  function automatic void rounds_shifted(longint t0, int count);
    int map[] = new[N];
    for (int r = 0; r < count; r++) begin
      for (int i = 0; i < N; i++) map[i] = (i + (r / 2)) % N;
      add_round(t0 + r * N, map);
    end
  endfunction

  function automatic void rounds_random(longint t0, int count, bit collide);
    int map[] = new[N];
    for (int r = 0; r < count; r++) begin
      for (int i = 0; i < N; i++) map[i] = i;
      map.shuffle();
      if (collide) foreach (map[i]) if ($urandom_range(2) == 0) map[i] = $urandom_range(N - 1);
      add_round(t0 + r * N, map);
    end
  endfunction

  task automatic start_node(int which);
    node = which;
    ctrl = '0;
    ctrl.enable = 1'b1;
    ctrl.node_id = LBS_NODE_W'(node);
    ctrl.lambda = LBS_LAMBDA_W'(lambda);
    do_reset();
  endtask

  task automatic drain_all();
    run_to(last_drain() + 3);
  endtask

  // Tests
  task automatic test_timing();
    for (int n = 0; n < N; n++) begin
      longint t0;
      start_node(n);
      t0 = first_round((cycle >> 1) + 2);
      rounds_shifted(t0, 2 * N);
      rounds_random(t0 + 2 * N * N, 4 * N, 1'b0);
      commit();
      drain_all();
    end
    foreach (pair_seen[i, k, b]) begin
      if (pair_seen[i][k][b] == 0)
        fail($sformatf("input %0d output %0d bank %0d never seen", i, k, b));
    end
    foreach (distance_seen[d]) begin
      if (distance_seen[d] == 0) fail($sformatf("no cell with drain %0d slots after arrival", d));
    end
  endtask

  task automatic test_conflict();
    for (int n = 0; n < N; n++) begin
      start_node(n);
      rounds_random(first_round((cycle >> 1) + 2), 8 * N, 1'b1);
      commit();
      drain_all();
    end
    if (want.conflict == 0) fail($sformatf("no conflict generated"));
  endtask

  task automatic test_secded();
    flip_rate = 60;
    for (int n = 0; n < N; n++) begin
      start_node(n);
      rounds_random(first_round((cycle >> 1) + 2), 8 * N, 1'b0);
      commit();
      drain_all();
    end
    if (CFG.secded && (want.sec == 0 || want.ded == 0)) fail($sformatf("no error injected"));
  endtask

  task automatic test_fenced();
    for (int n = 0; n < N; n++) begin
      longint now;
      start_node(n);
      now = cycle >> 1;
      fences.delete();
      for (int f = 0; f < 3 * N; f++) begin
        fence_t w;
        w.out = $urandom_range(N - 1);
        w.from_slot = now + $urandom_range(8 * N * N);
        w.to_slot = w.from_slot + $urandom_range(1, 3 * N);
        w.state = $urandom_range(1) ? LBS_PEER_DOWN : LBS_PEER_JOINING;
        fences.push_back(w);
      end
      // A random stretch out of service, and one of a single slot that long-held cells outlive
      syncing_from = {now + $urandom_range(4 * N * N), now + 6 * N * N};
      syncing_to   = {syncing_from[0] + $urandom_range(1, 2 * N), now + 6 * N * N + 1};
      rounds_random(first_round(now + 2), 8 * N + 4, 1'b0);
      commit();
      drain_all();
    end
    fences.delete();
    syncing_from.delete();
    syncing_to.delete();
    if (want.fenced == 0) fail($sformatf("no fenced drop generated"));
  endtask

  // Time jump with cells held, late and early arrivals, and a reset with cells held
  task automatic test_stale();
    for (int n = 0; n < N; n++) begin
      longint t0;
      longint jump_at;
      longint resume;
      int     held;
      start_node(n);
      // The node leaves service for the jump, as it does when it relearns its timing, so every
      // cell held over the jump is stale.
      t0 = first_round((cycle >> 1) + 2);
      jump_at = t0 + 5 * N + L_SLOTS + N + lambda + 1;
      syncing_from = {jump_at - 1, jump_at + JUMP_SLOTS};
      syncing_to = {jump_at, jump_at + JUMP_SLOTS + 2};
      held = want.stale;
      rounds_random(t0, 6, 1'b0);
      commit();
      if (want.stale == held) fail($sformatf("no cell held over the jump"));
      run_to(jump_at);
      cycle += 2 * JUMP_SLOTS;
      run_to((cycle >> 1) + 2 * N + 4);

      // Normal traffic again, with a late and an early arrival in free slots
      t0 = first_round((cycle >> 1) + 2);
      rounds_random(t0, 4, 1'b0);
      commit();
      resume = last_drain() + 2;
      begin
        cell_t late;
        cell_t early;
        late.out = (node + 1) % N;
        late.input_node = 0;
        late.arrive = resume;
        late.mslot = resume - offset_d(late.out) - 3;
        late.drain = late.mslot + offset_d(late.out);
        late.word = random_word(late.mslot, late.out, 0);
        arrivals[late.arrive] = late;
        early = late;
        early.arrive = resume + 1;
        early.mslot = early.arrive - offset_d(early.out) + 2 * N + 1;
        arrivals[early.arrive] = early;
        want.stale += 2;
      end
      run_to(resume + 4 * N);
      syncing_from.delete();
      syncing_to.delete();

      // Reset with cells held; a cell arrives in the first cycle after it
      t0 = first_round((cycle >> 1) + 2);
      rounds_random(t0, 3, 1'b0);
      commit();
      run_to(t0 + L_SLOTS + lambda + N + 3);
      expected.delete();
      arrivals.delete();
      do_reset();
      resume = cycle >> 1;
      if (cycle[0]) $fatal(1, "reset must end on an even cycle");
      begin
        int map[] = new[N];
        longint t = first_round(resume - lambda - 1 - L_SLOTS - N + 1);
        for (int i = 0; i < N; i++) map[i] = i;
        map.shuffle();
        add_round(t, map);
        add_round(t + N, map);
        commit(resume);
        if (!arrivals.exists(resume)) fail($sformatf("no arrival in the first cycle after reset"));
      end
      drain_all();
    end
  endtask

  initial begin
    #(10 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    #1 rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "timing";
    if (!$value$plusargs("lambda=%d", lambda)) lambda = 1;
    distance_seen = new[2 * N - 1];
    cycle = 2 * START_SLOT;
    want = '{default: 0};
    got = '{default: 0};
    flip_rate = 0;
    in_reset = 1'b0;
    ctrl = '0;
    mid_wr_valid = 1'b0;
    mid_wr = '0;
    slot_time = '0;
    for (int k = 0; k < LBS_MAX_NODES; k++) peer_state[k] = LBS_PEER_UP;

    case (test_name)
      "timing": test_timing();
      "conflict": test_conflict();
      "secded": test_secded();
      "fenced": test_fenced();
      "stale": test_stale();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    run_to((cycle >> 1) + 4);
    check_counts(test_name);
    $display(
        "%s: lambda %0d, %0d cells delivered, conflict %0d sec %0d ded %0d fenced %0d stale %0d",
        test_name, lambda, delivered, got.conflict, got.sec, got.ded, got.fenced, got.stale);
    if (delivered == 0) fail($sformatf("nothing delivered"));
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
