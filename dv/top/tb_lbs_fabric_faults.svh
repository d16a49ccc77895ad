// Fault scenarios of the top-level tests: a peer that dies, resets, loss of lock, a cut link,
// epoch switches and a long egress stall

// Receive slots without a marker that make a node unlocked; it sends nothing from the next one
localparam int unsigned LOCK_LOSS_SLOTS = 2;

int unsigned victim = 2;
int unsigned cut_src = 3;
int unsigned cut_dst = 1;
int unsigned recovery_cycles = 3000;
int unsigned stall_cycles = 4096;
longint first_ready[N];

task automatic run_scenario();
  void'($value$plusargs("victim=%d", victim));
  void'($value$plusargs("cut_src=%d", cut_src));
  void'($value$plusargs("cut_dst=%d", cut_dst));
  void'($value$plusargs("recovery=%d", recovery_cycles));
  void'($value$plusargs("stall_cycles=%d", stall_cycles));
  case (test_name)
    "peer_dies": peer_dies();
    "reset_alone": reset_alone(victim, 0);
    "reset_master": reset_alone(0, 0);
    "rejoin_wrap": reset_alone(0, 0);
    "dies_joining": reset_alone(victim, 1);
    "lock_short": lock_loss(0);
    "lock_long": lock_loss(1);
    "slot_slip": slot_slip();
    "receive_slip": receive_slip();
    "link_cut": link_cut_oneway();
    "switch": epoch_switch(-1, -1);
    "switch_missing": epoch_switch(int'(victim), -1);
    "switch_relock": epoch_switch(-1, int'(victim));
    "egress_stall": egress_stall();
    "wrong_stamp": wrong_stamp();
    "reset_twice": reset_twice(victim);
    "reg_alone": leave_and_return(victim, 1);
    "enable_off": leave_and_return(victim, 0);
    "flush_burst": flush_burst();
    "flush_fence": flush_fence();
    "flush_busy": flush_busy();
    "ram_error": ram_error();
    "relock_count": relock_count();
    "egress_bound": egress_bound();
    "table_reg_reset": table_reg_reset();
    "bvn_reg_reset": bvn_reg_reset();
    "bvn_exact", "bvn_modes", "bvn_rebank", "bvn_refused", "bvn_reset", "bvn_lock",
        "bvn_peer_dies":
    bvn_scenario();
    "bvn_joining", "bvn_sec", "bvn_ded", "bvn_swap", "bvn_bad_table", "bvn_arm",
        "bvn_odd_sig": bvn_fault_run();
    "cioq_exact", "cioq_latency", "cioq_enable", "cioq_efficiency", "cioq_reset", "cioq_lock",
        "cioq_kill", "cioq_link_cut", "cioq_lost_block", "cioq_flush", "cioq_switches",
        "cioq_sig_gate", "cioq_slip":
    cioq_scenario();
    default: traffic_for(traffic_cycles);
  endcase
endtask

// Hooks act on the words of the cycle in which they are set, so they are set between edges
task automatic between_edges();
  @(posedge clk);
  #1;
endtask

task automatic read_counter(int unsigned node, int unsigned index, output longint unsigned value);
  logic [31:0] word;
  apb[node].read(cnt_addr(index), word);
  value = word;
endtask

// From here on, cells may be lost and the model no longer predicts match slots
task automatic enter_fault_phase();
  model.exact = 0;
  fabmon.allow_loss = 1;
  scoreboard.allow_loss = 1;
  fabmon.links_full = 0;
  lossy = 1;
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = -1;
endtask

// Stops the traffic and waits until nothing is in flight and every buffer of the nodes that take
// part is empty; the open cells are sent by the flush timeout, which is switched off again
task automatic quiesce(int unsigned limit, int flush_dst = -1);
  int unsigned waited;
  bit empty;
  foreach (traffic[i]) traffic[i].enabled = 0;
  waited = 0;
  while (1) begin
    bit busy;
    busy = 0;
    foreach (driver[i]) if (driver[i].busy) busy = 1;
    if (!busy) break;
    @(posedge clk);
    if (++waited > limit) $fatal(1, "quiesce: ingress still busy after %0d cycles", limit);
  end
  wait_cycles(8);
  model.close_open_cells();
  close_partial_cells();
  wait_cycles(64 + 2 * N * CFG.classes);
  if (flush_dst >= 0) write_all(lbs_reg_pkg::LBS_REG_VOQ_FLUSH, flush_dst);
  empty = 0;
  while (!empty) begin
    wait_cycles(64);
    waited += 64;
    empty = fabmon.flights.size() == 0;
    for (int i = 0; i < REAL_NODES && empty; i++) begin
      logic [31:0] voq_free;
      logic [31:0] egress_free;
      longint unsigned voq_leaked;
      longint unsigned egress_leaked;
      if (!live[i]) continue;
      apb[i].read(lbs_reg_pkg::LBS_REG_VOQ_FREE, voq_free);
      apb[i].read(lbs_reg_pkg::LBS_REG_EGRESS_FREE, egress_free);
      leaked_entries(i, voq_leaked, egress_leaked);
      if (voq_free + voq_leaked != CFG.voq_cells || egress_free + egress_leaked != CFG.egress_chunks)
        empty = 0;
    end
    if (waited > limit) begin
      report_node_status();
      report_counters("at the quiesce time-out");
      for (int i = 0; i < REAL_NODES; i++) begin
        logic [31:0] voq_free;
        logic [31:0] egress_free;
        if (!live[i]) continue;
        apb[i].read(lbs_reg_pkg::LBS_REG_VOQ_FREE, voq_free);
        apb[i].read(lbs_reg_pkg::LBS_REG_EGRESS_FREE, egress_free);
        $display("node %0d: VOQ_FREE %0d, EGRESS_FREE %0d", i, voq_free, egress_free);
      end
      $fatal(1, "quiesce: buffers not empty after %0d cycles, %0d cells in flight", limit,
             fabmon.flights.size());
    end
  end
  wait_cycles(8 * N);
  write_all(lbs_reg_pkg::LBS_REG_FLUSH_TIMEOUT, 0);
  foreach (traffic[i]) traffic[i].forget_open_cells();

  // Once everything has left, the last cell of every flow carries the number of the last cell the
  // model formed for it
  foreach (model.streams[k]) begin
    if (!live[k>>8] || !live[(k>>3)&31] || (k >> 8) >= REAL_NODES || !fabmon.last_seq.exists(
            k
        )) begin
      continue;
    end
    if (LBS_SEQ_W'(model.streams[k].cells - 1) != LBS_SEQ_W'(fabmon.last_seq[k])) begin
      lbs_tb_log::fail("numbering", $sformatf(
                       "flow %0d->%0d class %0d: %0d cells formed, the last one launched carries sequence number %0d",
                       k >> 8,
                       (k >> 3) & 31,
                       k & 7,
                       model.streams[k].cells,
                       fabmon.last_seq[k]
                       ));
    end
  end

  // Every open cell must have been sent by the flush timeout
  for (int i = 0; i < REAL_NODES; i++) begin
    if (live[i] && model.unappended(i) != 0) begin
      lbs_tb_log::fail("flush_missing", $sformatf(
                       "node %0d: %0d open cells were never appended after FLUSH_TIMEOUT was set",
                       i,
                       model.unappended(
                           i
                       )
                       ));
    end
  end
  $display("quiet at cycle %0d", cycle_count);
endtask

// After a fatal RAM error the leaked cells and chunks stay out of the free counts until the next
// datapath reset; they are counted where the specification says
bit count_leaks = 0;

task automatic leaked_entries(int unsigned node, output longint unsigned voq_leaked,
                              output longint unsigned egress_leaked);
  voq_leaked = 0;
  egress_leaked = 0;
  if (!count_leaks) return;
  read_counter(node, lbs_reg_pkg::LBS_CNT_LEAKED, voq_leaked);
`ifdef LBS_TB_EGRESS_LEAKED
  read_counter(node, lbs_reg_pkg::`LBS_TB_EGRESS_LEAKED, egress_leaked);
`endif
endtask

// A clean account from here: counters cleared and everything the testbench counts restarted
task automatic new_account();
  longint dropped;
  longint written_off;
  report_counters("before the new account");
  write_all(lbs_reg_pkg::LBS_REG_COUNTER_CLEAR, 1);
  fabmon.clear_counts();
  reasm_ref.clear_counts();
  foreach (model.cells_of[i]) begin
    model.cells_of[i]   = 0;
    model.flushed_of[i] = 0;
  end
  dropped = model.resync();
  written_off = scoreboard.restart();
  foreach (ingress_mon[i]) begin
    ingress_mon[i].packets = 0;
    egress_mon[i].packets  = 0;
  end
  for (int i = 0; i < N; i++) begin
    fabric.cut_data_words[i][0] = 0;
    fabric.cut_data_words[i][1] = 0;
  end
  fabric.corrupt_done = 0;
  expected_totals.delete();
  expected_node_counts.delete();
  foreach (entries_at_clear[i]) entries_at_clear[i] = fabmon.service_entries[i];
  $display("new account at cycle %0d: the model dropped %0d cells and %0d packets were written off",
           cycle_count, dropped, written_off);
endtask

// Every counter that is not zero on the nodes that take part
task automatic report_counters(string when);
  for (int i = 0; i < REAL_NODES; i++) begin
    string noted;
    if (!live[i]) continue;
    noted = "";
    for (int n = 0; n < lbs_reg_pkg::LBS_NUM_COUNTERS; n++) begin
      logic [31:0] value;
      apb[i].read(cnt_addr(n), value);
      if (value != 0) noted = {noted, $sformatf(" %0d=%0d", n, value)};
    end
    $display("node %0d counters %s:%s", i, when, noted);
  end
endtask

// Clean traffic again, with the model predicting every match
task automatic resume_exact();
  void'(model.resync());
  fabmon.links_full = 1;

  // In CIOQ mode the counts of the fault phase must be captured over first, with nothing queued
  if (cioq != null) begin
    cioq.settle_from(timebase.slot_of_cycle(longint'(cycle_count)));
    wait_slot(cioq.compare_from);
    cioq_clear_counters();
  end
  foreach (traffic[i]) traffic[i].enabled = live[i];
endtask

// Node p has fallen silent toward each of the peers. A peer q must hold p down by the end of
// receive slot g + 2N + 1, g being the receive slot of the last good cell it got from p, and send
// it nothing from then on.
task automatic expect_declared_down(int unsigned p, int unsigned peers[$],
                                    ref longint deadline[int]);
  foreach (peers[n]) begin
    int unsigned q;
    longint last;
    longint arrival;
    q = peers[n];
    last = fabmon.last_sent_on(p, q);
    arrival = last + 2 * fabric.lambda;
    deadline[q] = (arrival & ~longint'(1)) + 2 * (2 * N + 2);
    fabmon.quiet_from[lbs_tb_fabric_monitor::link_key(q, p)] = deadline[q];
    fabmon.watch_silence(q, p, arrival);
    $display("node %0d: last cell from %0d arrives in cycle %0d, %0d must be down from cycle %0d",
             q, p, arrival, p, deadline[q]);
  end
endtask

// Waits until every deadline has passed and each peer has had one more visit toward p, then
// reports the first visit each of them left empty, in slots after the last good cell
task automatic report_declared_down(int unsigned p, int unsigned peers[$], longint deadline[int]);
  longint latest;
  latest = 0;
  foreach (peers[n]) if (deadline[peers[n]] > latest) latest = deadline[peers[n]];
  while (longint'(cycle_count) < latest + 2 * N + 4) @(posedge clk);
  foreach (peers[n]) begin
    int unsigned q;
    longint key;
    q   = peers[n];
    key = lbs_tb_fabric_monitor::link_key(q, p);
    if (fabmon.first_silent.exists(key)) begin
      $display(
          "node %0d: first visit to %0d without a cell in slot g + %0d, g being the slot of the last good cell (down by g + %0d)",
          q, p, (fabmon.first_silent[key] - (deadline[q] - 2 * (2 * N + 2))) / 2, 2 * N + 1);
    end else begin
      lbs_tb_log::fail("peer_down", $sformatf("node %0d never stopped sending to %0d", q, p));
    end
  end
endtask

// Software clears the fence of p at q, after which q talks to p again
task automatic clear_fence(int unsigned q, int unsigned p);
  apb[q].write(lbs_reg_pkg::LBS_REG_FENCE_CLEAR, 1 << p);
  fabmon.quiet_from.delete(lbs_tb_fabric_monitor::link_key(q, p));
endtask

// Waits until every listed peer shows p in PEER_DOWN
task automatic wait_peer_down(int unsigned p, int unsigned peers[$], int unsigned limit);
  int unsigned waited;
  waited = 0;
  foreach (peers[n]) begin
    logic [31:0] down;
    do begin
      apb[peers[n]].read(lbs_reg_pkg::LBS_REG_PEER_DOWN, down);
      if (!down[p]) wait_cycles(16);
      waited += 16;
      if (waited > limit) begin
        lbs_tb_log::fail(
            "peer_down", $sformatf(
            "node %0d does not show %0d in PEER_DOWN after %0d cycles", peers[n], p, limit));
        return;
      end
    end while (!down[p]);
  end
endtask

// Waits until the node has entered service again, counted from the given number of entries,
// and is past its rejoin frame
task automatic wait_rejoin(int unsigned p, longint entries, int unsigned limit,
                           output longint took);
  longint start;
  start = longint'(cycle_count);
  while (fabmon.service_entries[p] <= entries || fabmon.node_state[p] != LBS_TB_IN_SERVICE ||
         fabmon.rejoin_pending[p]) begin
    @(posedge clk);
    if (longint'(cycle_count) - start > limit) begin
      report_node_status();
      $fatal(1, "node %0d did not rejoin within %0d cycles", p, limit);
    end
  end
  wait_cycles(2 * timebase.frame_len_at(timebase.slot_of_cycle(longint'(cycle_count))) + 8);
  took = longint'(cycle_count) - start;
endtask

function automatic void others_than(int unsigned p, ref int unsigned peers[$]);
  peers.delete();
  for (int i = 0; i < N; i++) if (i != p) peers.push_back(i);
endfunction

// Switches every node that takes part to a new schedule at a frame a few frames ahead
task automatic arm_switch(lbs_tb_schedule next, int unsigned next_epoch, int skip_ready,
                          output longint switch_frame);
  logic [31:0] frame_now;
  for (int i = 0; i < REAL_NODES; i++) begin
    if (!live[i]) continue;
    for (int p = 0; p < next.frame_len; p++) begin
      logic [31:0] entry;
      entry = (32'(next.entry[i][p][5]) << lbs_reg_pkg::LBS_TABLE_VALID_LSB) |
              (32'(next.entry[i][p][4:0]) << lbs_reg_pkg::LBS_TABLE_OUT_LSB);
      apb[i].write(lbs_reg_pkg::LBS_TABLE1_BASE + 16'(4 * p), entry);
    end
    if (i != skip_ready) begin
      apb[i].write(lbs_reg_pkg::LBS_REG_TABLE1_CFG,
                   (1 << lbs_reg_pkg::LBS_TABLE1_CFG_READY_LSB) |
                   (next_epoch << lbs_reg_pkg::LBS_TABLE1_CFG_EPOCH_LSB));
    end else begin
      apb[i].write(lbs_reg_pkg::LBS_REG_TABLE1_CFG,
                   next_epoch << lbs_reg_pkg::LBS_TABLE1_CFG_EPOCH_LSB);
    end
  end

  // An arm for the next frame is refused; the real one is six frames ahead of the read. The frame
  // is read after the tables are loaded, because loading them takes several frames.
  apb[first_live()].read(lbs_reg_pkg::LBS_REG_FRAME, frame_now);
  switch_frame = longint'(frame_now) + 6;
  write_all(lbs_reg_pkg::LBS_REG_SWITCH_FRAME, frame_now + 1);
  write_all(lbs_reg_pkg::LBS_REG_SWITCH_CFG,
            (1 << lbs_reg_pkg::LBS_SWITCH_CFG_ARMED_LSB) |
                (next_epoch << lbs_reg_pkg::LBS_SWITCH_CFG_EPOCH_LSB) |
                (next.frame_len << lbs_reg_pkg::LBS_SWITCH_CFG_LEN_LSB),
            1);
  write_all(lbs_reg_pkg::LBS_REG_SWITCH_FRAME, 32'(switch_frame));
  write_all(lbs_reg_pkg::LBS_REG_SWITCH_CFG,
            (1 << lbs_reg_pkg::LBS_SWITCH_CFG_ARMED_LSB) |
                (next_epoch << lbs_reg_pkg::LBS_SWITCH_CFG_EPOCH_LSB) |
                (next.frame_len << lbs_reg_pkg::LBS_SWITCH_CFG_LEN_LSB));
  wait_cycles(4);
  for (int i = 0; i < REAL_NODES; i++) begin
    if (live[i]) begin
      apb[i].read_check(lbs_reg_pkg::LBS_REG_SWITCH_CFG, 1 << lbs_reg_pkg::LBS_SWITCH_CFG_ARMED_LSB,
                        1 << lbs_reg_pkg::LBS_SWITCH_CFG_ARMED_LSB);
    end
  end
  timebase.add_switch(switch_frame, next.frame_len, next_epoch, next);
  $display("switch to epoch %0d with T = %0d armed for frame %0d (slot %0d)", next_epoch,
           next.frame_len, switch_frame, timebase.frame_start(switch_frame));

  // Arrivals follow the new rates from the switch on
  fork
    begin
      while (timebase.slot_of_cycle(
          longint'(cycle_count)
      ) < timebase.frame_start(
          switch_frame
      )) begin
        @(posedge clk);
      end
      foreach (traffic[i]) traffic[i].use_schedule(next);
    end
  join_none
endtask

function automatic int unsigned first_live();
  for (int i = 0; i < REAL_NODES; i++) if (live[i]) return i;
  return 0;
endfunction

// Waits for the slot, seen on the fabric
task automatic wait_slot(longint slot);
  while (timebase.slot_of_cycle(longint'(cycle_count)) < slot) @(posedge clk);
endtask

// Cells that the node holds in its intermediate store, as the fabric monitor sees them
function automatic int unsigned held_at_node(int unsigned j);
  int unsigned count;
  count = 0;
  foreach (fabmon.flights[key]) begin
    if (timebase.intermediate(fabmon.flights[key].match_slot) == j) count++;
  end
  return count;
endfunction

// ---------------------------------------------------------------------------------------------
// A peer dies with cells in its intermediate store, then software loads a degraded schedule

task automatic peer_dies();
  int unsigned peers[$];
  longint deadline[int];
  longint kill_cycle;
  longint delivered_before;
  longint delivered_after;
  int unsigned held;
  lbs_tb_schedule degraded;
  longint switch_frame;
  others_than(victim, peers);
  degraded = read_schedule($sformatf("%s_x%0d", pattern, victim), frame_len);
  traffic_for(traffic_cycles / 2);

  // The victim's own packets reach their outputs first, so that the account of the others closes
  traffic[victim].enabled = 0;
  while (driver[victim].busy) @(posedge clk);
  apb[victim].write(lbs_reg_pkg::LBS_REG_FLUSH_TIMEOUT, 16);
  model.close_open_cells_of(victim);
  begin
    int unsigned waited;
    waited = 0;
    while (scoreboard.outstanding_of(
        victim, -1
    ) != 0) begin
      wait_cycles(16);
      waited += 16;
      if (waited > 20_000) $fatal(1, "packets of node %0d not delivered", victim);
    end
  end

  // It dies while it holds cells for other outputs
  while (held_at_node(victim) < 2) @(posedge clk);
  held = held_at_node(victim);
  between_edges();
  fabric.hold_node_reset(victim, 1);
  kill_cycle = longint'(cycle_count);
  enter_fault_phase();
  live[victim] = 0;
  reasm_checked[victim] = 0;
  for (int i = 0; i < N; i++) begin
    fabmon.link_quiet[lbs_tb_fabric_monitor::link_key(i, victim)] = 1;
    fabmon.link_quiet[lbs_tb_fabric_monitor::link_key(victim, i)] = 1;
  end
  $display("node %0d held in reset from cycle %0d with %0d cells in its intermediate store",
           victim, kill_cycle, held);

  // Its last words leave before isolation
  wait_cycles(6);
  expect_declared_down(victim, peers, deadline);
  delivered_before = survivors_delivered(victim);
  report_declared_down(victim, peers, deadline);
  foreach (traffic[i]) traffic[i].dst_enabled[victim] = 0;
  wait_peer_down(victim, peers, 2000);

  // The others go on among themselves
  traffic_for(traffic_cycles / 2);
  delivered_after = survivors_delivered(victim);
  if (delivered_after <= delivered_before) begin
    lbs_tb_log::fail("survivors", "no packet between the other nodes after the peer died");
  end
  $display("%0d packets between the other nodes delivered after the death",
           delivered_after - delivered_before);

  // Software loads the degraded schedule and drops the queues toward the dead node
  arm_switch(degraded, 1, -1, switch_frame);
  write_all(lbs_reg_pkg::LBS_REG_VOQ_FLUSH, victim);
  wait_slot(timebase.frame_start(switch_frame) + frame_len);
  traffic_for(recovery_cycles);
  quiesce(40_000, victim);

  // Account of the fault: the outputs that live counted every lost packet, and the held cells
  // for the dead node were dropped and counted where they waited
  check_fault_account();
  foreach (peers[n]) begin
    longint unsigned fenced;
    longint unsigned down;
    read_counter(peers[n], lbs_reg_pkg::LBS_CNT_MID_FENCED_DROP, fenced);
    read_counter(peers[n], lbs_reg_pkg::LBS_CNT_PEER_DOWN, down);
    check_count($sformatf("node %0d", peers[n]), "MID_FENCED_DROP", fenced, fabmon.lost_on_path(
                peers[n], victim));
    check_count($sformatf("node %0d", peers[n]), "PEER_DOWN", down, 1);
  end
  $display("%0d packets toward the dead node written off", scoreboard.forget(-1, int'(victim)));

  // Clean traffic on the degraded schedule
  new_account();
  foreach (peers[n]) fabmon.expected_fence[peers[n]] = longint'(1) << victim;
  fabmon.expected_fence[victim] = -1;
  fabmon.allow_loss = 0;
  scoreboard.allow_loss = 0;
  lossy = 0;
  resume_exact();
  traffic_for(traffic_cycles);
endtask

function automatic longint survivors_delivered(int unsigned dead);
  longint count;
  count = 0;
  for (int i = 0; i < N; i++) if (i != dead) count += scoreboard.get(scoreboard.delivered_to, i);
  return count;
endfunction

// The fault phase against the reference: gaps and purges at every output that is followed, and
// every missing packet counted at its output
task automatic check_fault_account();
  for (int i = 0; i < REAL_NODES; i++) begin
    string where;
    longint unsigned value[string];
    string names[$] = '{"GAP", "LOST_CELLS", "LOST_PKTS", "PURGED", "PKT_DONE"};
    int unsigned index[$] = '{
        lbs_reg_pkg::LBS_CNT_GAP,
        lbs_reg_pkg::LBS_CNT_LOST_CELLS,
        lbs_reg_pkg::LBS_CNT_LOST_PKTS,
        lbs_reg_pkg::LBS_CNT_PURGED,
        lbs_reg_pkg::LBS_CNT_PKT_DONE
    };
    if (!live[i]) continue;
    where = $sformatf("node %0d", i);
    foreach (names[n]) read_counter(i, index[n], value[names[n]]);
    if (reasm_checked[i]) begin
      check_count(where, "GAP", value["GAP"], reasm_ref.gaps[i]);
      check_count(where, "LOST_CELLS", value["LOST_CELLS"], reasm_ref.lost_cells[i]);
      check_count(where, "LOST_PKTS", value["LOST_PKTS"], reasm_ref.lost_packets[i]);
      check_count(where, "PURGED", value["PURGED"], reasm_ref.purged[i]);
      check_count(where, "PKT_DONE (reference)", value["PKT_DONE"], reasm_ref.done[i]);
    end
    check_count(where, "packets lost toward it", value["LOST_PKTS"] + value["PURGED"],
                scoreboard.get(scoreboard.lost_to, i));
    if (scoreboard.outstanding_of(-1, i) != 0) begin
      lbs_tb_log::fail(
          "stuck", $sformatf(
          "%s: %0d packets toward it never arrived", where, scoreboard.outstanding_of(-1, i)));
    end
    $display("%s: %0d gaps, %0d cells and %0d packets lost, %0d purged", where, value["GAP"],
             value["LOST_CELLS"], value["LOST_PKTS"], value["PURGED"]);
  end
endtask

// ---------------------------------------------------------------------------------------------
// One datapath reset while the others run. Peers time the node out; software then clears its
// fence at each of them, and the node relocks, syncs and rejoins by itself.

// With joining set, the node first loses lock and syncs, so that its peers hold it joining, and
// dies (its datapath reset) before it is back (design review C5)
task automatic reset_alone(int unsigned node, bit joining);
  int unsigned peers[$];
  longint deadline[int];
  longint fall;
  longint rise;
  longint took;
  bit fencing_peers;
  longint entries;
  lbs_tb_packet waiting;
  logic [31:0] value;
  int unsigned hold_cycles;
  longint unsigned locks_lost_before;
  hold_cycles = 40;
  void'($value$plusargs("hold=%d", hold_cycles));
  others_than(node, peers);
  fencing_peers = REAL_NODES == N;
  traffic_for(traffic_cycles / 2);

  // Its own traffic pauses at a packet boundary, and a packet waits on the port through the reset
  traffic[node].enabled = 0;
  while (driver[node].busy) @(posedge clk);
  entries = fabmon.service_entries[node];
  if (joining) begin
    longint start;
    while (cycle_count % 2 != 1) @(posedge clk);
    between_edges();
    start = longint'(cycle_count) + 1;
    fabric.drop_marker(node, 2);
    enter_fault_phase();
    fabmon.syncing_since[node] = start;
    fabmon.first_syncing[node] = -1;
    while (fabmon.first_syncing[node] < 0) begin
      @(posedge clk);
      if (longint'(cycle_count) > start + 400)
        $fatal(1, "node %0d does not sync after its loss of lock", node);
    end
    // One round of its syncing status cells, so every peer has heard it
    wait_cycles(2 * N + 2);
    if (fabmon.rejoin_pending[node] == 0 && fabmon.node_state[node] == LBS_TB_IN_SERVICE) begin
      $fatal(1, "node %0d is back in service before the test could stop it", node);
    end
    $display("node %0d lost lock in cycle %0d and is syncing from cycle %0d", node, start + 3,
             fabmon.first_syncing[node]);
  end
  between_edges();
  fabric.hold_node_reset(node, 1);
  fall = longint'(cycle_count);
  enter_fault_phase();
  reasm_checked[node] = 0;
  model.restart_source(node);
  traffic[node].forget_open_cells();
  egress_mon[node].hold_exempt = 1;
  reasm_ref.reset_node(node);
  fork
    ports_closed(node, fall, hold_cycles);
  join_none
  $display("node %0d: rst_n low from cycle %0d for %0d cycles", node, fall, hold_cycles);

  // Once the port is isolated, a packet waits on it through the reset, and the peers must time
  // the node out. A packet that was leaving on m_axis is cut there.
  wait_cycles(6);
  for (int k = 0; k < N; k++)
    for (int c = 0; c < 8; c++) fabmon.last_seq.delete(lbs_tb_model::key(node, k, c));
  if (egress_mon[node].abandon())
    $display("node %0d: a packet was cut on m_axis by the reset", node);
  if (fencing_peers) expect_declared_down(node, peers, deadline);
  waiting = new();
  waiting.src = node;
  waiting.dst = (node + 1) % N;
  waiting.cls = 0;
  waiting.fill_random(traffic[node].rng, 300);
  fork
    driver[node].send(waiting);
  join_none

  // The registers stay usable; commands that act on the datapath are refused
  wait_cycles(2);
  apb[node].read(lbs_reg_pkg::LBS_REG_NODE_STATUS, value);
  if (value[lbs_reg_pkg::LBS_NODE_STATUS_INIT_DONE_LSB]) begin
    lbs_tb_log::fail("reset_status", "NODE_STATUS.INIT_DONE set during the datapath reset");
  end
  apb[node].write(lbs_reg_pkg::LBS_REG_VOQ_FLUSH, (node + 1) % N, 1);
  while (longint'(cycle_count) < fall + hold_cycles) @(posedge clk);
  #1 fabric.hold_node_reset(node, 0);
  rise = longint'(cycle_count);

  // An access in the first cycle after the reset
  apb[node].read(lbs_reg_pkg::LBS_REG_NODE_ID, value);
  read_counter(node, lbs_reg_pkg::LBS_CNT_LOCK_LOST, locks_lost_before);
  check_count($sformatf("node %0d", node), "NODE_ID after its reset", value, node);
  apb[node].read(lbs_reg_pkg::LBS_REG_CTRL, value);
  if (value[lbs_reg_pkg::LBS_CTRL_MASTER_LSB] || !value[lbs_reg_pkg::LBS_CTRL_ENABLE_LSB]) begin
    lbs_tb_log::fail("reset_ctrl", $sformatf("node %0d: CTRL reads %h after its reset", node, value
                     ));
  end
  apb[node].write(lbs_reg_pkg::LBS_REG_FENCE_CLEAR, 0, 1);

  if (joining)
    check_count($sformatf("node %0d", node), "LOCK_LOST before its reset", locks_lost_before, 1);
  if (fencing_peers) begin
    // Software clears its fence at each peer once it is down there
    report_declared_down(node, peers, deadline);
    wait_peer_down(node, peers, 4000);
    foreach (peers[n]) clear_fence(peers[n], node);
  end
  wait_rejoin(node, entries, 40_000 + CFG.voq_cells, took);
  begin
    longint unsigned refused;
    read_counter(node, lbs_reg_pkg::LBS_CNT_WRITE_REFUSED, refused);
    check_count($sformatf("node %0d", node), "WRITE_REFUSED", refused, 2);
  end
  $display("node %0d rejoined %0d cycles after its reset ended", node,
           longint'(cycle_count) - rise);
  if (!fabmon.reset_flag_sent[node]) begin
    lbs_tb_log::fail("reset_flag", $sformatf("node %0d never sent reset_flag while syncing", node));
  end
  if (waiting.beat_cycle.size() == 0) begin
    lbs_tb_log::fail("reset_port", $sformatf("node %0d never took the waiting packet", node));
  end else if (waiting.beat_cycle[0] != first_ready[node]) begin
    lbs_tb_log::fail("reset_port", $sformatf(
                     "node %0d: s_axis_tready first high in cycle %0d, the waiting beat taken in %0d",
                     node,
                     first_ready[node],
                     waiting.beat_cycle[0]
                     ));
  end
  check_position(node);

  // Everyone's traffic again, then a clean account
  wait (first_ready[node] >= 0 && waiting.beat_cycle.size() == waiting.beats());
  traffic[node].enabled = 1;
  traffic_for(recovery_cycles);
  quiesce(40_000);
  check_others_aligned(node);
  new_account();
  fabmon.allow_loss = 0;
  scoreboard.allow_loss = 0;
  lossy = 0;
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
  reasm_checked[node] = 1;
  resume_exact();
  traffic_for(traffic_cycles);
endtask

// While the datapath is isolated, in reset or initializing, no port takes or offers anything,
// and after initialization the node stays quiet for 2N + lambda + 4 slots
task automatic ports_closed(int unsigned node, longint fall, int unsigned hold_cycles);
  longint cycle;
  longint init_done;
  bit ready_seen;
  first_ready[node] = -1;
  wait_cycles(4);
  init_done  = -1;
  ready_seen = 0;
  while (!ready_seen) begin
    @(posedge clk);
    cycle = longint'(cycle_count);
    if (ingress_vif[node].tready === 1'b1) begin
      ready_seen = 1;
      first_ready[node] = cycle;
    end
    if (egress_vif[node].tvalid === 1'b1) begin
      lbs_tb_log::fail("reset_port", $sformatf("node %0d: m_axis_tvalid in cycle %0d", node, cycle
                       ));
    end
    if (tx_valid[node] === 1'b1) begin
      lbs_tb_log::fail("reset_port", $sformatf("node %0d: fab_tx_valid in cycle %0d", node, cycle));
    end
    if (cycle > fall + hold_cycles + 200_000) break;
  end
  if (first_ready[node] < fall + hold_cycles) begin
    lbs_tb_log::fail(
        "reset_port", $sformatf(
        "node %0d: s_axis_tready high in cycle %0d, during its reset", node, first_ready[node]));
  end

  // Quiet time, counted from the end of initialization at the earliest
  while (longint'(cycle_count) < first_ready[node] + 2 * (2 * N + fabric.lambda + 4)) begin
    @(posedge clk);
    if (tx_valid[node] === 1'b1) begin
      lbs_tb_log::fail("reset_quiet", $sformatf(
                       "node %0d transmits in cycle %0d, within its quiet time after initialization",
                       node,
                       cycle_count
                       ));
    end
  end
  $display("node %0d: ports ready again in cycle %0d, %0d cycles after the reset ended", node,
           first_ready[node], first_ready[node] - fall - hold_cycles);
endtask

// The node's own registers give the fabric's slot, frame, position and epoch
task automatic check_position(int unsigned node);
  logic [31:0] slot_low;
  logic [31:0] frame;
  logic [31:0] pos_epoch;
  longint expected_slot;
  longint slot_before;
  slot_before = timebase.slot_of_cycle(longint'(cycle_count));
  apb[node].read(lbs_reg_pkg::LBS_REG_SLOT_LO, slot_low);
  apb[node].read(lbs_reg_pkg::LBS_REG_FRAME, frame);
  apb[node].read(lbs_reg_pkg::LBS_REG_POS_EPOCH, pos_epoch);
  expected_slot = timebase.slot_of_cycle(longint'(cycle_count));
  if (slot_low < 32'(slot_before) || slot_low > 32'(expected_slot)) begin
    lbs_tb_log::fail("position", $sformatf(
                     "node %0d: SLOT_LO %0d, the fabric is in slots %0d to %0d",
                     node,
                     slot_low,
                     slot_before,
                     expected_slot
                     ));
  end
  if (frame != 32'(timebase.frame_of(
          longint'(slot_low)
      )) && frame != 32'(timebase.frame_of(
          expected_slot
      ))) begin
    lbs_tb_log::fail(
        "position", $sformatf(
        "node %0d: FRAME %0d, expected %0d", node, frame, timebase.frame_of(expected_slot)));
  end
  if (pos_epoch[lbs_reg_pkg::LBS_POS_EPOCH_EPOCH_LSB+:4] != timebase.epoch_at(expected_slot)) begin
    lbs_tb_log::fail("position", $sformatf(
                     "node %0d: epoch %0d, expected %0d",
                     node,
                     pos_epoch[lbs_reg_pkg::LBS_POS_EPOCH_EPOCH_LSB+:4],
                     timebase.epoch_at(
                         expected_slot
                     )
                     ));
  end
  $display("node %0d after rejoining: slot %0d, frame %0d, position %0d, epoch %0d", node,
           slot_low, frame, pos_epoch[lbs_reg_pkg::LBS_POS_EPOCH_POS_LSB+:10],
           pos_epoch[lbs_reg_pkg::LBS_POS_EPOCH_EPOCH_LSB+:4]);
endtask

// No other node lost alignment or lock
task automatic check_others_aligned(int unsigned node);
  for (int i = 0; i < REAL_NODES; i++) begin
    longint unsigned lost;
    longint unsigned misaligned;
    if (i == int'(node) || !live[i]) continue;
    read_counter(i, lbs_reg_pkg::LBS_CNT_LOCK_LOST, lost);
    read_counter(i, lbs_reg_pkg::LBS_CNT_MISALIGN, misaligned);
    check_count($sformatf("node %0d", i), "LOCK_LOST", lost, 0);
    check_count($sformatf("node %0d", i), "MISALIGN", misaligned, 0);
  end
endtask

// ---------------------------------------------------------------------------------------------
// Loss of lock from missing markers: short, the node rejoins by itself; long, its peers fence
// it, and software clears the fences at both ends

task automatic lock_loss(bit long_loss);
  int unsigned peers[$];
  longint deadline[int];
  longint start;
  longint silent_from;
  longint took;
  longint entries;
  int unsigned bad_slots;
  int unsigned loss_pos;
  others_than(victim, peers);
  bad_slots = long_loss ? 8 * N : 2;
  void'($value$plusargs("bad_slots=%d", bad_slots));
  traffic_for(traffic_cycles / 2);
  if (long_loss) begin
    traffic[victim].enabled = 0;
    foreach (traffic[i]) traffic[i].dst_enabled[victim] = 0;
  end

  // No marker for a few slots, from an even cycle on, at a chosen frame position if asked
  entries = fabmon.service_entries[victim];
  if ($value$plusargs("loss_pos=%d", loss_pos)) begin
    while (timebase.pos_of(timebase.slot_of_cycle(longint'(cycle_count))) !=
           loss_pos) begin @(posedge clk);
        end
  end
  while (cycle_count % 2 != 1) @(posedge clk);
  between_edges();
  start = longint'(cycle_count) + 1;
  fabric.drop_marker(victim, bad_slots);
  enter_fault_phase();
  reasm_checked[victim] = 0;
  for (int q = 0; q < N; q++) fabmon.watch_silence(victim, q, start);
  fabmon.syncing_since[victim] = start;
  fabmon.first_syncing[victim] = -1;
  fabmon.watch_lock_loss(victim, start + 2 * LOCK_LOSS_SLOTS);
  $display("node %0d: no marker for %0d slots from cycle %0d", victim, bad_slots, start);
  fork
    quiet_after_lock_loss(victim, start + 4);
  join_none

  // Lock is lost at the second slot without a marker, and nothing is sent from the next slot on
  wait_cycles(8);
  if (long_loss) expect_declared_down(victim, peers, deadline);
  while (longint'(cycle_count) < start + 2 * bad_slots + 8) @(posedge clk);
  silent_from = -1;
  for (int q = 0; q < N; q++) begin
    longint key;
    key = lbs_tb_fabric_monitor::link_key(victim, q);
    if (fabmon.first_silent.exists(
            key
        ) && (silent_from < 0 || fabmon.first_silent[key] < silent_from)) begin
      silent_from = fabmon.first_silent[key];
    end
  end
  if (silent_from < 0) begin
    lbs_tb_log::fail("lock_loss", $sformatf("node %0d never stopped transmitting", victim));
  end else begin
    $display("node %0d: first cycle without a word is %0d", victim, silent_from);
  end

  if (long_loss) begin
    logic [31:0] down;
    report_declared_down(victim, peers, deadline);
    wait_peer_down(victim, peers, 4000);

    // Nobody talks to it, so it stays unlocked until its fences are cleared
    wait_cycles(4 * N);
    if (fabmon.last_sent_on(victim, (victim + 1) % N) > start + 8) begin
      lbs_tb_log::fail("lock_loss", $sformatf(
                       "node %0d transmits while fenced by every peer", victim));
    end
    foreach (peers[n]) clear_fence(peers[n], victim);
    apb[victim].read(lbs_reg_pkg::LBS_REG_PEER_DOWN, down);
    foreach (peers[n]) if (down[peers[n]]) clear_fence(victim, peers[n]);
    expected_totals[lbs_reg_pkg::LBS_CNT_PEER_DOWN] = N - 1;
  end else begin
    expected_totals[lbs_reg_pkg::LBS_CNT_PEER_DOWN] = 0;
  end
  wait_rejoin(victim, entries, 20_000, took);
  if (fabmon.lock_quiet_from[victim] >= 0) begin
    lbs_tb_log::fail("lock_loss", $sformatf(
                     "node %0d back in service without a syncing status cell after the loss", victim
                     ));
  end
  check_rejoin_frame(victim);
  $display("node %0d back in service and past its rejoin frame %0d cycles after the marker fault",
           victim, longint'(cycle_count) - start);
  $display("node %0d entered service %0d slots before its rejoin frame, which starts in slot %0d",
           victim, fabmon.rejoin_start[victim] - fabmon.service_entry_slot[victim],
           fabmon.rejoin_start[victim]);
  expected_node_counts[victim*1024+lbs_reg_pkg::LBS_CNT_LOCK_LOST] = 1;
  expected_node_counts[victim*1024+lbs_reg_pkg::LBS_CNT_MISALIGN]  = 0;
  if (!long_loss) expected_node_counts[victim*1024+lbs_reg_pkg::LBS_CNT_DRIFT] = bad_slots;
  check_others_aligned(victim);

  traffic[victim].enabled = 1;
  foreach (traffic[i]) traffic[i].dst_enabled[victim] = 1;
  traffic_for(recovery_cycles);
  quiesce(40_000);

  // Every node brought it up at its rejoin frame, so no cell through or toward it was lost after
  // that frame began (design review C6)
  if (fabmon.lost_match_involving.exists(
          victim
      ) && fabmon.lost_match_involving[victim] >= fabmon.rejoin_start[victim]) begin
    lbs_tb_log::fail("late_up", $sformatf(
                     "a cell through or toward node %0d of match slot %0d was lost, after its rejoin frame began in slot %0d",
                     victim,
                     fabmon.lost_match_involving[victim],
                     fabmon.rejoin_start[victim]
                     ));
  end
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
  fabmon.quiet_from.delete();
  resume_exact();
  traffic_for(traffic_cycles / 2);
  fault_expectations();
endtask

// Rejoin frame of an entry in slot e of frame f at position p, with L = 3 + ceil((lambda + 16) / N)
// and R = L * N: f + 1 if the frame has R slots left, f + 2 if it is long enough and frame f + 1
// has R slots, the frame after a switch to a length of R or more due within L frames, else f + L.
// The first in-service status cell goes out in the first slot from e + 3 whose peer the node does
// not hold down.
function automatic longint expected_rejoin_frame(longint entry);
  longint frame;
  longint lead;
  longint budget;
  longint length;
  longint rest;
  frame = timebase.frame_of(entry);
  lead = 3 + (fabric.lambda + 16 + N - 1) / N;
  budget = lead * N;
  length = timebase.frame_len_at(entry);
  rest = timebase.frame_start(frame + 1) - entry;
  if (rest >= budget) return frame + 1;
  if (length >= budget &&
      timebase.frame_len_at(timebase.frame_start(frame + 1)) >= budget) return frame + 2;
  foreach (timebase.switches[n]) begin
    if (timebase.switches[n].first_frame > frame &&
        timebase.switches[n].first_frame < frame + lead &&
        timebase.switches[n].frame_len >= budget) return timebase.switches[n].first_frame + 1;
  end
  return frame + lead;
endfunction

function automatic void check_rejoin_frame(int unsigned node);
  longint first_cell;
  longint held;
  longint expected;
  int unsigned skipped;
  first_cell = fabmon.service_entry_slot[node];
  held = (fabmon.expected_fence[node] > 0) ? fabmon.expected_fence[node] : 0;
  skipped = 0;
  while (skipped < N && held[(longint'(node) + first_cell - 1 - skipped) % N]) skipped++;
  expected = timebase.frame_start(expected_rejoin_frame(first_cell - 3 - skipped));
  if (fabmon.rejoin_start[node] != expected) begin
    lbs_tb_log::fail("rejoin_frame", $sformatf(
                     "node %0d sent its first in-service status cell in slot %0d and announced a rejoin frame starting in slot %0d, expected slot %0d",
                     node,
                     first_cell,
                     fabmon.rejoin_start[node],
                     expected
                     ));
  end else begin
    $display("node %0d: rejoin frame starts in slot %0d, %0d slots after its first status cell",
             node, fabmon.rejoin_start[node], fabmon.rejoin_start[node] - first_cell);
  end
endfunction

// The second slot without a marker ends at the given cycle; the slot after it carries nothing
task automatic quiet_after_lock_loss(int unsigned node, longint from_cycle);
  forever begin
    @(posedge clk);
    if (longint'(cycle_count) > from_cycle + 1) break;
    if (longint'(cycle_count) >= from_cycle && tx_valid[node] === 1'b1) begin
      lbs_tb_log::fail(
          "lock_loss", $sformatf(
          "node %0d transmits in cycle %0d, in the slot after it lost lock", node, cycle_count));
    end
    // An unlocked node drives no slot start either
    if ($test$plusargs("check_sos") && longint'(cycle_count) >= from_cycle &&
        tx_sos[node] === 1'b1) begin
      lbs_tb_log::fail("lock_loss", $sformatf(
                       "node %0d drives fab_tx_sos in cycle %0d, in the slot after it lost lock",
                       node,
                       cycle_count
                       ));
    end
  end
endtask

// Counters a fault may move, held instead to the reference or reported
task automatic fault_expectations();
  int unsigned may_move[$] = '{
      lbs_reg_pkg::LBS_CNT_GAP,
      lbs_reg_pkg::LBS_CNT_LOST_CELLS,
      lbs_reg_pkg::LBS_CNT_LOST_PKTS,
      lbs_reg_pkg::LBS_CNT_PURGED,
      lbs_reg_pkg::LBS_CNT_TX_FENCED_DROP,
      lbs_reg_pkg::LBS_CNT_MID_FENCED_DROP,
      lbs_reg_pkg::LBS_CNT_STALE_DROP,
      lbs_reg_pkg::LBS_CNT_NOT_IN_SERVICE,
      lbs_reg_pkg::LBS_CNT_STAMP_ERR,
      lbs_reg_pkg::LBS_CNT_DST_ERR,
      lbs_reg_pkg::LBS_CNT_DRIFT,
      lbs_reg_pkg::LBS_CNT_LOCK_LOST,
      lbs_reg_pkg::LBS_CNT_MISALIGN
  };
  foreach (may_move[n]) begin
    if (!expected_totals.exists(may_move[n])) expected_totals[may_move[n]] = -1;
  end
endtask

// ---------------------------------------------------------------------------------------------
// One node's slot count slips by one against the fabric. Its peers see every cell it sends with
// a stamp one slot off, and it sees every cell N slots late, so all its receive slots mismatch
// while the sender of each still follows the cyclic order. It must find its own loss of
// alignment and be syncing again within the bound below, and no peer may time it out. Both
// faults end at its first syncing status cell, before it can load timing from a late status
// cell, so it then learns the true timing and rejoins at its announced frame.

// The first syncing status cell leaves in the odd cycle of slot b + N / 2 + 1, b being the
// first slot that mismatches
function automatic int unsigned slip_resync_slots();
  return N / 2 + 1;
endfunction

task automatic slot_slip();
  int unsigned slip_slots;
  int unsigned peers[$];
  longint slip_cycle[2];
  longint entries;
  bit among_stand_ins;
  slip_slots = 4 * N;
  void'($value$plusargs("slip_slots=%d", slip_slots));
  others_than(victim, peers);
  among_stand_ins = REAL_NODES < N;
  traffic_for(traffic_cycles / 2);

  // The stand-ins take any cell that reaches them, misrouted or not, so among them the slip
  // happens on an idle fabric
  if (among_stand_ins) quiesce(40_000);
  enter_fault_phase();
  reasm_checked[victim] = 0;
  cell_counts_checked   = 0;
  foreach (peers[n]) fabmon.watch_liveness(victim, peers[n]);
  wait_cycles(4 * N);
  for (int event_index = 0; event_index < 2; event_index++) begin
    longint syncing_at;
    longint limit;
    entries = fabmon.service_entries[victim];
    while (cycle_count % 2 != 1) @(posedge clk);
    between_edges();
    fabric.delay_rx(victim, N);
    fabric.restamp_node(victim, 1);
    slip_cycle[event_index] = longint'(cycle_count) + 1;
    fabmon.unchecked[victim] = 1;
    fabmon.syncing_since[victim] = slip_cycle[event_index];
    fabmon.first_syncing[victim] = -1;
    limit = slip_cycle[event_index] + 2 * slip_resync_slots() + 1;
    fabmon.watch_lock_loss(victim, limit + 1);
    while (longint'(cycle_count) <= limit + 4 * N && fabmon.first_syncing[victim] < 0) begin
      @(posedge clk);
    end
    between_edges();
    fabric.delay_rx(victim, 0);
    fabric.restamp_node(victim, 0);
    syncing_at = fabmon.first_syncing[victim];
    if (syncing_at < 0 || syncing_at > limit) begin
      lbs_tb_log::fail("slip_relock", $sformatf(
                       "node %0d slipped in cycle %0d, first syncing status cell in cycle %0d, limit %0d",
                       victim,
                       slip_cycle[event_index],
                       syncing_at,
                       limit
                       ));
    end else begin
      $display("slip %0d of node %0d in cycle %0d: syncing status cell %0d slots later, bound %0d",
               event_index, victim, slip_cycle[event_index],
               (syncing_at - slip_cycle[event_index]) / 2, slip_resync_slots());
    end
    if (event_index == 0) begin
      longint took;
      fabmon.unchecked[victim] = 0;
      wait_rejoin(victim, entries, 20_000, took);
      check_rejoin_frame(victim);
      wait_cycles(2 * slip_slots);
    end
  end
  fabmon.unchecked[victim] = 0;
  begin
    longint took;
    wait_rejoin(victim, entries, 20_000, took);
  end
  check_rejoin_frame(victim);
  check_liveness_gaps(victim, peers);
  expected_totals[lbs_reg_pkg::LBS_CNT_PEER_DOWN] = 0;
  expected_node_counts[victim*1024+lbs_reg_pkg::LBS_CNT_MISALIGN] = 2;
  check_others_aligned(victim);
  if (among_stand_ins) resume_exact();
  traffic_for(recovery_cycles);
  quiesce(40_000);
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
  resume_exact();
  traffic_for(traffic_cycles / 2);
  fault_expectations();
  expected_totals[lbs_reg_pkg::LBS_CNT_EPOCH_ERR] = -1;
endtask

// ---------------------------------------------------------------------------------------------
// The receive path of one node gains a slot, marker and cells alike. The marker keeps its even
// phase, so only the majority rule can act: every cell now comes from the sender of the slot
// before, CNT_MISALIGN counts one and the first syncing status cell leaves within the slip bound.
// The node takes its new slot phase from the late cells. We lift the delay N / 2 slots after that
// cell, before the node can enter service on the late timing, so it then hears no good cell and
// times out to unlocked. Its syncing cells carry the wrong destination at every peer, so a peer
// that times nodes out holds it down until software clears the fence there.

task automatic receive_slip_event(output longint slip_at);
  longint syncing_at;
  longint limit;
  while (cycle_count % 2 != 1) @(posedge clk);
  between_edges();
  fabric.delay_rx(victim, 1);
  slip_at = longint'(cycle_count) + 1;
  fabmon.unchecked[victim] = 1;
  fabmon.syncing_since[victim] = slip_at;
  fabmon.first_syncing[victim] = -1;
  limit = slip_at + 2 * slip_resync_slots() + 1;
  fabmon.watch_lock_loss(victim, limit + 1);
  $display("node %0d: receive path one slot late from cycle %0d", victim, slip_at);
  while (longint'(cycle_count) <= limit + 4 * N && fabmon.first_syncing[victim] < 0) begin
    @(posedge clk);
  end
  syncing_at = fabmon.first_syncing[victim];
  if (syncing_at < 0 || syncing_at > limit) begin
    lbs_tb_log::fail("slip_relock", $sformatf(
                     "node %0d slipped in cycle %0d, first syncing status cell in cycle %0d, limit %0d",
                     victim,
                     slip_at,
                     syncing_at,
                     limit
                     ));
  end else begin
    $display("receive slip of node %0d in cycle %0d: syncing status cell %0d slots later, bound %0d",
             victim, slip_at, (syncing_at - slip_at) / 2, slip_resync_slots());
  end
  wait_cycles(N);
  between_edges();
  fabric.delay_rx(victim, 0);
  fabmon.unchecked[victim] = 0;
  $display("node %0d: receive path on time again from cycle %0d", victim, cycle_count + 1);
endtask

task automatic receive_slip();
  int unsigned slip_step = N;
  int unsigned peers[$];
  longint slip_at;
  longint entries;
  longint took;
  longint unsigned misaligned;
  others_than(victim, peers);
  traffic_for(traffic_cycles / 2);

  // The traffic runs on through the slip. The node's own transmit path is not moved, so the
  // stand-ins get no misrouted cell, and what the node drops is lost like in a loss of lock.
  enter_fault_phase();
  reasm_checked[victim] = 0;
  cell_counts_checked   = 0;
  void'($value$plusargs("slip_step=%d", slip_step));

  // One slip for every slip_step-th phase of the round, each counted once in CNT_MISALIGN
  for (int phase = 0; phase < int'(N); phase += slip_step) begin
    longint unsigned now;
    read_counter(victim, lbs_reg_pkg::LBS_CNT_MISALIGN, misaligned);
    entries = fabmon.service_entries[victim];
    while (lbs_tb_mod(timebase.slot_of_cycle(longint'(cycle_count)) + 1, N) != phase) begin
      @(posedge clk);
    end
    receive_slip_event(slip_at);
    wait_rejoin(victim, entries, 20_000, took);
    check_rejoin_frame(victim);
    read_counter(victim, lbs_reg_pkg::LBS_CNT_MISALIGN, now);
    check_count($sformatf("node %0d after a receive slip", victim), "MISALIGN", now - misaligned,
                1);
    $display("node %0d back in service %0d cycles after its receive slip", victim,
             longint'(cycle_count) - slip_at);
  end
  check_others_aligned(victim);
  traffic_for(recovery_cycles);
  quiesce(40_000);
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
  fabmon.quiet_from.delete();
  resume_exact();
  traffic_for(traffic_cycles / 2);
  fault_expectations();
  expected_totals[lbs_reg_pkg::LBS_CNT_EPOCH_ERR] = -1;
  expected_totals[lbs_reg_pkg::LBS_CNT_PEER_DOWN] = -1;
endtask

// No peer went 2N receive slots without a good cell from the node, so none may time it out
function automatic void check_liveness_gaps(int unsigned node, int unsigned peers[$]);
  longint worst;
  worst = 0;
  foreach (peers[n]) begin
    longint key;
    key = lbs_tb_fabric_monitor::link_key(node, peers[n]);
    if (!fabmon.longest_gap.exists(key)) begin
      lbs_tb_log::fail("liveness", $sformatf(
                       "node %0d: no good cell from %0d seen twice", peers[n], node));
      continue;
    end
    if (fabmon.longest_gap[key] > worst) worst = fabmon.longest_gap[key];
    if (fabmon.longest_gap[key] > 2 * N) begin
      lbs_tb_log::fail("liveness", $sformatf(
                       "node %0d went %0d receive slots without a good cell from %0d, up to slot %0d; the timeout is 2N = %0d",
                       peers[n],
                       fabmon.longest_gap[key],
                       node,
                       fabmon.longest_gap_at[key],
                       2 * N
                       ));
    end
  end
  $display("node %0d: longest run between good cells at any peer %0d receive slots, timeout %0d",
           node, worst, 2 * N);
endfunction

// ---------------------------------------------------------------------------------------------
// One direction of one link is cut. The two ends fence each other, the fence reports reach the
// other inputs within N / 2 rounds, and the drops at the intermediates stop and are all counted.

task automatic link_cut_oneway();
  longint deadline[int];
  longint deadline_back[int];
  int unsigned listener[$];
  int unsigned talker[$];
  longint limit_slot;
  traffic_for(traffic_cycles / 2);
  enter_fault_phase();

  // The two ends hold each other's cells while fenced, so they stop offering them
  traffic[cut_src].dst_enabled[cut_dst] = 0;
  traffic[cut_dst].dst_enabled[cut_src] = 0;
  between_edges();
  fabric.cut_link(cut_src, cut_dst, 1);
  $display("link %0d -> %0d cut in cycle %0d", cut_src, cut_dst, cycle_count);
  wait_cycles(4);
  listener.push_back(cut_dst);
  expect_declared_down(cut_src, listener, deadline);

  // The far end hears nothing more from the listener once it holds the link's source down, and
  // fences it in turn
  while (longint'(cycle_count) < deadline[cut_dst] + 2) @(posedge clk);
  talker.push_back(cut_src);
  expect_declared_down(cut_dst, talker, deadline_back);
  report_declared_down(cut_src, listener, deadline);
  report_declared_down(cut_dst, talker, deadline_back);
  traffic_for(traffic_cycles / 4);

  // Match slots after the fence report has had N / 2 rounds to spread drop nothing more
  foreach (deadline[q]) begin
    limit_slot = timebase.slot_of_cycle(deadline[q]) + (N / 2) * N + LBS_E_SLOTS;
    check_drops_stop(cut_dst, cut_src, limit_slot);
  end
  foreach (deadline_back[q]) begin
    limit_slot = timebase.slot_of_cycle(deadline_back[q]) + (N / 2) * N + LBS_E_SLOTS;
    check_drops_stop(cut_src, cut_dst, limit_slot);
  end
  begin
    longint unsigned fenced;
    read_counter(cut_dst, lbs_reg_pkg::LBS_CNT_MID_FENCED_DROP, fenced);
    check_count($sformatf("node %0d", cut_dst), "MID_FENCED_DROP", fenced, fabmon.lost_on_path(
                cut_dst, cut_src));
    read_counter(cut_src, lbs_reg_pkg::LBS_CNT_MID_FENCED_DROP, fenced);
    check_count($sformatf("node %0d", cut_src), "MID_FENCED_DROP", fenced, fabmon.lost_on_path(
                cut_src, cut_dst));
    $display("intermediate %0d dropped %0d cells for %0d, intermediate %0d dropped %0d for %0d",
             cut_dst, fabmon.lost_on_path(cut_dst, cut_src), cut_src, cut_src, fabmon.lost_on_path(
             cut_src, cut_dst), cut_dst);
  end

  // Repair: the link comes back and software clears both fences
  between_edges();
  fabric.cut_link(cut_src, cut_dst, 0);
  clear_fence(cut_dst, cut_src);
  clear_fence(cut_src, cut_dst);
  wait_peer_up(cut_dst, cut_src, 4000);
  wait_peer_up(cut_src, cut_dst, 4000);
  traffic[cut_src].dst_enabled[cut_dst] = 1;
  traffic[cut_dst].dst_enabled[cut_src] = 1;
  traffic_for(recovery_cycles);
  quiesce(40_000);
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
  resume_exact();
  traffic_for(traffic_cycles / 2);
  expected_totals[lbs_reg_pkg::LBS_CNT_PEER_DOWN] = 2;
  expected_node_counts[cut_dst*1024+lbs_reg_pkg::LBS_CNT_PEER_DOWN] = 1;
  expected_node_counts[cut_src*1024+lbs_reg_pkg::LBS_CNT_PEER_DOWN] = 1;
  fault_expectations();
  expected_totals[lbs_reg_pkg::LBS_CNT_LOCK_LOST] = 0;
  expected_totals[lbs_reg_pkg::LBS_CNT_MISALIGN] = 0;
  expected_totals[lbs_reg_pkg::LBS_CNT_DRIFT] = 0;
endtask

// The last cell dropped at the intermediate for the output had a match slot before the limit
function automatic void check_drops_stop(int unsigned intermediate, int unsigned output_node,
                                         longint limit_slot);
  longint path;
  path = lbs_tb_fabric_monitor::link_key(intermediate, output_node);
  if (!fabmon.lost_match_max.exists(path)) begin
    $display("intermediate %0d lost nothing for output %0d", intermediate, output_node);
    return;
  end
  if (fabmon.lost_match_max[path] > limit_slot) begin
    lbs_tb_log::fail("drops_stop", $sformatf(
                     "intermediate %0d lost a cell for %0d of match slot %0d, after slot %0d",
                     intermediate,
                     output_node,
                     fabmon.lost_match_max[path],
                     limit_slot
                     ));
  end else begin
    $display("intermediate %0d: last loss for output %0d at match slot %0d, limit %0d",
             intermediate, output_node, fabmon.lost_match_max[path], limit_slot);
  end
endfunction

task automatic wait_peer_up(int unsigned node, int unsigned peer, int unsigned limit);
  logic [31:0] up;
  int unsigned waited;
  waited = 0;
  do begin
    apb[node].read(lbs_reg_pkg::LBS_REG_PEER_UP, up);
    if (!up[peer]) wait_cycles(16);
    waited += 16;
    if (waited > limit) begin
      lbs_tb_log::fail("peer_up", $sformatf(
                       "node %0d does not show %0d in PEER_UP after %0d cycles", node, peer, limit
                       ));
      return;
    end
  end while (!up[peer]);
endtask

// ---------------------------------------------------------------------------------------------
// Epoch switch from T = 16 to T = 8 with traffic running across it. With a missing table, one
// node's input stops matching for some frames while its other roles go on.

// With relock set, that node loses lock just before the switch frame and learns the new epoch
// from a status cell after it (design review C1)
task automatic epoch_switch(int missing, int relock);
  lbs_tb_schedule next;
  longint entries;
  longint relock_start;
  longint switch_frame;
  longint switch_slot;
  int unsigned next_len;
  logic [31:0] status;
  next_len = frame_len / 2;
  void'($value$plusargs("next_frame=%d", next_len));
  next = read_schedule(pattern, next_len);
  traffic_for(traffic_cycles / 4);
  arm_switch(next, 1, missing, switch_frame);
  switch_slot = timebase.frame_start(switch_frame);
  if (missing >= 0) model.mask_input(missing, switch_slot, longint'(1) << 60);
  expected_totals[lbs_reg_pkg::LBS_CNT_WRITE_REFUSED] = live_real_nodes();
  if (relock >= 0) begin
    longint took;
    entries = fabmon.service_entries[relock];
    wait_slot(switch_slot - 7);
    while (cycle_count % 2 != 1) @(posedge clk);
    between_edges();
    relock_start = longint'(cycle_count) + 1;
    fabric.drop_marker(relock, 2);
    enter_fault_phase();
    reasm_checked[relock] = 0;
    $display("node %0d: no marker for 2 slots from slot %0d, the switch is at slot %0d", relock,
             timebase.slot_of_cycle(relock_start), switch_slot);
    wait_rejoin(relock, entries, 20_000, took);
    $display("node %0d back in service and past its rejoin frame %0d cycles later", relock, took);
  end
  wait_slot(switch_slot + 2 * next_len);
  $display("%0d queued cells carried over the switch leave the delay bound", model.cells_carried);
  for (int i = 0; i < REAL_NODES; i++) begin
    longint unsigned switches;
    read_counter(i, lbs_reg_pkg::LBS_CNT_EPOCH_SWITCH, switches);
    // An epoch learned from a status cell is not counted
    check_count($sformatf("node %0d", i), "EPOCH_SWITCH", switches, i != relock);
    apb[i].read(lbs_reg_pkg::LBS_REG_TABLE_STATUS, status);
    if (status[lbs_reg_pkg::LBS_TABLE_STATUS_EPOCH_LSB+:4] != 1 ||
        status[lbs_reg_pkg::LBS_TABLE_STATUS_FRAME_LEN_LSB+:11] != next_len ||
        status[lbs_reg_pkg::LBS_TABLE_STATUS_ACTIVE_VALID_LSB] != (i != missing) ||
        (i != missing && status[lbs_reg_pkg::LBS_TABLE_STATUS_ACTIVE_LSB] != 1)) begin
      lbs_tb_log::fail("table_status", $sformatf(
                       "node %0d: TABLE_STATUS %h after the switch", i, status));
    end
  end

  if (missing >= 0) begin
    longint resume_frame;
    longint miss_frames;
    logic [31:0] irq_status;
    // A few frames without a table, then software marks it ready at a frame start; the pick
    // three slots before the next frame takes it
    traffic_for(6 * 2 * next_len);
    wait_slot(timebase.frame_start(timebase.frame_of(timebase.slot_of_cycle(cycle_count)) + 1));
    apb[missing].write(lbs_reg_pkg::LBS_REG_TABLE1_CFG,
                       (1 << lbs_reg_pkg::LBS_TABLE1_CFG_READY_LSB) |
                       (1 << lbs_reg_pkg::LBS_TABLE1_CFG_EPOCH_LSB));

    // The ready bit reaches the datapath a cycle after the access, and the first frame whose
    // pick, 3 slots before its start, comes later uses the table. The access may take any number
    // of cycles, so the frame is taken from the cycle the write completed in.
    resume_frame = first_pick_after(longint'(cycle_count));
    if (first_pick_after(longint'(cycle_count) + 2) != resume_frame) begin
      lbs_tb_log::fail("table_ready", $sformatf(
                       "the table write completed in cycle %0d, at the pick of frame %0d",
                       cycle_count,
                       resume_frame
                       ));
    end
    model.unmask_input(missing, timebase.frame_start(resume_frame));
    miss_frames = resume_frame - switch_frame;
    expected_node_counts[missing*1024+lbs_reg_pkg::LBS_CNT_TABLE_MISS] = miss_frames;
    expected_totals[lbs_reg_pkg::LBS_CNT_TABLE_MISS] = miss_frames;
    apb[missing].read(lbs_reg_pkg::LBS_REG_IRQ_STATUS, irq_status);
    if (!irq_status[lbs_reg_pkg::LBS_IRQ_TABLE_MISS])
      lbs_tb_log::fail("table_miss_irq", "TABLE_MISS cause not pending");
    $display("node %0d without a table for frames %0d to %0d", missing, switch_frame,
             resume_frame - 1);
    wait_slot(timebase.frame_start(resume_frame) + 1);
    apb[missing].read(lbs_reg_pkg::LBS_REG_TABLE_STATUS, status);
    if (status[1:0] != 2'b11) begin
      lbs_tb_log::fail("table_status", $sformatf(
                       "node %0d: TABLE_STATUS %h once its table is ready", missing, status));
    end
  end
  if (relock >= 0) begin
    traffic_for(recovery_cycles);
    quiesce(40_000);
    foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
    resume_exact();
    fault_expectations();
    expected_totals.delete(lbs_reg_pkg::LBS_CNT_STAMP_ERR);
    expected_totals.delete(lbs_reg_pkg::LBS_CNT_DST_ERR);
    expected_totals[lbs_reg_pkg::LBS_CNT_PEER_DOWN] = 0;
    expected_node_counts[relock*1024+lbs_reg_pkg::LBS_CNT_LOCK_LOST] = 1;
  end
  traffic_for(traffic_cycles / 2);
endtask

function automatic longint first_pick_after(longint ready_cycle);
  return timebase.frame_of(timebase.slot_of_cycle(ready_cycle) + 3) + 1;
endfunction

function automatic int unsigned live_real_nodes();
  int unsigned count;
  count = 0;
  for (int i = 0; i < REAL_NODES; i++) if (live[i]) count++;
  return count;
endfunction

// ---------------------------------------------------------------------------------------------
// The egress of the lbs_top node stalls for 4,096 cycles while its peers send at full load

task automatic egress_stall();
  int unsigned lowest;
  traffic_for(traffic_cycles / 2);
  lowest = CFG.egress_chunks;
  sink[0].stall(stall_cycles);
  $display("egress of node 0 stalled from cycle %0d for %0d cycles", cycle_count, stall_cycles);
  for (int unsigned waited = 0; waited < stall_cycles + 2000; waited += 64) begin
    logic [31:0] free;
    apb[0].read(lbs_reg_pkg::LBS_REG_EGRESS_FREE, free);
    if (free < lowest) lowest = free;
    wait_cycles(60);
  end
  $display("egress buffer: at least %0d of %0d chunks free during the stall", lowest,
           CFG.egress_chunks);
  traffic_for(traffic_cycles / 2);
endtask
