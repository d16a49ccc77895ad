// Requirement targets measured at node 0, the lbs_top among stand-ins

localparam real EFFICIENCY_TARGET = 0.95;
localparam int unsigned EFFICIENCY_MIN_CELLS = 1000;

// Payload use at node 0's transmit port
longint efficiency_cells[2] = '{0, 0};
longint efficiency_bytes[2] = '{0, 0};
bit efficiency_counting = 0;

// Node 0's own cells are counted while its input is backlogged. Forwarded cells were packed by
// the stand-ins, so they are reported but not held to the target.
always @(posedge clk) begin
  if (efficiency_counting && rst_n && tx_valid[0] === 1'b1 && !$isunknown(tx_data[0])) begin
    lbs_tb_hdr_t hdr;
    bit intact;
    int stage;
    hdr = lbs_tb_header(tx_data[0]);
    intact = hdr.crc == lbs_tb_crc::of_cell(tx_data[0]);
    stage = cycle_count[0];
    if (hdr.is_data && intact && (stage == 1 || hdr.src == 0)) begin
      efficiency_cells[stage]++;
      efficiency_bytes[stage] += hdr.valid_bytes;
    end
  end
end

function automatic real payload_share(int stage);
  if (efficiency_cells[stage] == 0) return 0.0;
  return real'(efficiency_bytes[stage]) / real'(efficiency_cells[stage] * LBS_PAYLOAD_BYTES);
endfunction

// Every queue of node 0 stays backlogged. By default the flush timeout is off while the traffic
// runs, so a cell closes full or at its fourth end, and the cells flushed in the drain are not
// counted. With +flush_timeout the node runs with that timeout for half of the traffic cycles,
// and its partial cells closed by the timeout count like any other.
int unsigned efficiency_flush = 0;

task automatic efficiency_run();
  real launched_share;
  void'($value$plusargs("flush_timeout=%d", efficiency_flush));
  foreach (traffic[0].backlogged[k]) begin
    traffic[0].backlogged[k] = 1;
    model.backlogged_pair[k] = 1;
  end
  while (!traffic[0].enabled) @(posedge clk);
  efficiency_counting = 1;
  if (efficiency_flush != 0) begin
    // A timeout closes a cell at a time that only the spec's window bounds, so the model does
    // not follow the cells until the buffers have drained
    model.exact = 0;
    apb[0].write(lbs_reg_pkg::LBS_REG_FLUSH_TIMEOUT, efficiency_flush);
    wait_cycles(traffic_cycles / 2);
  end else begin
    while (traffic[0].enabled) @(posedge clk);
  end
  efficiency_counting = 0;
  if (efficiency_flush != 0) restart_after_flushes();
  launched_share = 100.0 * payload_share(0);
  $display("efficiency: node 0 launched %0d cells carrying %0d packet bytes, %.2f%% of the payload",
           efficiency_cells[0], efficiency_bytes[0], launched_share);
  $display("efficiency: node 0 forwarded %0d cells of the stand-ins at %.2f%% (not held)",
           efficiency_cells[1], 100.0 * payload_share(1));
  if (efficiency_cells[0] < EFFICIENCY_MIN_CELLS) begin
    lbs_tb_log::fail(
        "efficiency_sample", $sformatf(
        "only %0d cells launched, at least %0d needed", efficiency_cells[0], EFFICIENCY_MIN_CELLS));
  end else if (launched_share < 100.0 * EFFICIENCY_TARGET) begin
    lbs_tb_log::fail("efficiency", $sformatf(
                     "%.2f%% of the payload bytes carry packet data, the target is %.0f%%",
                     launched_share,
                     100.0 * EFFICIENCY_TARGET
                     ));
  end
endtask

// A stand-in peer falls silent on a quiet fabric. Node 0 must hold it down from the end of
// receive slot g + 2N + 1 (g its last good cell) and never send toward it again, which the
// fabric monitor checks to the end of the test, also while node 0 has cells queued for it.
int unsigned silent_peer = 5;
int unsigned silent_traffic_cycles = 2000;
int unsigned silent_watch_cycles = 2000;

// Reads PEER_DOWN back to back until the silent peer shows; a read begun at the deadline or
// later must already show it
task automatic poll_peer_down(longint deadline);
  longint last_good_cycle;
  last_good_cycle = deadline - 2 * (2 * N + 2);
  forever begin
    logic [31:0] down;
    longint started;
    started = longint'(cycle_count);
    apb[0].read(lbs_reg_pkg::LBS_REG_PEER_DOWN, down);
    if (down[silent_peer]) begin
      $display("silent peer: PEER_DOWN first read set at g + %0d slots (read begun in cycle %0d)",
               (started - last_good_cycle) / 2, started);
      return;
    end
    if (started >= deadline) begin
      lbs_tb_log::fail("silent_register", $sformatf(
                       "PEER_DOWN bit %0d clear in a read begun in cycle %0d, deadline %0d",
                       silent_peer,
                       started,
                       deadline
                       ));
      return;
    end
  end
endtask

// Node 0 shows the silent peer alone as down, counted once, with its interrupt
task automatic check_down_registers();
  longint unsigned down_count;
  logic [31:0] down;
  logic [31:0] causes;
  apb[0].read(lbs_reg_pkg::LBS_REG_PEER_DOWN, down);
  if (down != 32'(1) << silent_peer) begin
    lbs_tb_log::fail("silent_register", $sformatf(
                     "PEER_DOWN %h, expected only bit %0d", down, silent_peer));
  end
  read_counter(0, lbs_reg_pkg::LBS_CNT_PEER_DOWN, down_count);
  check_count("node 0", "PEER_DOWN", down_count, 1);
  apb[0].read(lbs_reg_pkg::LBS_REG_IRQ_STATUS, causes);
  if (!causes[lbs_reg_pkg::LBS_IRQ_PEER_DOWN] || irq[0] !== 1'b1) begin
    lbs_tb_log::fail("silent_irq", $sformatf(
                     "IRQ_STATUS %h, irq %b after the peer was declared down", causes, irq[0]));
  end
endtask

task automatic silent_peer_setup(output int unsigned listener[$]);
  void'($value$plusargs("silent=%d", silent_peer));
  void'($value$plusargs("silent_traffic=%d", silent_traffic_cycles));
  void'($value$plusargs("silent_watch=%d", silent_watch_cycles));
  if (silent_peer < REAL_NODES || silent_peer >= N) $fatal(1, "+silent must name a stand-in");
  listener.delete();
  listener.push_back(0);
  while (!traffic[0].enabled) @(posedge clk);
  wait_cycles(silent_traffic_cycles);
endtask

// The peer is held in reset from the next cycle, and no link to or from it is expected to carry
// anything
task automatic silence_peer();
  between_edges();
  fabric.hold_node_reset(silent_peer, 1);
  for (int i = 0; i < N; i++) begin
    fabmon.link_quiet[lbs_tb_fabric_monitor::link_key(i, silent_peer)] = 1;
    fabmon.link_quiet[lbs_tb_fabric_monitor::link_key(silent_peer, i)] = 1;
  end
  $display("node %0d silent from cycle %0d", silent_peer, cycle_count);
endtask

task automatic silent_peer_run();
  int unsigned listener[$];
  longint deadline[int];
  logic [31:0] causes;
  int unsigned held;
  silent_peer_setup(listener);

  // Quiet fabric, and every pending interrupt cleared
  quiesce(40_000);
  apb[0].write(lbs_reg_pkg::LBS_REG_IRQ_STATUS, '1);
  apb[0].read(lbs_reg_pkg::LBS_REG_IRQ_STATUS, causes);
  if (causes != 0 || irq[0] !== 1'b0) begin
    lbs_tb_log::fail("silent_irq", $sformatf(
                     "IRQ_STATUS %h, irq %b before the peer fell silent", causes, irq[0]));
  end

  // The peer goes quiet
  silence_peer();
  fabmon.expected_fence[0] = -1;
  wait_cycles(4);
  expect_declared_down(silent_peer, listener, deadline);
  fork
    poll_peer_down(deadline[0]);
    report_declared_down(silent_peer, listener, deadline);
  join
  fabmon.expected_fence[0] = longint'(1) << silent_peer;
  check_down_registers();
  expected_totals[lbs_reg_pkg::LBS_CNT_PEER_DOWN] = 1;

  // Node 0 alone takes traffic again, some of it for the down peer. Those cells must wait in
  // their queue, and matches through the down peer as intermediate are masked. The stand-ins
  // stay idle because they do not fence and would lose cells through the silent peer.
  enter_fault_phase();
  live[silent_peer]  = 0;
  traffic[0].enabled = 1;
  wait_cycles(silent_watch_cycles);
  held = model.stream(0, silent_peer, 0).waiting.size();
  $display("silent peer: %0d cells for it held at node 0, %0d words sent toward down peers", held,
           fabmon.sent_after_down);
  if (held == 0) lbs_tb_log::fail("silent_held", "no cell for the silent peer was queued");

  // Software drops the held cells, and the model forgets the ones it could not follow
  quiesce(40_000, int'(silent_peer));
  held = model.stream(0, silent_peer, 0).waiting.size();
  expected_totals[lbs_reg_pkg::LBS_CNT_FLUSHED] = held;
  $display("silent peer: %0d cells and %0d packets toward it flushed", held, scoreboard.forget(
           0, silent_peer));
  void'(model.resync());
  if (traffic_stop_slot != 0) begin
    lbs_tb_log::fail("silent_scenario", "the traffic phase ended before the scenario did");
  end
endtask

// Every packet of the timeout phase is delivered, then traffic goes on in a new account with the
// timeout off and the model predicting every cell again
task automatic restart_after_flushes();
  int unsigned waited;
  foreach (traffic[i]) traffic[i].enabled = 0;
  foreach (driver[i]) while (driver[i].busy) @(posedge clk);
  model.close_open_cells();
  close_partial_cells();
  waited = 0;
  while (scoreboard.outstanding() != 0 || fabmon.flights.size() != 0) begin
    @(posedge clk);
    if (++waited > 40_000) begin
      lbs_tb_log::fail("drain", $sformatf(
                       "%0d packets outstanding %0d cycles after the timeout phase%s",
                       scoreboard.outstanding(),
                       waited,
                       scoreboard.outstanding_flows()
                       ));
      break;
    end
  end
  write_all(lbs_reg_pkg::LBS_REG_FLUSH_TIMEOUT, 0);
  foreach (traffic[i]) traffic[i].forget_open_cells();

  // The model did not cut the cells that the timeout closed, so node 0's flows go on from the
  // sequence numbers they carried last
  foreach (model.streams[k]) begin
    if ((k >> 8) < REAL_NODES && fabmon.last_seq.exists(k)) begin
      model.streams[k].cells = fabmon.last_seq[k] + 1;
    end
  end
  new_account();
  resume_exact();
  if (traffic_stop_slot != 0) begin
    lbs_tb_log::fail("efficiency_scenario", "the traffic phase ended before the scenario did");
  end
endtask

// Pairs whose every entry goes to or through the dead peer, as src * 32 + dst. Their cells wait
// in their queues for a new schedule, so the test stops offering them packets and writes off
// those already taken. Node 0's account must stay exact, so none of them may touch node 0.
function automatic void stuck_pairs(int unsigned dead, ref int unsigned stuck[$]);
  longint start;
  start = timebase.frame_start(timebase.frame_of(timebase.slot_of_cycle(longint'(cycle_count))));
  stuck.delete();
  for (int i = 0; i < N; i++) begin
    for (int k = 0; k < N; k++) begin
      bit served;
      if (i == dead || k == dead || schedule.psi[i][k] == 0) continue;
      served = 0;
      for (int p = 0; p < schedule.frame_len; p++) begin
        if (schedule.valid(
                i, p
            ) && schedule.out(
                i, p
            ) == k && timebase.intermediate(
                start + p
            ) != dead)
          served = 1;
      end
      if (served) continue;
      if (i < REAL_NODES || k < REAL_NODES) begin
        $fatal(1, "+silent=%0d leaves pair %0d->%0d with no entry, so pick another peer", dead, i,
               k);
      end
      stuck.push_back(i * 32 + k);
    end
  end
endfunction

// A stand-in dies while every input sends at full load, and node 0 must hold it down by the end
// of receive slot g + 2N + 1 and send nothing toward it from then on, while its own queue for the
// dead node keeps filling. Cells through the dead node are lost until the stand-ins mask it too,
// a little after node 0's deadline, as their fences would. The load goes on long enough for every
// flow to show its gap, so the final account holds node 0 to the reference reassembly.
task automatic busy_peer_run();
  int unsigned listener[$];
  int unsigned stuck[$];
  longint deadline[int];
  longint unsigned flushed;
  int unsigned waited;
  silent_peer_setup(listener);
  enter_fault_phase();

  // Nothing would count the packets that die with the node, so its own ones are delivered first.
  // The stand-ins pause while their open cells are flushed, and the others no longer offer
  // packets toward it.
  for (int i = REAL_NODES; i < N; i++) traffic[i].enabled = 0;
  for (int i = REAL_NODES; i < N; i++) while (driver[i].busy) @(posedge clk);
  wait_cycles(8);
  for (int i = REAL_NODES; i < N; i++) begin
    model.close_open_cells_of(i);
    traffic[i].forget_open_cells();
    traffic[i].dst_enabled[silent_peer] = 0;
  end
  @(posedge clk);
  flush_request <= 1'b1;
  @(posedge clk);
  flush_request <= 1'b0;
  for (int i = REAL_NODES; i < N; i++) traffic[i].enabled = i != silent_peer;
  waited = 0;
  while (scoreboard.outstanding_of(
      silent_peer, -1
  ) != 0) begin
    wait_cycles(16);
    waited += 16;
    if (waited > 20_000) $fatal(1, "packets of node %0d not delivered", silent_peer);
  end

  silence_peer();
  live[silent_peer] = 0;
  wait_cycles(6);
  expect_declared_down(silent_peer, listener, deadline);
  fork
    poll_peer_down(deadline[0]);
    report_declared_down(silent_peer, listener, deadline);
  join
  check_down_registers();
  for (int i = 0; i < N; i++) model.peer_down[i*32+silent_peer] = 1;
  stand_ins_down[silent_peer] = 1;
  ->stand_ins_masked;
  stuck_pairs(silent_peer, stuck);
  foreach (stuck[n]) traffic[stuck[n]/32].dst_enabled[stuck[n]%32] = 0;

  // Full load goes on, and node 0 keeps the cells for the dead peer
  wait_cycles(silent_watch_cycles);
  $display("busy peer: %0d words sent toward down peers", fabmon.sent_after_down);
  quiesce(40_000, int'(silent_peer));
  read_counter(0, lbs_reg_pkg::LBS_CNT_FLUSHED, flushed);
  if (flushed == 0) lbs_tb_log::fail("silent_held", "no cell for the dead peer was queued");
  $display("busy peer: %0d packets toward it written off, %0d cells flushed at node 0",
           scoreboard.forget(-1, int'(silent_peer)), flushed);
  foreach (stuck[n]) begin
    $display("busy peer: pair %0d->%0d has no entry left, %0d packets written off", stuck[n] / 32,
             stuck[n] % 32, scoreboard.forget(stuck[n] / 32, stuck[n] % 32));
  end

  // The losses at node 0, and clean traffic with the dead peer masked everywhere
  fault_expectations();
  expected_totals[lbs_reg_pkg::LBS_CNT_FLUSHED] = flushed;
  expected_totals[lbs_reg_pkg::LBS_CNT_PEER_DOWN] = 1;
  expected_totals[lbs_reg_pkg::LBS_CNT_LOCK_LOST] = 0;
  expected_totals[lbs_reg_pkg::LBS_CNT_MISALIGN] = 0;
  expected_totals[lbs_reg_pkg::LBS_CNT_DRIFT] = 0;
  expected_totals[lbs_reg_pkg::LBS_CNT_MID_FENCED_DROP] = fabmon.lost_on_path(0, silent_peer);
  fabmon.expected_fence[0] = longint'(1) << silent_peer;
  fabmon.allow_loss = 0;
  scoreboard.allow_loss = 0;
  lossy = 0;
  resume_exact();
  traffic[0].dst_enabled[silent_peer] = 0;
  // The dead peer's entries leave every pair short of Psi, so the delay bound no longer applies
  fabmon.target_cycles = 0;
  fabmon.delay_note = "a masked peer";
  wait_cycles(silent_watch_cycles);
  if (traffic_stop_slot != 0) begin
    lbs_tb_log::fail("silent_scenario", "the traffic phase ended before the scenario did");
  end
endtask

// Every queue of node 0 is backlogged, and each pair with a nonzero Psi is checked. A queue
// takes a while to fill behind the others, so its backlog counts from the first cycle at which
// it holds the traffic generator's limit of cells, and its frames are checked from the next
// whole one. A queue that runs dry after that fails on its own, because the frame would then not
// be a backlogged one.
task automatic settled_backlog_run();
  lbs_tb_stream queue[N];
  longint settled_slot[N];
  int fewest[N];
  longint stop_slot;
  foreach (queue[k]) begin
    traffic[0].backlogged[k] = 1;
    model.backlogged_pair[k] = 1;
    queue[k] = model.stream(0, k, 0);
    settled_slot[k] = -1;
    fewest[k] = -1;
  end
  while (!traffic[0].enabled) @(posedge clk);
  while (traffic[0].enabled) begin
    @(posedge clk);
    foreach (queue[k]) begin
      int waiting;
      waiting = queue[k].waiting.size();
      if (settled_slot[k] < 0 && waiting >= int'(traffic[0].backlog_limit)) begin
        settled_slot[k] = timebase.slot_of_cycle(longint'(cycle_count));
        fewest[k] = waiting;
      end else if (settled_slot[k] >= 0 && waiting < fewest[k]) fewest[k] = waiting;
    end
  end
  stop_slot = timebase.slot_of_cycle(longint'(cycle_count));

  // The last frame's cells launch up to L + N - 1 slots after their match slots
  wait_cycles(2 * (LBS_L_SLOTS + N));
  foreach (queue[k]) begin
    if (schedule.psi[0][k] != 0) check_backlogged_frames(k, settled_slot[k], fewest[k], stop_slot);
  end
endtask

task automatic check_backlogged_frames(int unsigned k, longint settled_slot, int fewest,
                                       longint stop_slot);
  int unsigned psi;
  int unsigned frames;
  psi = schedule.psi[0][k];
  if (settled_slot < 0) begin
    lbs_tb_log::fail("backlog_lost", $sformatf("queue 0->%0d never filled", k));
    return;
  end
  if (fewest == 0) lbs_tb_log::fail("backlog_lost", $sformatf("queue 0->%0d ran empty", k));
  frames = 0;
  for (
      longint frame = timebase.frame_of(settled_slot) + 1;
      frame < timebase.frame_of(stop_slot);
      frame++
  ) begin
    longint served;
    served = fabmon.served_in_frame(0, k, frame);
    frames++;
    if (served != psi) begin
      lbs_tb_log::fail("backlog_service", $sformatf(
                       "frame %0d served 0->%0d %0d times, Psi is %0d", frame, k, served, psi));
    end
  end
  if (frames < 10) begin
    lbs_tb_log::fail("backlog_service", $sformatf("0->%0d: only %0d frames", k, frames));
  end
  $display(
      "backlogged pair 0->%0d: full from slot %0d, at least %0d cells waiting, %0d whole frames checked at Psi = %0d",
      k, settled_slot, fewest, frames, psi);
endtask

initial begin
  wait (objects_ready);
  case (test_name)
    "efficiency": efficiency_run();
    "silent_peer": silent_peer_run();
    "busy_peer": busy_peer_run();
    "settled_backlog": settled_backlog_run();
    default: ;
  endcase
end
