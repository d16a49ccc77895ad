// Fabric transmit port through datapath resets at chosen cycles of the slot

// Cycles from the first low cycle of rst_n to the first isolated one
localparam int unsigned ISOLATED_FROM = 3;

// Per-cycle record of the transmit port around each reset
longint sos_watch_from = FOREVER;
longint sos_fall = FOREVER;
longint sos_back = FOREVER;
longint sos_last_marker = -1;
longint sos_last_word = -1;
longint sos_first_marker_after = -1;
longint sos_first_word_after = -1;
int unsigned sos_checked_cycles = 0;

function automatic void sos_sample(longint c);
  bit even;
  bit marker;
  bit word;
  even   = c % 2 == 0;
  marker = fab_tx_sos === 1'b1;
  word   = fab_tx_valid === 1'b1;
  sos_checked_cycles++;

  // Before isolation the port keeps the in-service pattern of the loopback node
  if (c < sos_fall + ISOLATED_FROM) begin
    if (!word || marker != even) begin
      fail("sos_before_isolation", $sformatf(
           "fab_tx_valid %b fab_tx_sos %b in cycle %0d, rst_n first low in %0d",
           fab_tx_valid,
           fab_tx_sos,
           c,
           sos_fall
           ));
    end
    if (marker) sos_last_marker = c;
    if (word) sos_last_word = c;
    return;
  end

  // Isolated, in reset and initializing, and quiet until software starts the node again
  if (c < sos_back) begin
    if (marker || word) begin
      fail("sos_isolated", $sformatf(
           "fab_tx_valid %b fab_tx_sos %b in cycle %0d, isolated from %0d",
           fab_tx_valid,
           fab_tx_sos,
           c,
           sos_fall + ISOLATED_FROM
           ));
    end
    return;
  end

  // Syncing again: a word in an even cycle goes with the marker of its slot
  if (marker && sos_first_marker_after < 0) sos_first_marker_after = c;
  if (word && sos_first_word_after < 0) sos_first_word_after = c;
  if (even && sos_first_marker_after >= 0 && !marker) begin
    fail("sos_after_reset", $sformatf("no slot marker in even cycle %0d while syncing", c));
  end
  if (even && word && !marker) begin
    fail("sos_after_reset", $sformatf("cell without the slot marker in even cycle %0d", c));
  end
endfunction

// One reset of the datapath alone, first low in a cycle of the given parity and, where
// slot_position is not negative, in the slot of that position modulo N
task automatic sos_one_reset(int unsigned parity, int slot_position, int unsigned hold);
  longint fall;
  longint last_word;
  longint last_marker;
  longint unsigned relocked_before;
  longint unsigned drift_before;
  longint unsigned value;

  read_counter(LBS_CNT_RELOCKED, relocked_before);
  read_counter(LBS_CNT_DRIFT, drift_before);
  traffic_on = 1;
  wait_cycles(rng.range(200, 500));

  // Called after an edge, so the first low cycle is the next one
  while ((cyc() + 1) % 2 != parity || (slot_position >= 0 && slot_of(
      cyc() + 1
  ) % N != slot_position)) begin
    @(posedge clk);
  end
  sos_fall = cyc() + 1;
  sos_back = FOREVER;
  sos_last_marker = -1;
  sos_last_word = -1;
  sos_first_marker_after = -1;
  sos_first_word_after = -1;
  sos_watch_from = sos_fall - 4 * N;
  full_to = sos_fall + ISOLATED_FROM - 1;
  dp_reset_assert();
  fall = dp_fall;
  if (fall != sos_fall) $fatal(1, "reset fall in cycle %0d, planned %0d", fall, sos_fall);
  traffic_on = 0;
  send_queue.delete();
  quiet_from = fall + ISOLATED_FROM;
  quiet_to = FOREVER;
  sos_quiet_from = fall + ISOLATED_FROM;
  $display("datapath reset first low in cycle %0d (%s, slot position %0d) for %0d cycles", fall,
           fall % 2 == 0 ? "even" : "odd", slot_of(fall) % N, hold);
  wait_until(fall + hold - 1);
  dp_reset_release();
  wait_init_done(INIT_LIMIT + 200);

  // The last slot before isolation: with c + 3 odd it keeps its marker and even cell, with
  // c + 3 even it is the slot that ends in cycle c + 2
  last_word   = fall + ISOLATED_FROM - 1;
  last_marker = last_word - last_word % 2;
  if (sos_last_word != last_word || sos_last_marker != last_marker) begin
    fail("sos_last_slot", $sformatf(
         "last word in cycle %0d and last marker in cycle %0d, expected %0d and %0d",
         sos_last_word,
         sos_last_marker,
         last_word,
         last_marker
         ));
  end

  // Nothing during the quiet time after initialization, then back as master
  wait_cycles(2 * (2 * N + fab_lambda + 4) + 16);
  sos_back = cyc() + 1;
  cold_start(1);
  full_from = cyc() + 2;
  full_to   = FOREVER;
  if (sos_first_word_after < 0 || sos_first_marker_after < 0 ||
      sos_first_marker_after > sos_first_word_after) begin
    fail("sos_after_reset", $sformatf(
         "first marker after the reset in cycle %0d, first word in cycle %0d",
         sos_first_marker_after,
         sos_first_word_after
         ));
  end
  sos_watch_from = FOREVER;
  wait_input_enable();

  // The marker never stopped at the port, so the reset neither relocks nor drifts
  read_counter(LBS_CNT_RELOCKED, value);
  if (value != relocked_before) begin
    fail("counter", $sformatf(
         "RELOCKED went from %0d to %0d over a datapath reset", relocked_before, value));
  end
  read_counter(LBS_CNT_DRIFT, value);
  if (value != drift_before) begin
    fail("counter", $sformatf(
         "DRIFT went from %0d to %0d over a datapath reset", drift_before, value));
  end
endtask

task automatic test_sos_reset();
  int unsigned holds[$] = '{4, 5, 6, 7, 9, 24, 60};
  longint from;
  // Started by the test rather than as a process of the module, to keep the seeds of the other
  // tests as they were
  fork
    forever begin
      @(posedge clk);
      if (cyc() >= sos_watch_from) sos_sample(cyc());
    end
  join_none
  bring_up(1000);
  full_from = cyc() + 2;
  traffic_gap_max = 4;
  traffic_len_max = 900;

  // Both parities, each at every slot position, with hold times from the shortest allowed
  for (int n = 0; n < 2 * N; n++) begin
    sos_one_reset(n % 2, (n / 2) % N, holds[n%holds.size()]);
  end
  sos_one_reset(0, -1, holds[rng.below(holds.size())]);
  sos_one_reset(1, -1, holds[rng.below(holds.size())]);
  $display("transmit port checked in %0d cycles around %0d resets", sos_checked_cycles, 2 * N + 2);

  // A clean account after the last reset
  from = cyc();
  read_counters(0);
  traffic_gap_max = 24;
  traffic_len_max = 700;
  run_traffic(1500);
  drain(3000, 40000);
  read_counters(1);
  account(0, 1, from, "after the last reset");
endtask
