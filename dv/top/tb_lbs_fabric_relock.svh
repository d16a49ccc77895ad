// Marker lock counters of one node over losses of lock, a slip, datapath resets and a loss that
// a reset cuts short, each event caused by the testbench and its counts taken from the rules

typedef struct {
  string name;
  int drift;
  int lock_lost;
  int relocked;
  int misalign;
  int in_service;
} relock_event_t;

relock_event_t relock_events[$];
longint unsigned relock_counts[5];
int unsigned relock_counters[5] = '{
    lbs_reg_pkg::LBS_CNT_DRIFT,
    lbs_reg_pkg::LBS_CNT_LOCK_LOST,
    lbs_reg_pkg::LBS_CNT_RELOCKED,
    lbs_reg_pkg::LBS_CNT_MISALIGN,
    lbs_reg_pkg::LBS_CNT_IN_SERVICE
};
string relock_names[5] = '{"DRIFT", "LOCK_LOST", "RELOCKED", "MISALIGN", "IN_SERVICE"};

task automatic relock_read(int unsigned node, output longint unsigned values[5]);
  for (int n = 0; n < 5; n++) read_counter(node, relock_counters[n], values[n]);
endtask

// The victim's counters moved by exactly the event's counts, and so did its entries into
// service as the fabric showed them
task automatic relock_check(int unsigned node, relock_event_t event_counts, longint entries);
  longint unsigned now[5];
  int expected[5];
  relock_read(node, now);
  expected = '{
      event_counts.drift,
      event_counts.lock_lost,
      event_counts.relocked,
      event_counts.misalign,
      event_counts.in_service
  };
  for (int n = 0; n < 5; n++) begin
    check_count($sformatf("node %0d after %s", node, event_counts.name), relock_names[n],
                now[n] - relock_counts[n], expected[n]);
  end
  check_count($sformatf("node %0d after %s", node, event_counts.name),
              "entries into service on the fabric", fabmon.service_entries[node] - entries,
              event_counts.in_service);
  $display(
      "node %0d after %s: DRIFT +%0d, LOCK_LOST +%0d, RELOCKED +%0d, MISALIGN +%0d, IN_SERVICE +%0d",
      node, event_counts.name, now[0] - relock_counts[0], now[1] - relock_counts[1],
      now[2] - relock_counts[2], now[3] - relock_counts[3], now[4] - relock_counts[4]);
  relock_counts = now;
  relock_events.push_back(event_counts);
endtask

// No marker for some slots from an even cycle on
task automatic relock_drop_marker(int unsigned node, int unsigned slots, output longint start);
  while (cycle_count % 2 != 1) @(posedge clk);
  between_edges();
  start = longint'(cycle_count) + 1;
  fabric.drop_marker(node, slots);
  fabmon.syncing_since[node] = start;
  fabmon.first_syncing[node] = -1;
  $display("node %0d: no marker for %0d slots from cycle %0d", node, slots, start);
endtask

// Peers time the node out; software clears the fences at both ends once they have
task automatic relock_refence(int unsigned node, int unsigned peers[$]);
  logic [31:0] down;
  wait_peer_down(node, peers, 4000);
  wait_cycles(4 * N);
  foreach (peers[n]) clear_fence(peers[n], node);
  apb[node].read(lbs_reg_pkg::LBS_REG_PEER_DOWN, down);
  foreach (peers[n]) if (down[peers[n]]) clear_fence(node, peers[n]);
endtask

task automatic relock_datapath_reset(int unsigned node, int unsigned hold_cycles);
  between_edges();
  fabric.hold_node_reset(node, 1);
  model.restart_source(node);
  traffic[node].forget_open_cells();
  egress_mon[node].hold_exempt = 1;
  reasm_ref.reset_node(node);
  wait_cycles(6);
  for (int k = 0; k < N; k++) begin
    for (int c = 0; c < 8; c++) begin
      fabmon.last_seq.delete(lbs_tb_model::key(node, k, c));
      fabmon.deliver_seq.delete(lbs_tb_model::key(node, k, c));
    end
  end
  void'(egress_mon[node].abandon());
  wait_cycles(hold_cycles - 6);
  #1 fabric.hold_node_reset(node, 0);
  $display("node %0d: rst_n low for %0d cycles, released in cycle %0d", node, hold_cycles,
           cycle_count);
endtask

task automatic relock_count();
  int unsigned peers[$];
  longint start;
  longint entries;
  longint took;
  relock_event_t expected;
  others_than(victim, peers);
  traffic_for(traffic_cycles / 4);
  enter_fault_phase();
  reasm_checked[victim] = 0;
  cell_counts_checked   = 0;
  relock_read(victim, relock_counts);

  // Short loss in service: two faulty slots are counted, the lock is lost and taken again
  entries = fabmon.service_entries[victim];
  relock_drop_marker(victim, LOCK_LOSS_SLOTS, start);
  wait_rejoin(victim, entries, 20_000, took);
  expected = '{"a short loss of lock", LOCK_LOSS_SLOTS, 1, 1, 0, 1};
  relock_check(victim, expected, entries);

  // Long loss in service: faults are counted only while the lock is held, so two of them. The
  // peers fence the node, which relocks on the marker and syncs once the fences are cleared.
  traffic[victim].enabled = 0;
  foreach (traffic[i]) traffic[i].dst_enabled[victim] = 0;
  entries = fabmon.service_entries[victim];
  relock_drop_marker(victim, 8 * N, start);
  wait (fabric.marker_drop_slots[victim] == 0);
  relock_refence(victim, peers);
  wait_rejoin(victim, entries, 20_000, took);
  expected = '{"a long loss of lock", 2, 1, 1, 0, 1};
  relock_check(victim, expected, entries);
  traffic[victim].enabled = 1;
  foreach (traffic[i]) traffic[i].dst_enabled[victim] = 1;
  traffic_for(traffic_cycles / 8);

  // Slip: the receiver sees everything N slots late and the peers see stamps one slot off. The
  // marker keeps its phase, so only the majority rule acts.
  entries = fabmon.service_entries[victim];
  while (cycle_count % 2 != 1) @(posedge clk);
  between_edges();
  fabric.delay_rx(victim, N);
  fabric.restamp_node(victim, 1);
  start = longint'(cycle_count) + 1;
  fabmon.unchecked[victim] = 1;
  fabmon.syncing_since[victim] = start;
  fabmon.first_syncing[victim] = -1;
  while (fabmon.first_syncing[victim] < 0) begin
    @(posedge clk);
    if (longint'(cycle_count) > start + 16 * N) begin
      $fatal(1, "node %0d: no syncing status cell within %0d slots of its slip", victim, 8 * N);
    end
  end
  between_edges();
  fabric.delay_rx(victim, 0);
  fabric.restamp_node(victim, 0);
  fabmon.unchecked[victim] = 0;
  wait_rejoin(victim, entries, 20_000, took);
  expected = '{"a slip", 0, 0, 0, 1, 1};
  relock_check(victim, expected, entries);
  traffic_for(traffic_cycles / 8);

  // Datapath reset in service: the first lock after it is not a relock, and the move to
  // unlocked happens while the datapath is isolated, where events are not counted
  traffic[victim].enabled = 0;
  while (driver[victim].busy) @(posedge clk);
  entries = fabmon.service_entries[victim];
  relock_datapath_reset(victim, 40);
  relock_refence(victim, peers);
  wait_rejoin(victim, entries, 40_000 + CFG.voq_cells, took);
  expected = '{"a datapath reset", 0, 0, 0, 0, 1};
  relock_check(victim, expected, entries);
  traffic[victim].enabled = 1;
  traffic_for(traffic_cycles / 8);

  // Loss in service cut short by a datapath reset before the marker returns: counted as a loss,
  // never as a relock
  traffic[victim].enabled = 0;
  while (driver[victim].busy) @(posedge clk);
  entries = fabmon.service_entries[victim];
  relock_drop_marker(victim, 8 * N, start);
  wait_cycles(2 * (LOCK_LOSS_SLOTS + 2));
  relock_datapath_reset(victim, 40);
  if (fabric.marker_drop_slots[victim] == 0) begin
    $fatal(1, "node %0d: the marker returned before its reset", victim);
  end
  relock_refence(victim, peers);
  wait_rejoin(victim, entries, 40_000 + CFG.voq_cells, took);
  expected = '{"a loss of lock and a reset before the marker returned", 2, 1, 0, 0, 1};
  relock_check(victim, expected, entries);
  traffic[victim].enabled = 1;
  traffic_for(traffic_cycles / 8);

  // CTRL.ENABLE cleared in service keeps the lock and counts a loss only; a marker loss while
  // the node is unlocked then counts only the relock
  begin
    logic [31:0] ctrl;
    traffic[victim].enabled = 0;
    while (driver[victim].busy) @(posedge clk);
    entries = fabmon.service_entries[victim];
    apb[victim].read(lbs_reg_pkg::LBS_REG_CTRL, ctrl);
    apb[victim].write(lbs_reg_pkg::LBS_REG_CTRL,
                      ctrl & ~(32'h1 << lbs_reg_pkg::LBS_CTRL_ENABLE_LSB));
    wait_cycles(8 * N);
    expected = '{"CTRL.ENABLE cleared", 0, 1, 0, 0, 0};
    relock_check(victim, expected, entries);
    relock_drop_marker(victim, LOCK_LOSS_SLOTS, start);
    wait_cycles(2 * (LOCK_LOSS_SLOTS + 4));
    expected = '{"a loss of lock while unlocked", LOCK_LOSS_SLOTS, 0, 1, 0, 0};
    relock_check(victim, expected, entries);

    // A marker moved by one cycle for good gives two faulty slots and an immediate relock on
    // the moved marker, and so does its move back
    for (int shift = 1; shift >= 0; shift--) begin
      between_edges();
      fabric.shift_marker(victim, shift);
      wait_cycles(8 * N);
      expected = '{shift ? "a marker moved by one cycle" : "the marker moved back", 2, 0, 1, 0, 0};
      relock_check(victim, expected, entries);
    end
    apb[victim].write(lbs_reg_pkg::LBS_REG_CTRL,
                      ctrl | (32'h1 << lbs_reg_pkg::LBS_CTRL_ENABLE_LSB));
    relock_refence(victim, peers);
    wait_rejoin(victim, entries, 20_000, took);
    expected = '{"CTRL.ENABLE set again", 0, 0, 0, 0, 1};
    relock_check(victim, expected, entries);
    traffic[victim].enabled = 1;
  end

  // Clean traffic again, and the account from here
  traffic_for(recovery_cycles);
  quiesce(40_000);
  new_account();
  fabmon.allow_loss = 0;
  scoreboard.allow_loss = 0;
  lossy = 0;
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
  fabmon.quiet_from.delete();
  reasm_checked[victim] = 1;
  cell_counts_checked   = 1;
  resume_exact();
  traffic_for(traffic_cycles / 2);
  $display("node %0d: marker lock counters checked over %0d events", victim, relock_events.size());
endtask
