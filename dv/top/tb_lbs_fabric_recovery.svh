// Recovery scenarios: a peer with wrong stamps, repeated resets, flush bursts and RAM errors

// ---------------------------------------------------------------------------------------------
// Every cell of one node leaves with a slot stamp one too high, as with a wrong LAMBDA. None of
// them is a good cell, so each peer must fence it within 2N + 2 slots of its last good cell and
// send it nothing after that. The node in turn fences every peer once they fall silent.

// Receive slot g of the last good cell from p at q: q sends nothing to p from receive slot
// g + 2N + 2 on
function automatic longint down_deadline(int unsigned p, int unsigned q);
  return timebase.cycle_of_slot(fabmon.last_good_on(p, q) + timebase.lambda) + 2 * (2 * N + 2);
endfunction

task automatic expect_down_after_good(int unsigned p, int unsigned peers[$],
                                      ref longint deadline[int]);
  foreach (peers[n]) begin
    int unsigned q;
    q = peers[n];
    if (fabmon.last_good_on(p, q) < 0) begin
      lbs_tb_log::fail("liveness", $sformatf("node %0d never took a cell from %0d as good", q, p));
      continue;
    end
    deadline[q] = down_deadline(p, q);
    fabmon.quiet_from[lbs_tb_fabric_monitor::link_key(q, p)] = deadline[q];
    fabmon.watch_silence(q, p, deadline[q] - 2 * (2 * N + 2));
    $display("node %0d: last good cell from %0d in receive slot %0d, %0d must be down from cycle %0d",
             q, p, fabmon.last_good_on(p, q), p, deadline[q]);
  end
endtask

task automatic wrong_stamp();
  int unsigned peers[$];
  int unsigned victim_only[$];
  longint deadline[int];
  longint deadline_back[int];
  longint latest;
  others_than(victim, peers);
  victim_only.push_back(victim);
  foreach (peers[n]) begin
    fabmon.watch_liveness(victim, peers[n]);
    fabmon.watch_liveness(peers[n], victim);
  end
  traffic_for(traffic_cycles / 2);
  enter_fault_phase();
  reasm_checked[victim] = 0;
  cell_counts_checked = 0;
  traffic[victim].enabled = 0;
  foreach (traffic[i]) traffic[i].dst_enabled[victim] = 0;

  between_edges();
  fabric.restamp_node(victim, 1);
  $display("node %0d stamps every cell one slot late from cycle %0d", victim, cycle_count);
  wait_cycles(2 * fabric.lambda + 4);
  expect_down_after_good(victim, peers, deadline);
  report_declared_down(victim, peers, deadline);
  wait_peer_down(victim, peers, 4000);

  // Silent peers: the node fences each of them in turn
  latest = 0;
  foreach (deadline[q]) if (deadline[q] > latest) latest = deadline[q];
  while (longint'(cycle_count) < latest + 2 * N + 4) @(posedge clk);
  foreach (peers[n]) begin
    int unsigned one[$];
    one.delete();
    one.push_back(victim);
    expect_down_after_good(peers[n], one, deadline_back);
  end
  latest = 0;
  foreach (peers[n]) begin
    longint key;
    key = lbs_tb_fabric_monitor::link_key(victim, peers[n]);
    if (fabmon.quiet_from.exists(key) && fabmon.quiet_from[key] > latest)
      latest = fabmon.quiet_from[key];
  end
  while (longint'(cycle_count) < latest + 2 * N + 4) @(posedge clk);
  foreach (peers[n]) begin
    logic [31:0] down;
    apb[victim].read(lbs_reg_pkg::LBS_REG_PEER_DOWN, down);
    if (!down[peers[n]]) begin
      lbs_tb_log::fail("peer_down", $sformatf("node %0d does not hold silent peer %0d down",
                                              victim, peers[n]));
    end
  end
  traffic_for(traffic_cycles / 4);

  // Repair: stamps right again, and software clears the fences at both ends
  between_edges();
  fabric.restamp_node(victim, 0);
  foreach (peers[n]) begin
    clear_fence(peers[n], victim);
    clear_fence(victim, peers[n]);
  end
  foreach (peers[n]) begin
    wait_peer_up(peers[n], victim, 4000);
    wait_peer_up(victim, peers[n], 4000);
  end
  traffic[victim].enabled = 1;
  foreach (traffic[i]) traffic[i].dst_enabled[victim] = 1;
  traffic_for(recovery_cycles);
  quiesce(40_000);
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
  resume_exact();
  traffic_for(traffic_cycles / 2);
  fault_expectations();
  expected_totals[lbs_reg_pkg::LBS_CNT_PEER_DOWN] = 2 * (N - 1);
  expected_node_counts[victim*1024+lbs_reg_pkg::LBS_CNT_PEER_DOWN] = N - 1;
  foreach (peers[n]) expected_node_counts[peers[n]*1024+lbs_reg_pkg::LBS_CNT_PEER_DOWN] = 1;
  expected_totals[lbs_reg_pkg::LBS_CNT_LOCK_LOST] = 0;
  expected_totals[lbs_reg_pkg::LBS_CNT_MISALIGN] = 0;
  expected_totals[lbs_reg_pkg::LBS_CNT_DRIFT] = 0;
endtask

// ---------------------------------------------------------------------------------------------
// One node is reset twice a few slots apart, rejoins and sends again, and is reset once more, so
// that its peers purge its contexts twice, with a gap purge in between. The peers' egress stalls
// from before the first purge to after the last, so the discards of each are still waiting when
// the next comes, and each finds partial packets. No chunk may be lost and the peers' account of the other
// sources must close.

task automatic pulse_reset(int unsigned node, int unsigned hold_cycles);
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
  $display("node %0d: rst_n pulsed low for %0d cycles, released in cycle %0d", node, hold_cycles,
           cycle_count);
endtask

// Peers time the node out after a reset, and software clears its fence at each of them
task automatic refence_cleared(int unsigned node, int unsigned peers[$]);
  wait_peer_down(node, peers, 4000);
  foreach (peers[n]) clear_fence(peers[n], node);
endtask

task automatic pause_input(int unsigned node);
  traffic[node].enabled = 0;
  while (driver[node].busy) @(posedge clk);
endtask

task automatic reset_twice(int unsigned node);
  int unsigned peers[$];
  int unsigned gap_slots;
  longint entries;
  longint took;
  longint launched;
  longint stall_from;
  others_than(node, peers);
  gap_slots = 3;
  void'($value$plusargs("reset_gap=%d", gap_slots));
  traffic_for(traffic_cycles / 2);
  pause_input(node);
  entries = fabmon.service_entries[node];
  enter_fault_phase();
  reasm_checked[node] = 0;
  cell_counts_checked = 0;
  foreach (peers[n]) fabmon.link_quiet[lbs_tb_fabric_monitor::link_key(peers[n], node)] = 1;

  // Two resets a few slots apart, with cells of the node still queued and in flight
  pulse_reset(node, 40);
  wait_cycles(2 * gap_slots);
  pulse_reset(node, 40);
  foreach (peers[n]) sink[peers[n]].stall(1_000_000);
  stall_from = longint'(cycle_count);
  refence_cleared(node, peers);
  wait_rejoin(node, entries, 40_000 + CFG.voq_cells, took);

  // It sends again, leaving partial packets at its peers. One of its cells is damaged on the
  // way to its intermediate, so an output purges one of its contexts for a gap while the
  // discards of the reset purge still wait. Then it is reset once more.
  traffic[node].enabled = 1;
  launched = fabmon.launched_by[node];
  while (fabmon.launched_by[node] < launched + 2 * N) @(posedge clk);
  #1 fabric.corrupt_next(node, (node + 1) % N, 0, 128 + 8 * 100 + 3, 1);
  while (fabmon.launched_by[node] < launched + 6 * N) @(posedge clk);
  if (!fabric.corrupt_done) lbs_tb_log::fail("corrupt", "no cell of the node was damaged");
  pause_input(node);
  entries = fabmon.service_entries[node];
  fabmon.syncing_since[node] = longint'(cycle_count);
  fabmon.first_syncing[node] = -1;
  pulse_reset(node, 40);
  refence_cleared(node, peers);
  while (fabmon.first_syncing[node] < 0) @(posedge clk);
  wait_cycles(8 * N);
  foreach (peers[n]) sink[peers[n]].stall(0);
  $display("node %0d: peers' egress stalled from cycle %0d to %0d, across both purges", node,
           stall_from, cycle_count);
  wait_rejoin(node, entries, 40_000 + CFG.voq_cells, took);
  foreach (peers[n]) fabmon.link_quiet.delete(lbs_tb_fabric_monitor::link_key(peers[n], node));

  traffic[node].enabled = 1;
  traffic_for(recovery_cycles);
  quiesce(40_000);
  check_others_account(node);
  check_others_aligned(node);

  // Clean traffic on a new account
  new_account();
  fabmon.allow_loss = 0;
  scoreboard.allow_loss = 0;
  lossy = 0;
  cell_counts_checked = 1;
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
  reasm_checked[node] = 1;
  resume_exact();
  traffic_for(traffic_cycles);
endtask

// One node leaves the fabric in mid-traffic while its datapath keeps every packet and flow state,
// either through a register reset alone or through CTRL.ENABLE cleared. It stops transmitting
// and its peers time it out. Software programs it again if needed, sets CTRL.ENABLE and clears
// its fences, it rejoins like after a long loss of lock, and the packets it held come out. At
// every other output each packet, its own included, arrived or was counted lost.
task automatic leave_and_return(int unsigned node, bit by_register_reset);
  int unsigned peers[$];
  int unsigned hold;
  longint entries;
  longint took;
  longint quiet_from;
  longint unsigned lock_lost;
  logic [31:0] value;
  others_than(node, peers);
  hold = 40;
  void'($value$plusargs("reg_hold=%d", hold));
  traffic_for(traffic_cycles / 2);
  entries = fabmon.service_entries[node];
  enter_fault_phase();
  reasm_checked[node] = 0;
  cell_counts_checked = 0;

  if (by_register_reset) begin
    between_edges();
    preset_hold[node] = 1;
    wait_cycles(hold);
    #1 preset_hold[node] = 0;
    $display("node %0d: preset_n pulsed low for %0d cycles, released in cycle %0d", node, hold,
             cycle_count);
    apb[node].read(lbs_reg_pkg::LBS_REG_CTRL, value);
    if (value != 0) begin
      lbs_tb_log::fail("reg_reset", $sformatf("CTRL reads %h after the reset", value));
    end
    apb[node].read(lbs_reg_pkg::LBS_REG_TABLE0_CFG, value);
    if (value != 0) begin
      lbs_tb_log::fail("reg_reset", $sformatf("TABLE0_CFG reads %h after the reset", value));
    end
  end else begin
    // The write returns in the cycle of its access, a. The slot timer sees the clear in a + 2
    // and nothing is sent from a + 3 on.
    apb[node].write(lbs_reg_pkg::LBS_REG_CTRL, 0);
    quiet_from = longint'(cycle_count) + 3;
    $display("node %0d: CTRL.ENABLE cleared, silent from cycle %0d", node, quiet_from);
    fork
      begin
        while (longint'(cycle_count) < quiet_from + 4 * N) begin
          @(posedge clk);
          if (longint'(cycle_count) >= quiet_from && tx_valid[node] === 1'b1) begin
            lbs_tb_log::fail("enable_off", $sformatf(
                             "node %0d transmits in cycle %0d with CTRL.ENABLE clear",
                             node,
                             cycle_count
                             ));
          end
        end
      end
    join_none
    wait_cycles(4 * N + 8);
    read_counter(node, lbs_reg_pkg::LBS_CNT_LOCK_LOST, lock_lost);
    if (lock_lost != 1) begin
      lbs_tb_log::fail("enable_off", $sformatf(
                       "node %0d: LOCK_LOST %0d after CTRL.ENABLE was cleared in service",
                       node,
                       lock_lost
                       ));
    end
  end

  // Its peers fence it, then software brings it back
  wait_peer_down(node, peers, 4000);
  if (by_register_reset) configure_node(node);
  else apb[node].write(lbs_reg_pkg::LBS_REG_CTRL, 1 << lbs_reg_pkg::LBS_CTRL_ENABLE_LSB);
  foreach (peers[n]) clear_fence(peers[n], node);
  wait_rejoin(node, entries, 40_000 + CFG.voq_cells, took);
  check_rejoin_frame(node);
  $display("node %0d back in service %0d cycles after its fences were cleared", node, took);
  traffic_for(recovery_cycles);
  quiesce(40_000);

  // Leaving loses no packet uncounted, so the node's own packets are held to the same account as
  // every other source's
  for (int i = 0; i < REAL_NODES; i++) begin
    longint unsigned value_lost[4];
    longint counted;
    longint missing;
    int unsigned index[4] = '{
        lbs_reg_pkg::LBS_CNT_LOST_PKTS,
        lbs_reg_pkg::LBS_CNT_PURGED,
        lbs_reg_pkg::LBS_CNT_OVERFLOW_DROP,
        lbs_reg_pkg::LBS_CNT_ABORTED
    };
    if (i == int'(node) || !live[i]) continue;
    counted = 0;
    foreach (index[n]) begin
      read_counter(i, index[n], value_lost[n]);
      counted += value_lost[n];
    end
    missing = 0;
    for (int src = 0; src < N; src++) begin
      missing += scoreboard.get(scoreboard.lost_pair, src * 32 + i);
      if (scoreboard.outstanding_of(src, i) != 0) begin
        lbs_tb_log::fail("stuck", $sformatf(
                         "node %0d: %0d packets from %0d never arrived",
                         i,
                         scoreboard.outstanding_of(
                             src, i
                         ),
                         src
                         ));
      end
    end
    if (counted != missing) begin
      lbs_tb_log::fail("loss_account", $sformatf(
                       "node %0d: %0d packets counted lost, %0d missing", i, counted, missing));
    end
    $display("node %0d: %0d packets counted lost, %0d missing", i, counted, missing);
  end
  check_others_aligned(node);

  // Clean traffic on a new account
  new_account();
  fabmon.allow_loss = 0;
  scoreboard.allow_loss = 0;
  lossy = 0;
  cell_counts_checked = 1;
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
  reasm_checked[node] = 1;
  resume_exact();
  traffic_for(traffic_cycles / 2);
endtask

// Every output but the reset node's: each packet of another source arrived or was counted lost,
// and the counted losses are no more than all the packets missing there. The reset node's own
// packets may vanish uncounted with its buffers and its purged contexts.
task automatic check_others_account(int unsigned node);
  for (int i = 0; i < REAL_NODES; i++) begin
    longint unsigned value[4];
    longint counted;
    longint missing_others;
    longint missing_all;
    string where;
    int unsigned index[4] = '{
        lbs_reg_pkg::LBS_CNT_LOST_PKTS,
        lbs_reg_pkg::LBS_CNT_PURGED,
        lbs_reg_pkg::LBS_CNT_OVERFLOW_DROP,
        lbs_reg_pkg::LBS_CNT_ABORTED
    };
    if (i == int'(node) || !live[i]) continue;
    where = $sformatf("node %0d", i);
    counted = 0;
    foreach (index[n]) begin
      read_counter(i, index[n], value[n]);
      counted += value[n];
    end
    missing_others = 0;
    missing_all = 0;
    for (int src = 0; src < N; src++) begin
      longint lost;
      lost = scoreboard.get(scoreboard.lost_pair, src * 32 + i);
      missing_all += lost;
      if (src != int'(node)) begin
        missing_others += lost;
        if (scoreboard.outstanding_of(src, i) != 0) begin
          lbs_tb_log::fail("stuck", $sformatf(
                           "%s: %0d packets from %0d never arrived",
                           where,
                           scoreboard.outstanding_of(
                               src, i
                           ),
                           src
                           ));
        end
      end
    end
    if (counted < missing_others || counted > missing_all) begin
      lbs_tb_log::fail("loss_account", $sformatf(
                       "%s: %0d packets counted lost, %0d missing from other sources and %0d from node %0d",
                       where,
                       counted,
                       missing_others,
                       missing_all - missing_others,
                       node
                       ));
    end
    $display("%s: %0d packets counted lost, %0d missing from other sources, %0d from node %0d",
             where, counted, missing_others, missing_all - missing_others, node);
  end
  $display("%0d packets from node %0d written off", scoreboard.forget(int'(node), -1), node);
endtask

// ---------------------------------------------------------------------------------------------
// Flush commands in consecutive APB writes while traffic runs, with the queues of the flushing
// node kept deep. Each flush removes the cells of its destination appended at least two cycles
// before it takes effect; a cell appended before the write and matched after the flush's latest
// effect (plus E slots for the selection) means the flush was lost. Afterwards every cell formed
// was launched or removed and counted.

// Pending flushes are served one at a time, G = 2C + 8 cycles apart, each within N G + 2 cycles
// of its write, and a cycle later when the selector dequeues from that destination as well
localparam int unsigned FLUSH_LATEST_CYCLES = N * (2 * CFG.classes + 8) + 3;

typedef struct {
  int unsigned node;
  int unsigned dst;
  longint written;
  longint deadline;
} flush_record_t;
flush_record_t flush_log[$];

task automatic flush_commands(int unsigned node, int unsigned destinations[$]);
  foreach (destinations[n]) begin
    flush_record_t entry;
    apb[node].write(lbs_reg_pkg::LBS_REG_VOQ_FLUSH, destinations[n]);
    entry.node = node;
    entry.dst = destinations[n];
    entry.written = longint'(cycle_count);
    entry.deadline = entry.written + FLUSH_LATEST_CYCLES;
    flush_log.push_back(entry);

    // The traffic takes the flushed queues as empty again
    for (int c = 0; c < 8; c++) begin
      int flow;
      flow = lbs_tb_model::key(node, destinations[n], c);
      if (model.streams.exists(flow)) model.streams[flow].sent = model.streams[flow].cells;
    end
  end
  $display("node %0d: %0d flush commands written back to back, the last in cycle %0d", node,
           destinations.size(), cycle_count);
endtask

function automatic lbs_tb_cell model_cell(int flow, longint index);
  if (!model.streams.exists(flow)) return null;
  foreach (model.streams[flow].waiting[n]) begin
    if (model.streams[flow].waiting[n].index == index) return model.streams[flow].waiting[n];
  end
  foreach (model.streams[flow].launched[n]) begin
    if (model.streams[flow].launched[n].index == index) return model.streams[flow].launched[n];
  end
  return null;
endfunction

function automatic void check_flushes_took_effect();
  longint missed;
  missed = 0;
  foreach (fabmon.launches[n]) begin
    lbs_tb_launch_t launch;
    lbs_tb_cell item;
    int unsigned src;
    int unsigned dst;
    launch = fabmon.launches[n];
    src = launch.flow >> 8;
    dst = (launch.flow >> 3) & 31;
    item = model_cell(launch.flow, launch.seq);
    if (item == null || !item.append_seen) continue;
    foreach (flush_log[f]) begin
      if (flush_log[f].node != src || flush_log[f].dst != dst) continue;
      if (item.append_cycle > flush_log[f].written - 2) continue;
      if (launch.match_slot < timebase.slot_of_cycle(flush_log[f].deadline) + LBS_E_SLOTS + 2)
        continue;
      missed++;
      lbs_tb_log::fail("flush_missed", $sformatf(
                       "cell %0d of %0d->%0d class %0d, appended in cycle %0d, matched in slot %0d after the flush written in cycle %0d",
                       item.index,
                       src,
                       dst,
                       item.cls,
                       item.append_cycle,
                       launch.match_slot,
                       flush_log[f].written
                       ));
      break;
    end
  end
  $display("%0d flush commands, %0d cells launched from before a flush that should have removed them",
           flush_log.size(), missed);
endfunction

// Cells formed and never launched, and the packet ends in them, per input
function automatic void removed_cells(int unsigned node, output longint cells,
                                      output longint ends);
  bit launched[int][longint];
  foreach (fabmon.launches[n]) launched[fabmon.launches[n].flow][fabmon.launches[n].seq] = 1;
  cells = 0;
  ends  = 0;
  foreach (model.streams[flow]) begin
    if ((flow >> 8) != node) continue;
    for (longint index = 0; index < model.streams[flow].cells; index++) begin
      lbs_tb_cell item;
      if (launched.exists(flow) && launched[flow].exists(index)) continue;
      cells++;
      item = model_cell(flow, index);
      if (item == null) begin
        lbs_tb_log::fail("flush_account", $sformatf(
                         "cell %0d of flow %0d->%0d class %0d was never launched and is unknown",
                         index,
                         node,
                         (flow >> 3) & 31,
                         flow & 7
                         ));
        continue;
      end
      foreach (model.streams[flow].ends[e]) begin
        if (model.streams[flow].ends[e] >= item.start &&
            model.streams[flow].ends[e] < item.start + item.length) begin
          ends++;
        end
      end
    end
  end
endfunction

// Every cell formed was launched or removed, and the removed ones are counted where they went
task automatic check_flush_account(bit fences);
  longint total_flushed;
  total_flushed = 0;
  for (int i = 0; i < REAL_NODES; i++) begin
    longint cells;
    longint ends;
    longint unsigned flushed;
    longint unsigned flushed_ends;
    longint unsigned fenced;
    longint unsigned ded_drop;
    string where;
    if (!live[i]) continue;
    where = $sformatf("node %0d", i);
    removed_cells(i, cells, ends);
    read_counter(i, lbs_reg_pkg::LBS_CNT_FLUSHED, flushed);
    read_counter(i, lbs_reg_pkg::LBS_CNT_FLUSHED_PKTS, flushed_ends);
    read_counter(i, lbs_reg_pkg::LBS_CNT_TX_FENCED_DROP, fenced);
    read_counter(i, lbs_reg_pkg::LBS_CNT_CBUF_DED_DROP, ded_drop);
    check_count(where, "cells never launched against FLUSHED + TX_FENCED_DROP + CBUF_DED_DROP",
                flushed + fenced + ded_drop, cells);
    if (!fences) check_count(where, "FLUSHED_PKTS", flushed_ends, ends);
    total_flushed += flushed;
    $display("%s: %0d cells never launched, FLUSHED %0d (%0d packet ends), TX_FENCED_DROP %0d",
             where, cells, flushed, flushed_ends, fenced);
  end
  expected_totals[lbs_reg_pkg::LBS_CNT_FLUSHED] = total_flushed;
  if (total_flushed == 0) lbs_tb_log::fail("flush_account", "no flush removed any cell");
endtask

// Keeps every queue of the node about 32 cells deep, above its rate. A packet length drawn while
// backlogged may exceed the credit of a frame, so the next lengths are drawn again afterwards.
task automatic keep_backlog(int unsigned node, bit on);
  traffic[node].backlog_limit = 32;
  foreach (traffic[node].backlogged[k]) begin
    traffic[node].backlogged[k] = on;
    traffic[node].next_length[k] = 0;
  end
endtask

task automatic flush_burst();
  int unsigned two[$];
  int unsigned many[$];
  int unsigned burst;
  burst = 32;
  void'($value$plusargs("flushes=%d", burst));
  traffic_for(traffic_cycles / 4);
  enter_fault_phase();
  keep_backlog(victim, 1);
  traffic_for(traffic_cycles / 8);

  // Two destinations, then a long burst cycling over all of them, on one node
  two.push_back((victim + 1) % N);
  two.push_back((victim + 2) % N);
  flush_commands(victim, two);
  traffic_for(traffic_cycles / 8);
  for (int n = 0; n < int'(burst); n++) many.push_back((victim + 1 + n) % N);
  flush_commands(victim, many);
  traffic_for(traffic_cycles / 8);

  // The same burst at every node at once
  fork
    begin
      for (int i = 0; i < REAL_NODES; i++) begin
        automatic int unsigned node = i;
        fork
          flush_commands(node, many);
        join_none
      end
      wait fork;
    end
  join
  keep_backlog(victim, 0);
  traffic_for(recovery_cycles);
  quiesce(40_000);
  check_flushes_took_effect();
  check_flush_account(0);
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
  resume_exact();
  traffic_for(traffic_cycles / 2);
  fault_expectations();
  expected_totals[lbs_reg_pkg::LBS_CNT_PEER_DOWN] = 0;
  expected_totals[lbs_reg_pkg::LBS_CNT_TX_FENCED_DROP] = 0;
  expected_totals[lbs_reg_pkg::LBS_CNT_LOCK_LOST] = 0;
  expected_totals[lbs_reg_pkg::LBS_CNT_MISALIGN] = 0;
endtask

// A software fence and a flush of the same destination in consecutive writes, in both orders.
// Both take effect: the flush removes the queued cells and the fenced peer gets nothing.
task automatic flush_fence();
  int unsigned target;
  int unsigned other;
  int unsigned one[$];
  longint fence_cycle[2];
  target = (victim + 1) % N;
  other = (victim + 2) % N;
  traffic_for(traffic_cycles / 4);
  enter_fault_phase();
  reasm_checked[target] = 0;
  cell_counts_checked = 0;
  one.push_back(target);
  keep_backlog(victim, 1);
  keep_backlog(other, 1);
  traffic_for(traffic_cycles / 8);

  // Fence, then flush, at the victim
  apb[victim].write(lbs_reg_pkg::LBS_REG_FENCE_SET, 1 << target);
  fence_cycle[0] = longint'(cycle_count);
  flush_commands(victim, one);

  // Flush, then fence, at another node
  flush_commands(other, one);
  apb[other].write(lbs_reg_pkg::LBS_REG_FENCE_SET, 1 << target);
  fence_cycle[1] = longint'(cycle_count);
  fabmon.quiet_from[lbs_tb_fabric_monitor::link_key(victim, target)] = fence_cycle[0] + 2 * 4;
  fabmon.quiet_from[lbs_tb_fabric_monitor::link_key(other, target)] = fence_cycle[1] + 2 * 4;

  // Cells for the target and from it would only pile up while it is fenced
  keep_backlog(victim, 0);
  keep_backlog(other, 0);
  traffic[target].enabled = 0;
  foreach (traffic[i]) traffic[i].dst_enabled[target] = 0;
  traffic_for(traffic_cycles / 4);

  // The target hears nothing from either and fences both; then repair at both ends of both links
  begin
    int unsigned fencing[$];
    int unsigned target_only[$];
    fencing.push_back(victim);
    fencing.push_back(other);
    target_only.push_back(target);
    wait_peer_down(target, fencing, 4000);
    wait_peer_down(victim, target_only, 4000);
    wait_peer_down(other, target_only, 4000);
  end
  clear_fence(victim, target);
  clear_fence(other, target);
  clear_fence(target, victim);
  clear_fence(target, other);
  wait_peer_up(victim, target, 4000);
  wait_peer_up(other, target, 4000);
  wait_peer_up(target, victim, 4000);
  wait_peer_up(target, other, 4000);
  traffic[target].enabled = 1;
  foreach (traffic[i]) traffic[i].dst_enabled[target] = 1;
  traffic_for(recovery_cycles);
  quiesce(40_000);
  check_flushes_took_effect();
  check_flush_account(1);
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
  resume_exact();
  traffic_for(traffic_cycles / 2);
  fault_expectations();
  expected_totals[lbs_reg_pkg::LBS_CNT_PEER_DOWN] = -1;
  expected_totals[lbs_reg_pkg::LBS_CNT_LOCK_LOST] = 0;
  expected_totals[lbs_reg_pkg::LBS_CNT_MISALIGN] = 0;
endtask

// ---------------------------------------------------------------------------------------------
// SECDED errors planted in the pointer RAMs of node 0 by flipping bits of their storage. Two
// flips in one word make a double error whatever the code's bit order, and one flip a single
// error. Errors go into entries just written, which are read soon. A free-ring entry is read
// once before it can be written again.

`define LBS_TB_RAM_CASE(NAME, PATH) \
  NAME: begin \
    depth = $size(PATH.gen_flops.mem_q); \
    width = $bits(PATH.gen_flops.mem_q[0]); \
    if (index >= 0 && index < depth) begin \
      if (flip >= 0) PATH.gen_flops.mem_q[index][flip] = !PATH.gen_flops.mem_q[index][flip]; \
      word = RAM_WORD_W'(PATH.gen_flops.mem_q[index]); \
    end \
  end

localparam int unsigned RAM_WORD_W = 512;
typedef logic [RAM_WORD_W-1:0] ram_word_t;

// Depth, width and one word of a RAM's storage, with one bit flipped first when flip >= 0
function automatic void ram_access(string ram, int index, int flip, output int depth,
                                   output int width, output ram_word_t word);
  depth = 0;
  width = 0;
  word  = '0;
  // The build with the RAM macro models keeps its storage inside the macros, out of reach
`ifdef LBS_RAM_MACROS
  $fatal(1, "no flop storage of RAM %s in the build with the RAM macro models", ram);
`else
  case (ram)
    `LBS_TB_RAM_CASE("voq_link", gen_node[0].gen_real.node.u_voq.u_link.u_ram)
    `LBS_TB_RAM_CASE("voq_free0", gen_node[0].gen_real.node.u_voq.u_free.gen_ring[0].u_ram)
    `LBS_TB_RAM_CASE("voq_free1", gen_node[0].gen_real.node.u_voq.u_free.gen_ring[1].u_ram)
    `LBS_TB_RAM_CASE("egress_free0", gen_node[0].gen_real.node.u_egress.gen_free[0].u_free.u_ring)
    `LBS_TB_RAM_CASE("egress_free1", gen_node[0].gen_real.node.u_egress.gen_free[1].u_free.u_ring)
    `LBS_TB_RAM_CASE("egress_free2", gen_node[0].gen_real.node.u_egress.gen_free[2].u_free.u_ring)
    `LBS_TB_RAM_CASE("egress_free3", gen_node[0].gen_real.node.u_egress.gen_free[3].u_free.u_ring)
    `LBS_TB_RAM_CASE("egress_free4", gen_node[0].gen_real.node.u_egress.gen_free[4].u_free.u_ring)
    `LBS_TB_RAM_CASE("egress_free5", gen_node[0].gen_real.node.u_egress.gen_free[5].u_free.u_ring)
    `LBS_TB_RAM_CASE("egress_queue0", gen_node[0].gen_real.node.u_egress.u_queue.gen_lane[0].u_ram)
    `LBS_TB_RAM_CASE("egress_queue1", gen_node[0].gen_real.node.u_egress.u_queue.gen_lane[1].u_ram)
    `LBS_TB_RAM_CASE("egress_queue2", gen_node[0].gen_real.node.u_egress.u_queue.gen_lane[2].u_ram)
    `LBS_TB_RAM_CASE("egress_queue3", gen_node[0].gen_real.node.u_egress.u_queue.gen_lane[3].u_ram)
    `LBS_TB_RAM_CASE("reasm_ctx", gen_node[0].gen_real.node.u_reasm.u_ctl_ram)
    default: $fatal(1, "no RAM named %s", ram);
  endcase
`endif
endfunction

`undef LBS_TB_RAM_CASE

function automatic void ram_snapshot(string ram, ref ram_word_t copy[$]);
  int depth;
  int width;
  ram_word_t word;
  copy.delete();
  ram_access(ram, 0, -1, depth, width, word);
  for (int index = 0; index < depth; index++) begin
    ram_access(ram, index, -1, depth, width, word);
    copy.push_back(word);
  end
endfunction

function automatic void ram_flip(string ram, int index, int flips);
  int depth;
  int width;
  ram_word_t word;
  ram_access(ram, index, -1, depth, width, word);
  for (int n = 0; n < flips; n++) ram_access(ram, index, (index * 7 + 3 * n) % width, depth, width,
                                             word);
endfunction

// Entries that differ from the copy
function automatic int unsigned ram_changed(string ram, ref ram_word_t copy[$]);
  ram_word_t now[$];
  int unsigned count;
  ram_snapshot(ram, now);
  count = 0;
  foreach (now[n]) if (now[n] != copy[n]) count++;
  return count;
endfunction

// Waits for the next write into any RAM of the list and returns the RAM and entry written
task automatic ram_fresh_entry(string rams[$], output string ram, output int index);
  ram_word_t previous[$][$];
  index = -1;
  foreach (rams[r]) begin
    ram_word_t copy[$];
    ram_snapshot(rams[r], copy);
    previous.push_back(copy);
  end
  for (int waited = 0; waited < 20_000 && index < 0; waited++) begin
    between_edges();
    foreach (rams[r]) begin
      ram_word_t now[$];
      ram_snapshot(rams[r], now);
      foreach (now[n]) begin
        if (index < 0 && now[n] != previous[r][n]) begin
          ram = rams[r];
          index = n;
        end
      end
      previous[r] = now;
    end
  end
  if (index < 0) $fatal(1, "no write into %s within 20,000 cycles", rams[0]);
endtask

// Counter of double errors in the egress pointer RAMs
`ifdef LBS_TB_EGRESS_POINTER_DED
localparam int unsigned EGRESS_POINTER_DED = lbs_reg_pkg::`LBS_TB_EGRESS_POINTER_DED;
`else
localparam int unsigned EGRESS_POINTER_DED = lbs_reg_pkg::LBS_CNT_EGRESS_DED;
`endif

// The RAMs of each group and the counters of their single and double errors
function automatic void ram_group(string group, ref string rams[$], output int unsigned sec,
                                  output int unsigned ded);
  rams.delete();
  case (group)
    "voq_link": begin
      rams.push_back("voq_link");
      sec = lbs_reg_pkg::LBS_CNT_LINK_SEC;
      ded = lbs_reg_pkg::LBS_CNT_LINK_DED;
    end
    "voq_free": begin
      rams.push_back("voq_free0");
      rams.push_back("voq_free1");
      sec = lbs_reg_pkg::LBS_CNT_FREE_SEC;
      ded = lbs_reg_pkg::LBS_CNT_FREE_DED;
    end
    "egress_free": begin
      for (int b = 0; b < 6; b++) rams.push_back($sformatf("egress_free%0d", b));
      sec = lbs_reg_pkg::LBS_CNT_EGRESS_SEC;
      ded = EGRESS_POINTER_DED;
    end
    "egress_queue": begin
      for (int lane = 0; lane < 4; lane++) rams.push_back($sformatf("egress_queue%0d", lane));
      sec = lbs_reg_pkg::LBS_CNT_EGRESS_SEC;
      ded = EGRESS_POINTER_DED;
    end
    "reasm_ctx": begin
      rams.push_back("reasm_ctx");
      sec = lbs_reg_pkg::LBS_CNT_CTX_SEC;
      ded = lbs_reg_pkg::LBS_CNT_CTX_DED;
    end
    default: $fatal(1, "no RAM group named %s", group);
  endcase
endfunction

// Every ECC counter, which must stay at zero but for the one under test
int unsigned ecc_counters[$] = '{
    lbs_reg_pkg::LBS_CNT_PACK_SEC,
    lbs_reg_pkg::LBS_CNT_PACK_DED,
    lbs_reg_pkg::LBS_CNT_CBUF_SEC,
    lbs_reg_pkg::LBS_CNT_CBUF_DED,
    lbs_reg_pkg::LBS_CNT_LINK_SEC,
    lbs_reg_pkg::LBS_CNT_LINK_DED,
    lbs_reg_pkg::LBS_CNT_FREE_SEC,
    lbs_reg_pkg::LBS_CNT_FREE_DED,
    lbs_reg_pkg::LBS_CNT_MID_SEC,
    lbs_reg_pkg::LBS_CNT_MID_DED,
    lbs_reg_pkg::LBS_CNT_CTX_SEC,
    lbs_reg_pkg::LBS_CNT_CTX_DED,
    lbs_reg_pkg::LBS_CNT_EGRESS_SEC,
    lbs_reg_pkg::LBS_CNT_EGRESS_DED,
    EGRESS_POINTER_DED
};

task automatic check_irq_cause(int unsigned node, int unsigned cause, string name);
  logic [31:0] status;
  apb[node].read(lbs_reg_pkg::LBS_REG_IRQ_STATUS, status);
  if (!status[cause]) begin
    lbs_tb_log::fail("irq_cause", $sformatf("node %0d: %s not pending, IRQ_STATUS %h", node, name,
                                            status));
  end
  if (irq[node] !== 1'b1) begin
    lbs_tb_log::fail("irq", $sformatf("node %0d: irq low with %s pending and enabled", node, name));
  end
endtask

// Single errors in free-ring entries as they are written, while traffic runs. A fresh entry
// holds a free pointer, so it is read once before it can be written again, and several banks
// are read in one cycle. Every corrupted entry rewritten by the end was read, and whatever is
// still queued ahead may have been read as well, so the counter lies between the two. Traffic
// goes on exactly, since every error is corrected.
task automatic ram_single_all(string group);
  string rams[$];
  ram_word_t previous[$][$];
  ram_word_t corrupted[$][$];
  bit flipped[$][$];
  int unsigned sec;
  int unsigned ded;
  longint flips;
  longint read_entries;
  longint unsigned value;
  int unsigned window;
  int depth;
  int width;
  ram_group(group, rams, sec, ded);
  window = 2000;
  void'($value$plusargs("flip_window=%d", window));
  traffic_for(traffic_cycles / 4);
  foreach (rams[r]) begin
    ram_word_t copy[$];
    bit none[$];
    ram_snapshot(rams[r], copy);
    previous.push_back(copy);
    corrupted.push_back(copy);
    foreach (copy[n]) none.push_back(0);
    flipped.push_back(none);
  end
  flips = 0;
  for (int cycle = 0; cycle < int'(window); cycle++) begin
    between_edges();
    foreach (rams[r]) begin
      ram_word_t now[$];
      ram_snapshot(rams[r], now);
      foreach (now[n]) begin
        if (now[n] != previous[r][n] && !flipped[r][n]) begin
          ram_flip(rams[r], n, 1);
          ram_access(rams[r], n, -1, depth, width, corrupted[r][n]);
          now[n] = corrupted[r][n];
          flipped[r][n] = 1;
          flips++;
        end
      end
      previous[r] = now;
    end
  end
  $display("one bit flipped in %0d fresh entries of %s from cycle %0d", flips, group,
           longint'(cycle_count) - window);
  traffic_for(traffic_cycles / 2);
  quiesce(40_000);
  read_entries = 0;
  foreach (rams[r]) begin
    ram_word_t now[$];
    ram_snapshot(rams[r], now);
    foreach (now[n]) if (flipped[r][n] && now[n] != corrupted[r][n]) read_entries++;
  end
  read_counter(0, sec, value);
  if (value < read_entries || value > flips || read_entries == 0) begin
    lbs_tb_log::fail("ram_error", $sformatf(
                     "%s: counter %0d of corrected errors reads %0d, but %0d corrupted entries were read and %0d corrupted",
                     group,
                     sec,
                     value,
                     read_entries,
                     flips
                     ));
  end
  check_irq_cause(0, lbs_reg_pkg::LBS_IRQ_ECC_CORRECTED, "ECC_CORRECTED");
  expected_totals[sec] = -1;
  $display("%s: %0d entries corrupted, %0d of them read and rewritten, counter %0d reads %0d", group,
           flips, read_entries, sec, value);
  resume_exact();
  traffic_for(traffic_cycles / 4);
endtask

// Traffic until the double error has been read, or the limit
task automatic wait_double_error(int unsigned ded, output longint unsigned value);
  for (int waited = 0; waited < 40_000; waited += 256) begin
    read_counter(0, ded, value);
    if (value != 0) break;
    wait_cycles(256);
  end
endtask

// A double error in one entry of the group; the named counters must show it once, the fatal
// cause must be raised, and the account must close with the losses counted. The recovery is
// a datapath reset of the node.
task automatic ram_double(string group);
  string rams[$];
  string ram;
  int unsigned sec;
  int unsigned ded;
  int index;
  int unsigned peers[$];
  ram_word_t copy[$];
  longint unsigned value;
  longint entries;
  longint took;
  ram_group(group, rams, sec, ded);
  others_than(0, peers);
  ram = rams[0];
  traffic_for(traffic_cycles / 4);
  if (group == "voq_free" || group == "egress_free") begin
    // A free ring reads a few entries ahead into its prefetch queue, so the entries just behind
    // its read pointer name no free cell and may never be read again. The error goes into the
    // first entry written after traffic resumes, which names a returned cell and is read
    // before that cell is handed out again.
    quiesce(40_000);
    resume_exact();
    enter_fault_phase();
    ram_fresh_entry(rams, ram, index);
    ram_flip(ram, index, 2);
    $display("two bits flipped in entry %0d of %s in cycle %0d", index, ram, cycle_count);
    wait_double_error(ded, value);
  end else begin
    // Deep queues, so that a fresh link entry is read from the RAM when its cell becomes the
    // head. An entry rewritten before it was read lost its error, and the error is planted again.
    enter_fault_phase();
    keep_backlog(0, group == "voq_link");
    for (int attempt = 0; attempt < 8; attempt++) begin
      ram_fresh_entry(rams, ram, index);
      ram_flip(ram, index, 2);
      ram_snapshot(ram, copy);
      $display("two bits flipped in entry %0d of %s in cycle %0d", index, ram, cycle_count);
      value = 0;
      for (int waited = 0; waited < 4000 && value == 0; waited += 64) begin
        wait_cycles(64);
        read_counter(0, ded, value);
        if (value == 0 && ram_changed(ram, copy) != 0) break;
      end
      if (value != 0) break;
    end
    keep_backlog(0, 0);
  end
  reasm_checked[0] = 0;
  check_count("node 0", $sformatf("counter %0d of double errors", ded), value, 1);
  check_irq_cause(0, lbs_reg_pkg::LBS_IRQ_ECC_FATAL, "ECC_FATAL");
  foreach (ecc_counters[n]) begin
    longint unsigned other;
    if (ecc_counters[n] == ded) continue;
    read_counter(0, ecc_counters[n], other);
    check_count("node 0", $sformatf("ECC counter %0d", ecc_counters[n]), other, 0);
  end
  traffic_for(recovery_cycles);
  quiesce_leaky(40_000);
  check_leak_account();

  // Recovery by a datapath reset, then a clean account
  entries = fabmon.service_entries[0];
  pause_input(0);
  pulse_reset(0, 40);
  if (REAL_NODES == N) refence_cleared(0, peers);
  wait_rejoin(0, entries, 40_000 + CFG.voq_cells, took);
  traffic[0].enabled = 1;
  traffic_for(recovery_cycles);
  quiesce(40_000);
  new_account();
  fabmon.allow_loss = 0;
  scoreboard.allow_loss = 0;
  lossy = 0;
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
  reasm_checked[0] = 1;
  resume_exact();
  traffic_for(traffic_cycles / 2);
endtask

task automatic ram_error();
  string group;
  int unsigned flips;
  if (!$value$plusargs("ram=%s", group)) group = "voq_link";
  if (!$value$plusargs("flips=%d", flips)) flips = 2;
  if (flips == 1) ram_single_all(group);
  else ram_double(group);
endtask

task automatic quiesce_leaky(int unsigned limit);
  count_leaks = 1;
  quiesce(limit);
  count_leaks = 0;
endtask

// Every packet missing at the outputs is counted by a loss counter, the named cause of a lost
// pointer among them
task automatic check_leak_account();
  longint missing;
  longint counted;
  int unsigned losses[$] = '{
      lbs_reg_pkg::LBS_CNT_LOST_PKTS,
      lbs_reg_pkg::LBS_CNT_PURGED,
      lbs_reg_pkg::LBS_CNT_OVERFLOW_DROP,
      lbs_reg_pkg::LBS_CNT_ABORTED
  };
`ifdef LBS_TB_RAM_LOSS
  losses.push_back(lbs_reg_pkg::`LBS_TB_RAM_LOSS);
`endif
  if (REAL_NODES != N) begin
    $display("leak account: only node 0 keeps counters, so the account is not closed here");
    return;
  end
  counted = 0;
  for (int i = 0; i < REAL_NODES; i++) begin
    foreach (losses[n]) begin
      longint unsigned value;
      read_counter(i, losses[n], value);
      counted += value;
    end
  end
  missing = scoreboard.lost_packets + scoreboard.error_packets + scoreboard.outstanding();
  if (missing != counted) begin
    lbs_tb_log::fail("leak_account", $sformatf(
                     "%0d packets missing at the outputs after the error, the loss counters account for %0d",
                     missing,
                     counted
                     ));
  end
  $display("leak account: %0d packets missing, %0d counted", missing, counted);
endtask
