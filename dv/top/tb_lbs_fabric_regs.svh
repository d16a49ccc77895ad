// Register programming and the end-of-test account, for lbs_top

function automatic logic [31:0] cnt_addr(int unsigned index);
  return lbs_reg_pkg::LBS_CNT_BASE + 16'(4 * index);
endfunction

// Everything the tests rely on is written, so no register keeps its reset value by accident
task automatic configure_node(int unsigned node, lbs_tb_bvn_table bvn_table = null,
                              int unsigned bvn_epoch = 0);
  logic [31:0] build;
  logic [31:0] ctrl;
  int unsigned reserve;

  apb[node].read(lbs_reg_pkg::LBS_REG_BUILD, build);
  if (build[lbs_reg_pkg::LBS_BUILD_NODES_LSB+:lbs_reg_pkg::LBS_BUILD_NODES_W] != N) begin
    lbs_tb_log::fail("build", $sformatf("node %0d: BUILD says %0d nodes", node, build[5:0]));
  end
  apb[node].write(lbs_reg_pkg::LBS_REG_NODE_ID, node << lbs_reg_pkg::LBS_NODE_ID_ID_LSB);
  apb[node].write(lbs_reg_pkg::LBS_REG_LAMBDA, fabric.lambda << lbs_reg_pkg::LBS_LAMBDA_SLOTS_LSB);
  apb[node].write(lbs_reg_pkg::LBS_REG_COLD_FRAME,
                  (schedule.frame_len << lbs_reg_pkg::LBS_COLD_FRAME_LEN_LSB) |
                  (0 << lbs_reg_pkg::LBS_COLD_FRAME_EPOCH_LSB));

  // Admission: thresholds out of the way unless a test sets them
  for (int c = 0; c < 8; c++) begin
    apb[node].write(lbs_reg_pkg::LBS_REG_THRESH0 + 16'(4 * c), queue_threshold);
  end
  reserve = (CFG.max_packet + LBS_PAYLOAD_BYTES - 1) / LBS_PAYLOAD_BYTES + 1;
  apb[node].write(lbs_reg_pkg::LBS_REG_RESERVE, reserve);
  apb[node].write(lbs_reg_pkg::LBS_REG_MAX_PKT, CFG.max_packet);

  // The model cannot know when a flush closes a cell, so flushes wait for the drain
  apb[node].write(lbs_reg_pkg::LBS_REG_FLUSH_TIMEOUT, 0);

  apb[node].write(lbs_reg_pkg::LBS_REG_CLASS_STRICT, strict_classes);
  apb[node].write(lbs_reg_pkg::LBS_REG_QUANTUM_LO, {
                  8'(quantum[3]), 8'(quantum[2]), 8'(quantum[1]), 8'(quantum[0])});
  apb[node].write(lbs_reg_pkg::LBS_REG_QUANTUM_HI, {
                  8'(quantum[7]), 8'(quantum[6]), 8'(quantum[5]), 8'(quantum[4])});

  // Schedule row into table 0, epoch 0, or this node's words of a BvN table
  if (bvn_table != null) begin
    load_bank0_bvn(node, bvn_table, bvn_epoch);
  end else if (bvn_cold != null) begin
    load_bank0_bvn(node, bvn_cold, initial_epoch);
  end else begin
    for (int p = 0; p < schedule.frame_len; p++) begin
      logic [31:0] entry;
      entry = (32'(schedule.entry[node][p][5]) << lbs_reg_pkg::LBS_TABLE_VALID_LSB) |
              (32'(schedule.entry[node][p][4:0]) << lbs_reg_pkg::LBS_TABLE_OUT_LSB);
      apb[node].write(lbs_reg_pkg::LBS_TABLE0_BASE + 16'(4 * p), entry);
    end
    apb[node].write(lbs_reg_pkg::LBS_REG_TABLE0_CFG,
                    (1 << lbs_reg_pkg::LBS_TABLE0_CFG_READY_LSB) |
                    (initial_epoch << lbs_reg_pkg::LBS_TABLE0_CFG_EPOCH_LSB));
  end

  apb[node].write(lbs_reg_pkg::LBS_REG_IRQ_ENABLE, '1);
  apb[node].write(lbs_reg_pkg::LBS_REG_COUNTER_CLEAR, 1);

  // Node 0 starts the fabric's time, unless stand-ins already keep it
  ctrl = 1 << lbs_reg_pkg::LBS_CTRL_ENABLE_LSB;
  if (node == 0 && REAL_NODES == N) ctrl |= 1 << lbs_reg_pkg::LBS_CTRL_MASTER_LSB;
  apb[node].write(lbs_reg_pkg::LBS_REG_CTRL, ctrl);
endtask

// The outer fork keeps wait fork away from the sink and traffic threads
task automatic configure_nodes();
  fork
    begin
      for (int i = 0; i < REAL_NODES; i++) begin
        automatic int unsigned node = i;
        fork
          configure_node(node);
        join_none
      end
      wait fork;
    end
  join
endtask

// Flush timeout on, so the last open cells leave; a flush comes within the timeout plus
// 2 N C + 8 cycles
task automatic close_partial_cells();
  write_all(lbs_reg_pkg::LBS_REG_FLUSH_TIMEOUT, 16);
  @(posedge clk);
  flush_request <= 1'b1;
  @(posedge clk);
  flush_request <= 1'b0;
endtask

// The same register write to every lbs_top that takes part, all at once
task automatic write_all(logic [15:0] addr, logic [31:0] data, bit expect_error = 0);
  fork
    begin
      for (int i = 0; i < REAL_NODES; i++) begin
        automatic int unsigned node = i;
        if (live[node]) begin
          fork
            apb[node].write(addr, data, expect_error);
          join_none
        end
      end
      wait fork;
    end
  join
endtask

// The account at the end of a test, from the counters and what the testbench saw on the ports
// Counters that stay at zero unless a test plants the fault behind them
int unsigned clean_counters[$] = '{
    lbs_reg_pkg::LBS_CNT_DROP_THRESH,
    lbs_reg_pkg::LBS_CNT_DROP_RESERVE,
    lbs_reg_pkg::LBS_CNT_OVERSIZE,
    lbs_reg_pkg::LBS_CNT_MALFORMED,
    lbs_reg_pkg::LBS_CNT_CBUF_SEC,
    lbs_reg_pkg::LBS_CNT_CBUF_DED,
    lbs_reg_pkg::LBS_CNT_LINK_SEC,
    lbs_reg_pkg::LBS_CNT_LINK_DED,
    lbs_reg_pkg::LBS_CNT_FREE_SEC,
    lbs_reg_pkg::LBS_CNT_FREE_DED,
    lbs_reg_pkg::LBS_CNT_LEAKED,
    lbs_reg_pkg::LBS_CNT_FLUSHED,
    lbs_reg_pkg::LBS_CNT_TABLE_MISS,
    lbs_reg_pkg::LBS_CNT_TX_FENCED_DROP,
    lbs_reg_pkg::LBS_CNT_CBUF_DED_DROP,
    lbs_reg_pkg::LBS_CNT_CRC_ERR_S1,
    lbs_reg_pkg::LBS_CNT_CRC_ERR_S2,
    lbs_reg_pkg::LBS_CNT_STAMP_ERR,
    lbs_reg_pkg::LBS_CNT_EPOCH_ERR,
    lbs_reg_pkg::LBS_CNT_DST_ERR,
    lbs_reg_pkg::LBS_CNT_PEER_DOWN,
    lbs_reg_pkg::LBS_CNT_MISALIGN,
    lbs_reg_pkg::LBS_CNT_NOT_IN_SERVICE,
    lbs_reg_pkg::LBS_CNT_CONFLICT,
    lbs_reg_pkg::LBS_CNT_MID_SEC,
    lbs_reg_pkg::LBS_CNT_MID_DED,
    lbs_reg_pkg::LBS_CNT_MID_FENCED_DROP,
    lbs_reg_pkg::LBS_CNT_STALE_DROP,
    lbs_reg_pkg::LBS_CNT_DRIFT,
    lbs_reg_pkg::LBS_CNT_LOCK_LOST,
    lbs_reg_pkg::LBS_CNT_GAP,
    lbs_reg_pkg::LBS_CNT_LOST_CELLS,
    lbs_reg_pkg::LBS_CNT_LOST_PKTS,
    lbs_reg_pkg::LBS_CNT_ABORTED,
    lbs_reg_pkg::LBS_CNT_CTX_SEC,
    lbs_reg_pkg::LBS_CNT_CTX_DED,
    lbs_reg_pkg::LBS_CNT_PURGED,
    lbs_reg_pkg::LBS_CNT_OVERFLOW_DROP,
    lbs_reg_pkg::LBS_CNT_EGRESS_SEC,
    lbs_reg_pkg::LBS_CNT_EGRESS_DED,
    lbs_reg_pkg::LBS_CNT_WRITE_REFUSED,
    lbs_reg_pkg::LBS_CNT_TABLE_REFUSED,
    lbs_reg_pkg::LBS_CNT_TABLE_SEC,
    lbs_reg_pkg::LBS_CNT_TABLE_DED,
    lbs_reg_pkg::LBS_CNT_SIG_PEER,
    lbs_reg_pkg::LBS_CNT_SIG_STOP
};

// Entries into service seen on the fabric when the counters were cleared after bring-up. With
// +service_counts=1 the end-of-test account also holds IN_SERVICE and PEER_UP to what the fabric
// showed: every entry of node j is counted at j, which then brings each of its N - 1 peers up
// again, while each other node brings j up once.
longint entries_at_clear[int];

task automatic check_service_counts(int unsigned node, logic [31:0] in_service,
                                    logic [31:0] peer_up);
  longint own;
  longint others;
  own = fabmon.service_entries[node] - entries_at_clear[node];
  others = 0;
  for (int j = 0; j < REAL_NODES; j++) begin
    if (j != node) others += fabmon.service_entries[j] - entries_at_clear[j];
  end
  check_count($sformatf("node %0d", node), "IN_SERVICE", in_service, own);
  check_count($sformatf("node %0d", node), "PEER_UP", peer_up, (N - 1) * own + others);
endtask

task automatic conservation();
  longint unsigned total_accepted;
  longint unsigned total_out;
  longint unsigned totals[int];
  bit whole_fabric;
  foreach (clean_counters[n]) totals[clean_counters[n]] = 0;
  total_accepted = 0;
  total_out = 0;
  whole_fabric = REAL_NODES == N;
  for (int i = 0; i < REAL_NODES; i++) begin
    logic [31:0] count[lbs_reg_pkg::LBS_NUM_COUNTERS];
    logic [31:0] voq_free;
    logic [31:0] egress_free;
    longint unsigned admitted;
    longint unsigned out;
    longint unsigned losses;
    string where;
    if (!live[i]) begin
      whole_fabric = 0;
      continue;
    end
    where = $sformatf("node %0d", i);
    for (int n = 0; n < lbs_reg_pkg::LBS_NUM_COUNTERS; n++) apb[i].read(cnt_addr(n), count[n]);
    apb[i].read(lbs_reg_pkg::LBS_REG_VOQ_FREE, voq_free);
    apb[i].read(lbs_reg_pkg::LBS_REG_EGRESS_FREE, egress_free);

    // Ingress: every packet on the port is counted once
    admitted = count[lbs_reg_pkg::LBS_CNT_PKT_ACCEPTED] + count[lbs_reg_pkg::LBS_CNT_DROP_THRESH] +
               count[lbs_reg_pkg::LBS_CNT_DROP_RESERVE] + count[lbs_reg_pkg::LBS_CNT_MALFORMED];
    if (admitted != ingress_mon[i].packets) begin
      lbs_tb_log::fail("conservation", $sformatf(
                       "%s: %0d packets on s_axis, counters account for %0d",
                       where,
                       ingress_mon[i].packets,
                       admitted
                       ));
    end
    if (count[lbs_reg_pkg::LBS_CNT_PKT_SENT] != egress_mon[i].packets) begin
      lbs_tb_log::fail("conservation", $sformatf(
                       "%s: %0d packets left m_axis, PKT_SENT is %0d",
                       where,
                       egress_mon[i].packets,
                       count[lbs_reg_pkg::LBS_CNT_PKT_SENT]
                       ));
    end
    losses = count[lbs_reg_pkg::LBS_CNT_ABORTED] + count[lbs_reg_pkg::LBS_CNT_LOST_PKTS] +
             count[lbs_reg_pkg::LBS_CNT_PURGED] + count[lbs_reg_pkg::LBS_CNT_OVERFLOW_DROP];
    out = count[lbs_reg_pkg::LBS_CNT_PKT_SENT] + losses;
    total_accepted += count[lbs_reg_pkg::LBS_CNT_PKT_ACCEPTED];
    total_out += out;

    // Each output on its own: every packet sent toward it left, or was lost and counted there
    if (out != scoreboard.get(scoreboard.accepted_to, i)) begin
      lbs_tb_log::fail("conservation", $sformatf(
                       "%s: %0d packets were sent toward it, %0d left or were counted lost there",
                       where,
                       scoreboard.get(
                           scoreboard.accepted_to, i
                       ),
                       out
                       ));
    end
    if (scoreboard.allow_loss && losses != scoreboard.get(scoreboard.lost_to, i)) begin
      lbs_tb_log::fail("loss_account", $sformatf(
                       "%s: %0d packets toward it are missing, its counters account for %0d",
                       where,
                       scoreboard.get(
                           scoreboard.lost_to, i
                       ),
                       losses
                       ));
    end

    // Gaps, purges and finished packets against the reference reassembly
    if (reasm_checked[i]) begin
      check_count(where, "GAP", count[lbs_reg_pkg::LBS_CNT_GAP], reasm_ref.gaps[i]);
      check_count(where, "LOST_CELLS", count[lbs_reg_pkg::LBS_CNT_LOST_CELLS],
                  reasm_ref.lost_cells[i]);
      check_count(where, "LOST_PKTS", count[lbs_reg_pkg::LBS_CNT_LOST_PKTS],
                  reasm_ref.lost_packets[i]);
      check_count(where, "PURGED", count[lbs_reg_pkg::LBS_CNT_PURGED], reasm_ref.purged[i]);
      check_count(where, "ABORTED", count[lbs_reg_pkg::LBS_CNT_ABORTED], reasm_ref.aborted[i]);
      check_count(where, "PKT_DONE (reference)", count[lbs_reg_pkg::LBS_CNT_PKT_DONE],
                  reasm_ref.done[i]);
    end

    // Cells, against what the fabric monitor saw
    check_count(where, "DATA_SENT", count[lbs_reg_pkg::LBS_CNT_DATA_SENT], fabmon.launched_by[i]);
    check_count(where, "MID_SENT", count[lbs_reg_pkg::LBS_CNT_MID_SENT], fabmon.forwarded_by[i]);
    // A word the fabric damaged fails the CRC at its receiver, and one on a cut link never
    // arrives, so neither is counted there
    if (cell_counts_checked && reasm_checked[i]) begin
      longint damaged_s1;
      longint damaged_s2;
      damaged_s1 = fabric.corrupt_done && fabric.corrupt_dst == i && fabric.corrupt_cycle % 2 == 0;
      damaged_s2 = fabric.corrupt_done && fabric.corrupt_dst == i && fabric.corrupt_cycle % 2 == 1;
      check_count(where, "DATA_S1", count[lbs_reg_pkg::LBS_CNT_DATA_S1],
                  fabmon.held_at[i] - damaged_s1 - fabric.cut_data_words[i][0]);
      check_count(where, "DATA_S2", count[lbs_reg_pkg::LBS_CNT_DATA_S2],
                  fabmon.delivered_to[i] - damaged_s2 - fabric.cut_data_words[i][1]);
    end
    check_count(where, "CELL_CLOSED", count[lbs_reg_pkg::LBS_CNT_CELL_CLOSED], model.cells_of[i]);
    check_count(where, "CELL_FLUSHED", count[lbs_reg_pkg::LBS_CNT_CELL_FLUSHED],
                model.flushed_of[i]);
    check_count(where, "PKT_DONE", count[lbs_reg_pkg::LBS_CNT_PKT_DONE],
                count[lbs_reg_pkg::LBS_CNT_PKT_SENT] + count[lbs_reg_pkg::LBS_CNT_OVERFLOW_DROP]);

    if ($test$plusargs("service_counts")) begin
      check_service_counts(i, count[lbs_reg_pkg::LBS_CNT_IN_SERVICE],
                           count[lbs_reg_pkg::LBS_CNT_PEER_UP]);
    end

    // Nothing is left behind once the traffic has drained
    check_count(where, "VOQ_FREE", voq_free, CFG.voq_cells);
    check_count(where, "EGRESS_FREE", egress_free, CFG.egress_chunks);

    // A clean run drops, loses and corrects nothing; a fault test names what it expects
    foreach (clean_counters[n]) begin
      int unsigned index;
      index = clean_counters[n];
      totals[index] += count[index];
      if (!expected_totals.exists(index) && count[index] != 0) begin
        lbs_tb_log::fail("clean_counter", $sformatf(
                         "%s: counter %0d reads %0d", where, index, count[index]));
      end
    end
    foreach (expected_node_counts[key]) begin
      if (key / 1024 == i) begin
        check_count(where, $sformatf("counter %0d", key % 1024), count[key%1024],
                    expected_node_counts[key]);
      end
    end
  end
  foreach (expected_totals[index]) begin
    if (expected_totals[index] >= 0 && totals[index] != expected_totals[index]) begin
      lbs_tb_log::fail("fault_counter", $sformatf(
                       "counter %0d totals %0d over all nodes, expected %0d",
                       index,
                       totals[index],
                       expected_totals[index]
                       ));
    end
    if (expected_totals[index] < 0) begin
      $display("counter %0d totals %0d over all nodes", index, totals[index]);
    end
  end
  if (scoreboard.allow_loss && whole_fabric) begin
    longint unsigned counted;
    counted = totals[lbs_reg_pkg::LBS_CNT_LOST_PKTS] + totals[lbs_reg_pkg::LBS_CNT_PURGED] +
              totals[lbs_reg_pkg::LBS_CNT_OVERFLOW_DROP] + totals[lbs_reg_pkg::LBS_CNT_ABORTED];
    if (counted != scoreboard.lost_packets + scoreboard.error_packets) begin
      lbs_tb_log::fail("loss_account", $sformatf(
                       "%0d packets missing at the outputs, the counters account for %0d",
                       scoreboard.lost_packets + scoreboard.error_packets,
                       counted
                       ));
    end
  end
  if (whole_fabric && total_accepted != total_out) begin
    lbs_tb_log::fail("conservation", $sformatf(
                     "%0d packets accepted, %0d sent, aborted, lost, purged or dropped at egress",
                     total_accepted,
                     total_out
                     ));
  end
  if (whole_fabric) begin
    $display("conservation: %0d packets accepted over all nodes, %0d accounted for at the outputs",
             total_accepted, total_out);
  end
endtask

function automatic void check_count(string where, string name, longint unsigned seen,
                                    longint unsigned expected);
  if (seen != expected) begin
    lbs_tb_log::fail("counter", $sformatf(
                     "%s: %s is %0d, the testbench counted %0d", where, name, seen, expected));
  end
endfunction

// Node status registers, for a test that stalls in bring-up
task automatic report_node_status();
  for (int i = 0; i < REAL_NODES; i++) begin
    logic [31:0] status;
    logic [31:0] up;
    logic [31:0] joining;
    logic [31:0] down;
    apb[i].read(lbs_reg_pkg::LBS_REG_NODE_STATUS, status);
    apb[i].read(lbs_reg_pkg::LBS_REG_PEER_UP, up);
    apb[i].read(lbs_reg_pkg::LBS_REG_PEER_JOINING, joining);
    apb[i].read(lbs_reg_pkg::LBS_REG_PEER_DOWN, down);
    $display("node %0d: NODE_STATUS %h, PEER_UP %h, PEER_JOINING %h, PEER_DOWN %h", i, status, up,
             joining, down);
  end
endtask

// After bring-up: what the nodes counted while the fabric came up, then a clean start for the
// account of the traffic
task automatic after_bringup();
  for (int i = 0; i < REAL_NODES; i++) begin
    logic [31:0] in_service;
    logic [31:0] peer_up;
    string noted;
    apb[i].read(cnt_addr(lbs_reg_pkg::LBS_CNT_IN_SERVICE), in_service);
    apb[i].read(cnt_addr(lbs_reg_pkg::LBS_CNT_PEER_UP), peer_up);
    check_count($sformatf("node %0d", i), "IN_SERVICE", in_service, 1);
    check_count($sformatf("node %0d", i), "PEER_UP", peer_up, N - 1);
    noted = "";
    foreach (clean_counters[n]) begin
      logic [31:0] value;
      apb[i].read(cnt_addr(clean_counters[n]), value);
      if (value != 0) noted = {noted, $sformatf(" counter %0d = %0d", clean_counters[n], value)};
    end
    if (noted != "") $display("node %0d counted during bring-up:%s", i, noted);
    apb[i].write(lbs_reg_pkg::LBS_REG_COUNTER_CLEAR, 1);
    entries_at_clear[i] = fabmon.service_entries[i];
  end
endtask
