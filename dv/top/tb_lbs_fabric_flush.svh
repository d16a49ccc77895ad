// Back-to-back flushes on busy transmitters, with every output's cells and the account checked

// ---------------------------------------------------------------------------------------------
// Cells at the outputs against the model

// From the cycle given, every second-stage data cell must carry the sequence number of the cell
// that the model formed from its bytes. A flow skip taken twice, late or on the wrong flow shows
// as a cell whose number names other bytes. The model drops the cells it launched while it was
// exact, so the check starts once those have reached their outputs.
longint outputs_checked_from = -1;
bit outputs_checked = 0;
longint output_index[int];
longint output_cells_checked = 0;

// The lowest cell index the model still lists for a flow; the cells below it were launched
// while the model was exact, and have left the lists
function automatic longint lowest_listed(int flow);
  longint lowest;
  lowest = -1;
  foreach (model.streams[flow].waiting[n]) begin
    if (lowest < 0 || model.streams[flow].waiting[n].index < lowest)
      lowest = model.streams[flow].waiting[n].index;
  end
  foreach (model.streams[flow].launched[n]) begin
    if (lowest < 0 || model.streams[flow].launched[n].index < lowest)
      lowest = model.streams[flow].launched[n].index;
  end
  return lowest;
endfunction

function automatic void check_output_cell(int unsigned node, lbs_tb_word_t word);
  lbs_tb_hdr_t hdr;
  int flow;
  longint index;
  lbs_tb_cell item;
  hdr  = lbs_tb_header(word);
  flow = lbs_tb_model::key(hdr.src, hdr.dst, hdr.cls);
  if (!model.streams.exists(flow)) begin
    lbs_tb_log::fail("output_cell", $sformatf(
                     "node %0d forwards a cell of flow %0d->%0d class %0d that carried no bytes",
                     node,
                     hdr.src,
                     hdr.dst,
                     hdr.cls
                     ));
    return;
  end
  index = lbs_tb_unwrap(hdr.seq, LBS_SEQ_W,
                        output_index.exists(flow) ? output_index[flow] : lowest_listed(flow));
  output_index[flow] = index;
  item = model_cell(flow, index);
  if (item == null) begin
    if (index >= lowest_listed(flow)) begin
      lbs_tb_log::fail("output_cell", $sformatf(
                       "cell %0d->%0d class %0d seq %0d names no cell the model formed",
                       hdr.src,
                       hdr.dst,
                       hdr.cls,
                       hdr.seq
                       ));
    end
    return;
  end
  model.check_cell_bytes(model.streams[flow], item, hdr, word);
  output_cells_checked++;
endfunction

always @(posedge clk) begin
  if (objects_ready && rst_n && outputs_checked && longint'(cycle_count) >= outputs_checked_from &&
    cycle_count[0]) begin
    for (int i = 0; i < REAL_NODES; i++) begin
      if (tx_valid[i] === 1'b1 && tx_data[i][0]) check_output_cell(i, tx_data[i]);
    end
  end
end

// ---------------------------------------------------------------------------------------------
// Packet account

// Packets of one input that lost bytes: with the end in a removed cell, and with the end in a
// launched cell after bytes of them were removed. A packet that lost its head to one flush and
// its end to a later one, with a middle cell launched between them, is among the first.
function automatic void lost_packets_of(int unsigned node, output longint end_removed,
                                        output longint end_kept, output longint split,
                                        ref longint kept_to[int]);
  bit launched[int][longint];
  foreach (fabmon.launches[n]) launched[fabmon.launches[n].flow][fabmon.launches[n].seq] = 1;
  end_removed = 0;
  end_kept = 0;
  split = 0;
  foreach (model.streams[flow]) begin
    lbs_tb_stream s;
    lbs_tb_cell cells[$];
    longint first_listed;
    int next_start;
    if ((flow >> 8) != node) continue;
    s = model.streams[flow];
    foreach (s.waiting[n]) cells.push_back(s.waiting[n]);
    foreach (s.launched[n]) cells.push_back(s.launched[n]);
    cells.sort() with (item.index);
    if (cells.size() == 0) continue;
    first_listed = cells[0].start;
    next_start   = 0;
    foreach (s.ends[e]) begin
      longint first;
      longint last;
      bit removed;
      bit sent_after;
      bit head_removed;
      bit end_lost;
      last = s.ends[e];
      if (last < first_listed) continue;

      // The packet starts at the latest start at or before its end
      first = first_listed;
      while (next_start < s.starts.size() && s.starts[next_start] <= last) begin
        first = s.starts[next_start];
        next_start++;
      end
      if (first < first_listed) first = first_listed;
      removed = 0;
      sent_after = 0;
      head_removed = 0;
      end_lost = 0;
      foreach (cells[c]) begin
        bit gone;
        if (cells[c].start + cells[c].length <= first || cells[c].start > last) continue;
        gone = !(launched.exists(flow) && launched[flow].exists(cells[c].index));
        if (cells[c].start <= first && first < cells[c].start + cells[c].length)
          head_removed = gone;
        if (cells[c].start <= last && last < cells[c].start + cells[c].length) end_lost = gone;
        if (gone) removed = 1;
        else if (removed) sent_after = 1;
      end
      if (end_lost) end_removed++;
      else if (removed) begin
        end_kept++;
        lbs_tb_scoreboard::bump(kept_to, (flow >> 3) & 31, 1);
      end
      if (end_lost && head_removed && sent_after) split++;
    end
  end
endfunction

// Terms of the account with the flushed packets taken at the input
int unsigned flush_account_terms[$] = '{
    lbs_reg_pkg::LBS_CNT_PKT_SENT,
    lbs_reg_pkg::LBS_CNT_ABORTED,
    lbs_reg_pkg::LBS_CNT_PURGED,
    lbs_reg_pkg::LBS_CNT_OVERFLOW_DROP,
    lbs_reg_pkg::LBS_CNT_EGRESS_LOST,
    lbs_reg_pkg::LBS_CNT_FLUSHED_PKTS
};

// Every packet taken is delivered or counted once: the flushed ones in FLUSHED_PKTS at their
// input, those that kept their end in PURGED at their output. Among behavioral peers only the
// inputs and outputs of lbs_top keep counters, so the account over all nodes is closed only when
// every node is one.
task automatic check_flush_packets();
  longint kept_to[int];
  longint removed_total;
  longint kept_total;
  longint split_total;
  longint flushed_pkts;
  longint purged;
  longint lost_pkts;
  longint accepted;
  longint out;
  removed_total = 0;
  kept_total = 0;
  split_total = 0;
  flushed_pkts = 0;
  purged = 0;
  lost_pkts = 0;
  accepted = 0;
  out = 0;
  for (int i = 0; i < REAL_NODES; i++) begin
    longint end_removed;
    longint end_kept;
    longint split;
    lost_packets_of(i, end_removed, end_kept, split, kept_to);
    removed_total += end_removed;
    kept_total += end_kept;
    split_total += split;
  end
  for (int i = 0; i < REAL_NODES; i++) begin
    longint unsigned value;
    read_counter(i, lbs_reg_pkg::LBS_CNT_FLUSHED_PKTS, value);
    flushed_pkts += value;
    read_counter(i, lbs_reg_pkg::LBS_CNT_PURGED, value);
    purged += value;
    check_count($sformatf("node %0d", i), "PURGED", value, lbs_tb_scoreboard::get(kept_to, i));
    read_counter(i, lbs_reg_pkg::LBS_CNT_LOST_PKTS, value);
    lost_pkts += value;
    read_counter(i, lbs_reg_pkg::LBS_CNT_PKT_ACCEPTED, value);
    accepted += value;
    foreach (flush_account_terms[n]) begin
      read_counter(i, flush_account_terms[n], value);
      out += value;
    end
  end
  $display(
      "flush account: %0d packets lost their end to a flush (%0d of them split by two flushes), %0d kept it; FLUSHED_PKTS %0d, PURGED %0d, LOST_PKTS %0d",
      removed_total, split_total, kept_total, flushed_pkts, purged, lost_pkts);
  check_count("all nodes", "FLUSHED_PKTS", flushed_pkts, removed_total);
  check_count("all nodes", "packets missing at the outputs",
              scoreboard.lost_packets + scoreboard.error_packets + scoreboard.outstanding(),
              removed_total + kept_total);
  if (REAL_NODES == N) begin
    check_count("all nodes", "PKT_ACCEPTED against PKT_SENT, the losses and FLUSHED_PKTS", out,
                accepted);
  end
  if (split_total == 0) $display("flush account: no packet was split by two flushes");
endtask

// ---------------------------------------------------------------------------------------------
// Flush commands spaced by the gap between two flushes, G = 2C + 8 cycles, so that each is served
// as a flush of its own as soon as the previous one allows

task automatic flush_commands_spaced(int unsigned node, int unsigned destinations[$]);
  foreach (destinations[n]) begin
    int unsigned one[$];
    longint start;
    start = longint'(cycle_count);
    one.push_back(destinations[n]);
    flush_commands(node, one);
    while (longint'(cycle_count) < start + 2 * CFG.classes + 8) @(posedge clk);
  end
endtask

// One short packet in every flow of every lbs_top once the flushes are over, so that each flow's
// last gap reaches its output and every packet it lost is counted there
lbs_tb_rand closing_rng;

task automatic close_every_flow();
  foreach (traffic[i]) traffic[i].enabled = 0;
  foreach (driver[i]) while (!driver[i].idle_now()) @(posedge clk);
  if (closing_rng == null) closing_rng = new(longint'(cycle_count));
  fork
    begin
      for (int i = 0; i < REAL_NODES; i++) begin
        automatic int unsigned node = i;
        fork
          begin
            for (int k = 0; k < N; k++) begin
              if (schedule.psi[node][k] == 0) continue;
              for (int c = 0; c < CFG.classes; c++) begin
                lbs_tb_packet packet;
                packet = new();
                packet.src = node;
                packet.dst = k;
                packet.cls = c;
                packet.fill_random(closing_rng, 64);
                driver[node].send(packet);
              end
            end
          end
        join_none
      end
      wait fork;
    end
  join
endtask

// Every lbs_top keeps all its queues backlogged in every class, so that its transmitter launches
// a cell at every entry of its schedule. Behavioral peers keep their usual traffic in class 0. One node then gets 32 VOQ_FLUSH writes in consecutive
// register accesses, cycling over the destinations, and 32 more spaced so that each is a flush
// of its own, and finally every node gets such a burst at once.
task automatic flush_busy();
  int unsigned many[$];
  for (int i = REAL_NODES; i < N; i++) begin
    traffic[i].class_set.delete();
    traffic[i].class_set.push_back(0);
  end
  traffic_for(traffic_cycles / 4);
  enter_fault_phase();
  outputs_checked = 1;
  outputs_checked_from = longint'(cycle_count) + 2 * (2 * N + LBS_L_SLOTS + 8);
  for (int i = 0; i < REAL_NODES; i++) keep_backlog(i, 1);
  traffic_for(traffic_cycles / 8);
  for (int n = 0; n < 32; n++) many.push_back((victim + 1 + n) % N);
  flush_commands(victim, many);
  traffic_for(traffic_cycles / 8);
  flush_commands_spaced(victim, many);
  traffic_for(traffic_cycles / 8);
  fork
    begin
      for (int i = 0; i < REAL_NODES; i++) begin
        automatic int unsigned node = i;
        fork
          flush_commands_spaced(node, many);
        join_none
      end
      wait fork;
    end
  join
  for (int i = 0; i < REAL_NODES; i++) keep_backlog(i, 0);
  traffic_for(recovery_cycles);
  close_every_flow();
  quiesce(40_000);
  outputs_checked = 0;
  $display("%0d second-stage cells checked against the model's cells", output_cells_checked);
  if (output_cells_checked == 0) lbs_tb_log::fail("output_cell", "no cell was checked");
  check_flushes_took_effect();
  check_flush_account(0);
  check_flush_packets();
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;

  // The selectors' class state moved on while the model was not exact, so the clean traffic that
  // follows uses one class, whose service does not depend on it
  foreach (traffic[i]) begin
    traffic[i].class_set.delete();
    traffic[i].class_set.push_back(0);
    foreach (traffic[i].next_length[k]) traffic[i].next_length[k] = 0;
  end
  resume_exact();
  traffic_for(traffic_cycles / 2);
  fault_expectations();
  expected_totals[lbs_reg_pkg::LBS_CNT_PEER_DOWN] = 0;
  expected_totals[lbs_reg_pkg::LBS_CNT_TX_FENCED_DROP] = 0;
  expected_totals[lbs_reg_pkg::LBS_CNT_LOCK_LOST] = 0;
  expected_totals[lbs_reg_pkg::LBS_CNT_MISALIGN] = 0;
endtask
