  // Tests of power-on, the register map, commands and table loading

  bit pending_done;
  bit release_done;

  // Power-on, with an access and a beat waiting through the reset
  task automatic test_power_on();
    int unsigned hold;
    int unsigned skew;
    bit regs_first;
    logic [31:0] data;
    logic slverr;
    logic [31:0] value;
    longint first_beat;
    int first_packet;

    hold = rng.range(16, 40);
    skew = rng.below(3);
    regs_first = rng.below(2);
    irq_expect = 0;
    irq_expect_from = ISOLATED_AFTER;
    wait_until(ISOLATED_AFTER);
    queue_packet(node_id, rng.below(8), pick_length(6, 600));
    first_packet = 0;
    pending_done = 0;
    fork
      begin
        apb_access(0, LBS_REG_ID, 32'h0, 4'h0, data, slverr);
        pending_done = 1;
      end
    join_none
    wait_until(hold - 1);
    if (skew == 0) begin
      dp_reset_release();
      reg_reset_release();
    end else begin
      if (regs_first) reg_reset_release();
      else dp_reset_release();
      wait_cycles(skew);
      if (regs_first) dp_reset_release();
      else reg_reset_release();
    end
    $display("resets released: registers in cycle %0d, datapath in cycle %0d", reg_rise, dp_rise);
    while (!pending_done) @(posedge clk);
    $display("first access completed in cycle %0d", apb_done_cycle);
    if (apb_done_cycle < reg_rise + LIFT_MIN ||
        apb_done_cycle > reg_rise + LIFT_MAX + FIRST_READY_SLACK) begin
      fail("first_access", $sformatf(
           "access waiting through the reset completed in cycle %0d", apb_done_cycle));
    end
    if (slverr !== 1'b0 || data !== LBS_RST_ID) begin
      fail("first_access", $sformatf("ID read %h with pslverr %b", data, slverr));
    end

    // Write and read back at once
    value = rng.next();
    reg_write(LBS_REG_THRESH5, value);
    reg_check(LBS_REG_THRESH5, value, LBS_REG_MASKS[reg_index(LBS_REG_THRESH5)]);

    wait_init_done(INIT_LIMIT + 200);
    wait_until(cyc() + 2);
    if (npkts.size() == 0) fail("first_beat", "the beat offered during the reset was never taken");
    else begin
      first_beat = npkts[first_packet].first_cycle;
      $display("first ingress beat taken in cycle %0d, INIT_DONE seen in cycle %0d", first_beat,
               dp_init_seen);
      if (first_beat != dp_first_high[0] || first_beat < dp_rise + LIFT_MIN) begin
        fail("first_beat", $sformatf(
             "beat held through the reset taken in cycle %0d, tready first high in %0d",
             first_beat,
             dp_first_high[0]
             ));
      end
    end

    // Reset values
    wait_cycles(2 * flush_timeout);
    for (int n = 0; n < LBS_NUM_REGS; n++) begin
      logic [31:0] expected;
      logic [31:0] mask;
      void'(idle_value(n, 32'h0, expected, mask));
      if (LBS_REG_ADDRS[n] == LBS_REG_VOQ_FREE) begin
        reg_read(LBS_REG_VOQ_FREE, data);
        if (data > CFG.voq_cells || data + 4 < CFG.voq_cells) begin
          fail("reg_reset", $sformatf("VOQ_FREE %0d with one packet queued", data));
        end
      end else if (LBS_REG_ADDRS[n] == LBS_REG_CIOQ_STATUS) begin
        // The queued packet's cells of more than 229 bytes are long cells
        reg_read(LBS_REG_CIOQ_STATUS, data);
        if ((data & ~(32'h1ffff << LBS_CIOQ_STATUS_LONG_CELLS_LSB)) != 0 ||
            (data >> LBS_CIOQ_STATUS_LONG_CELLS_LSB) > 4) begin
          fail("reg_reset", $sformatf("CIOQ_STATUS %h with one packet queued", data));
        end
      end else begin
        reg_check(LBS_REG_ADDRS[n], expected, mask);
      end
    end
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      longint unsigned count;
      read_counter(n, count);
      if (n == LBS_CNT_PKT_ACCEPTED) begin
        if (count != 1) fail("counter", $sformatf("PKT_ACCEPTED %0d after one packet", count));
      end else if (n != LBS_CNT_CELL_CLOSED && n != LBS_CNT_CELL_FLUSHED && count != 0) begin
        fail("counter", $sformatf("counter %0d reads %0d after power-on", n, count));
      end
    end

    // Traffic
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    cold_start(1);
    run_traffic(3000);
    drain(3000, 40000);
    read_counters(1);
    account(-1, 1, 0, "power-on");
    if (!npkts[first_packet].delivered) fail("first_beat", "the held packet was not delivered");
    if (counters[1][LBS_CNT_IN_SERVICE] != 1) fail("counter", "IN_SERVICE is not 1");
  endtask

  // Register map of an idle node
  // A configuration write that starts the check of a table whose BvN frame is still 0 (its reset
  // value) is refused, with COUNT when the entry count is out of range and LENGTH otherwise
  int unsigned table_refusals;

  task automatic judge_check(int t);
    logic [31:0] table_cfg;
    logic [31:0] frame_word;
    logic [31:0] status;
    logic [31:0] causes;
    int unsigned entries;
    int unsigned expected_cause;
    table_cfg  = shadow[reg_index(t?LBS_REG_TABLE1_CFG : LBS_REG_TABLE0_CFG)];
    frame_word = shadow[reg_index(t?LBS_REG_TABLE1_BVN : LBS_REG_TABLE0_BVN)];
    if (!table_cfg[LBS_TABLE0_CFG_READY_LSB] ||
        table_cfg[LBS_TABLE0_CFG_MODE_LSB+:LBS_TABLE0_CFG_MODE_W] != 1)
      return;
    if (frame_word != 0) fail("reg_check_table", "BvN frame not at its reset value");
    entries = (table_cfg >> LBS_TABLE0_CFG_ENTRIES_LSB) & ((1 << LBS_TABLE0_CFG_ENTRIES_W) - 1);
    expected_cause = (entries == 0 || entries > CFG.bvn_entries) ? 1 : 2;
    for (int n = 0; n < 600; n++) begin
      reg_read(LBS_REG_TABLE_STATUS, status);
      if (!status[LBS_TABLE_STATUS_CHECKING_LSB+t]) break;
    end
    reg_check(LBS_REG_TABLE_STATUS, 32'h0, 32'h3 << LBS_TABLE_STATUS_READY_LSB);
    reg_read(LBS_REG_TABLE_CAUSE, causes);
    if (((causes >> (t ? LBS_TABLE_CAUSE_CAUSE1_LSB : LBS_TABLE_CAUSE_CAUSE0_LSB)) & 7) !=
        expected_cause) begin
      fail("reg_check_table", $sformatf(
           "table %0d with %0d entries and frame 0: TABLE_CAUSE %h, expected cause %0d",
           t,
           entries,
           causes,
           expected_cause
           ));
    end
    reg_check(t ? LBS_REG_TABLE1_SIG : LBS_REG_TABLE0_SIG, 32'h0);
    table_refusals++;

    // Cleared at once, so that the random enables of the interrupt register raise no irq
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TABLE_REFUSED, 32'h1 << LBS_IRQ_TABLE_REFUSED);
    reg_write(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TABLE_REFUSED);
  endtask

  task automatic test_reg_map();
    logic [31:0] data;
    logic [15:0] unmapped[$];
    table_refusals = 0;
    node_id = 0;
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    irq_expect = 0;
    irq_expect_from = cyc();
    check_idle_map("after power-on");

    // Table windows read 0
    for (int p = 0; p < CFG.max_frame; p += (p < 4 ? 1 : CFG.max_frame / 4)) begin
      reg_check(LBS_TABLE0_BASE + 16'(4 * p), 32'h0);
      reg_check(LBS_TABLE1_BASE + 16'(4 * p), 32'h0);
    end
    reg_check(LBS_TABLE0_BASE + 16'(4 * (CFG.max_frame - 1)), 32'h0);
    reg_check(LBS_TABLE1_BASE + 16'(4 * (CFG.max_frame - 1)), 32'h0);

    // The words that a check of a BvN table can read are written first, because a check of words
    // never written has no defined outcome
    for (int p = 0; p < CFG.bvn_entries; p++) begin
      reg_write(LBS_TABLE0_BASE + 16'(4 * p), 32'h0);
      reg_write(LBS_TABLE1_BASE + 16'(4 * p), 32'h0);
    end

    // RW fields and byte strobes
    for (int n = 0; n < LBS_NUM_REGS; n++) begin
      logic [15:0] addr;
      logic [31:0] value;
      addr = LBS_REG_ADDRS[n];
      if (LBS_REG_KINDS[n] != 1) continue;
      for (int round = 0; round < 4; round++) begin
        logic [3:0] strb;
        value = rng.next();
        strb  = (round < 2) ? 4'hf : 4'(rng.below(16));
        if (addr == LBS_REG_SWITCH_CFG) value[LBS_SWITCH_CFG_ARMED_LSB] = 1'b0;
        if (round == 0) value = 32'hffff_ffff & ~(addr == LBS_REG_SWITCH_CFG ? 32'h8000_0000 : 0);
        reg_write(addr, value, 0, strb);
        reg_check(addr, shadow[n]);
        if (addr == LBS_REG_TABLE0_CFG || addr == LBS_REG_TABLE1_CFG) begin
          judge_check(addr == LBS_REG_TABLE1_CFG);
        end
      end
      reg_write(addr, reset_of(n));
      reg_check(addr, reset_of(n));
    end

    // An arm while the node is not in service is refused and changes nothing
    reg_write(LBS_REG_SWITCH_CFG, (32'd3 << LBS_SWITCH_CFG_EPOCH_LSB) | 32'h10);
    reg_write(LBS_REG_SWITCH_CFG, 32'h8000_0000 | (32'd5 << LBS_SWITCH_CFG_EPOCH_LSB) | 32'h20, 1);
    reg_check(LBS_REG_SWITCH_CFG, (32'd3 << LBS_SWITCH_CFG_EPOCH_LSB) | 32'h10);
    counter_check(LBS_CNT_WRITE_REFUSED, 1, "refused arm");
    counter_check(LBS_CNT_TABLE_REFUSED, table_refusals, "checks of the configuration writes");
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_WRITE_REFUSED);
    reg_write(LBS_REG_SWITCH_CFG, 32'h0);

    // RO and WO registers
    for (int n = 0; n < LBS_NUM_REGS; n++) begin
      logic [15:0] addr;
      logic [31:0] expected;
      logic [31:0] mask;
      addr = LBS_REG_ADDRS[n];
      if (LBS_REG_KINDS[n] != 0) continue;
      reg_read(addr, expected);
      reg_write(addr, ~expected);
      mask = 32'hffff_ffff;
      if (addr == LBS_REG_NODE_STATUS) mask = ~(32'h1 << LBS_NODE_STATUS_LOCKED_LSB);
      if (addr == LBS_REG_SLOT_LO || addr == LBS_REG_SLOT_HI || addr == LBS_REG_FRAME ||
          addr == LBS_REG_POS_EPOCH) begin
        mask = 32'h0;
      end
      reg_check(addr, expected, mask);
    end
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      reg_write(counter_addr(n), 32'h1234_5678);
    end
    counter_check(LBS_CNT_PKT_ACCEPTED, 0, "write to a counter");
    counter_check(LBS_CNT_WRITE_REFUSED, 1, "write to a counter");
    reg_write(LBS_REG_VOQ_FLUSH, (node_id + 1) % N);
    reg_write(LBS_REG_FENCE_SET, 32'h0);
    reg_write(LBS_REG_FENCE_CLEAR, 32'h0);
    reg_write(LBS_REG_COUNTER_CLEAR, 32'h0);
    for (int n = 0; n < LBS_NUM_REGS; n++) begin
      if (LBS_REG_KINDS[n] == 2) reg_check(LBS_REG_ADDRS[n], 32'h0);
    end
    counter_check(LBS_CNT_FLUSHED, 0, "flush of an empty destination");
    counter_check(LBS_CNT_WRITE_REFUSED, 1, "COUNTER_CLEAR written with 0");

    // Unmapped addresses
    unmapped = '{
        16'h0014,
        16'h001c,
        16'h0048,
        16'h004c,
        16'h0088,
        16'h009c,
        16'h00b0,
        16'h00bc,
        16'h00c8,
        16'h00fc,
        16'h0134,
        16'h0200,
        16'h03fc,
        16'h0800,
        16'h1ffc,
        16'h2ffc,
        16'h3ffc,
        16'h4000,
        16'h8000,
        16'hfffc
    };
    unmapped.push_back(counter_addr(LBS_NUM_COUNTERS));
    unmapped.push_back(LBS_TABLE0_BASE + 16'(4 * CFG.max_frame));
    unmapped.push_back(LBS_TABLE1_BASE + 16'(4 * CFG.max_frame));
    // The table windows grow with the largest frame, and at 1,024 slots they take in the ends of
    // their 4 KiB blocks, which are then mapped
    foreach (unmapped[n]) begin
      if (in_table_window(unmapped[n])) continue;
      reg_read(unmapped[n], data, 1);
      reg_write(unmapped[n], 32'hffff_ffff, 1);
    end
    check_idle_map("after the writes", 32'h1 << LBS_IRQ_WRITE_REFUSED);

    // Interrupt causes and line
    queue_packet(N + rng.below(32 - N), 0, 100);
    wait_cycles(40);
    counter_check(LBS_CNT_MALFORMED, 1, "packet to a node past N");
    reg_check(LBS_REG_IRQ_STATUS, (32'h1 << LBS_IRQ_WRITE_REFUSED) | (32'h1 << LBS_IRQ_TAIL_DROP));
    reg_write(LBS_REG_IRQ_ENABLE, 32'h1 << LBS_IRQ_TAIL_DROP);
    irq_expect = 1;
    irq_expect_from = apb_done_cycle + 3;
    wait_cycles(4);
    reg_write(LBS_REG_IRQ_ENABLE, 32'h1 << LBS_IRQ_CONFLICT);
    irq_expect = 0;
    irq_expect_from = apb_done_cycle + 3;
    wait_cycles(4);
    reg_write(LBS_REG_IRQ_ENABLE, 32'hffff);
    irq_expect = 1;
    irq_expect_from = apb_done_cycle + 3;
    wait_cycles(4);
    reg_write(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_WRITE_REFUSED);
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TAIL_DROP);
    reg_write(LBS_REG_IRQ_STATUS, 32'h0);
    reg_write(LBS_REG_IRQ_STATUS, 32'hffff_0000 | ~(32'h1 << LBS_IRQ_TAIL_DROP));
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TAIL_DROP);
    irq_expect = -1;
    reg_write(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TAIL_DROP, 0, 4'h0);
    irq_expect = 0;
    irq_expect_from = apb_done_cycle + 3;
    reg_check(LBS_REG_IRQ_STATUS, 32'h0);
    wait_cycles(4);
    reg_check(LBS_REG_IRQ_STATUS, 32'h0);
    reg_check(LBS_REG_IRQ_ENABLE, 32'hffff);

    // Counter clear
    queue_packet(node_id, 0, 300);
    queue_packet(node_id, 1, 50);
    wait_cycles(40);
    counter_check(LBS_CNT_PKT_ACCEPTED, 2, "two packets");
    counter_check(LBS_CNT_MALFORMED, 1, "before the clear");
    reg_write(LBS_REG_COUNTER_CLEAR, 32'h1);
    wait_cycles(1);
    counter_check(LBS_CNT_PKT_ACCEPTED, 0, "right after the clear");
    wait_cycles(2 * 256 + 32);
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      if (n != LBS_CNT_CELL_FLUSHED && n != LBS_CNT_CELL_CLOSED) counter_check(n, 0, "after clear");
    end
    irq_expect = -1;
    queue_packet(N + rng.below(32 - N), 0, 20);
    wait_cycles(40);
    counter_check(LBS_CNT_MALFORMED, 1, "counting after the clear");
    irq_expect = 1;
    irq_expect_from = cyc();
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TAIL_DROP);
  endtask

  // Commands in service, with the counters against the ports
  task automatic test_reg_commands();
    logic [31:0] value;
    int unsigned peer;
    longint start;
    longint unseen_cells;
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    cold_start(1);
    full_from = cyc() + 2;
    run_traffic(2000);

    // Fence one peer, then clear it
    peer = (node_id + 1 + rng.below(N - 1)) % N;
    full_to = cyc();
    reg_write(LBS_REG_FENCE_SET, 32'h1 << peer);
    exp_fence = 32'h1 << peer;
    fence_settle = apb_done_cycle + FENCE_SETTLE;
    wait_cycles(8);
    reg_check(LBS_REG_PEER_DOWN, 32'h1 << peer, ~(32'h1 << node_id));
    reg_check(LBS_REG_FENCE_VEC, 32'h1 << peer);
    reg_check(LBS_REG_PEER_JOINING, 32'h0, 32'h1 << peer);
    run_traffic(1500);
    reg_write(LBS_REG_FENCE_CLEAR, 32'h1 << peer);
    exp_fence = 32'h0;
    fence_settle = apb_done_cycle + FENCE_SETTLE;
    wait_cycles(8);
    reg_check(LBS_REG_PEER_DOWN, 32'h0, ~(32'h1 << node_id));
    reg_check(LBS_REG_PEER_JOINING, 32'h1 << peer, 32'h1 << peer);
    reg_check(LBS_REG_FENCE_VEC, 32'h0);
    full_from = cyc() + 8;
    full_to   = FOREVER;
    run_traffic(1000);

    // Flush of a backlog, counted at the input and as gaps at the output
    traffic_gap_max = 0;
    traffic_len_min = 200;
    traffic_len_max = 900;
    run_traffic(1200);
    reg_write(LBS_REG_VOQ_FLUSH, node_id);
    for (int c = 0; c < 8; c++) flow_flushed[c] = 1;
    traffic_gap_max = 8;
    traffic_len_max = 400;
    run_traffic(600);
    for (int c = 0; c < C; c++) queue_packet(node_id, c, 60);
    drain(3000, 40000);
    read_counters(1);
    account(-1, 1, 0, "commands", 0, 1);
    $display("flush removed %0d cells holding %0d packet ends", counters[1][LBS_CNT_FLUSHED],
             counters[1][LBS_CNT_FLUSHED_PKTS]);
    if (counters[1][LBS_CNT_FLUSHED] == 0)
      fail("flush", "VOQ_FLUSH removed nothing from a backlog");

    // A flow flushed before any of its cells reached reassembly takes its baseline from its first
    // cell, whose sequence number is the count of cells lost unseen
    unseen_cells = 0;
    for (int unsigned class_index = 0; class_index < C; class_index++) begin
      foreach (arrivals[n]) begin
        if (arrivals[n].flow == class_index) begin
          unseen_cells += arrivals[n].seq;
          break;
        end
      end
    end
    if (counters[1][LBS_CNT_LOST_CELLS] + unseen_cells != counters[1][LBS_CNT_FLUSHED]) begin
      fail("flush", $sformatf(
           "%0d cells flushed, the output lost %0d and %0d before its baselines",
           counters[1][LBS_CNT_FLUSHED],
           counters[1][LBS_CNT_LOST_CELLS],
           unseen_cells
           ));
    end

    // Counters against the ports
    start = cyc();
    if (counters[1][LBS_CNT_DATA_SENT] != tx_s1_count) begin
      fail("counter", $sformatf(
           "DATA_SENT %0d, %0d first-stage cells seen", counters[1][LBS_CNT_DATA_SENT], tx_s1_count
           ));
    end
    if (counters[1][LBS_CNT_MID_SENT] != tx_s2_count) begin
      fail("counter", $sformatf(
           "MID_SENT %0d, %0d second-stage cells seen", counters[1][LBS_CNT_MID_SENT], tx_s2_count
           ));
    end
    if (counters[1][LBS_CNT_DATA_S1] != rx_s1_count || counters[1][LBS_CNT_DATA_S2] != rx_s2_count)
    begin
      fail("counter", $sformatf(
           "DATA_S1 %0d DATA_S2 %0d, %0d and %0d received",
           counters[1][LBS_CNT_DATA_S1],
           counters[1][LBS_CNT_DATA_S2],
           rx_s1_count,
           rx_s2_count
           ));
    end
    if (counters[1][LBS_CNT_PKT_DONE] != counters[1][LBS_CNT_PKT_SENT]) begin
      fail("counter", "PKT_DONE differs from PKT_SENT with no egress drop");
    end

    // Clear while status cells keep flowing
    reg_write(LBS_REG_COUNTER_CLEAR, 32'h1);
    read_counters(2);
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      if (n != LBS_CNT_STATUS_SENT && counters[2][n] != 0) begin
        fail("counter_clear", $sformatf("counter %0d reads %0d after the clear", n, counters[2][n]
             ));
      end
    end
    if (counters[2][LBS_CNT_STATUS_SENT] == 0 ||
        counters[2][LBS_CNT_STATUS_SENT] > 2 * (cyc() - start)) begin
      fail("counter_clear", $sformatf(
           "STATUS_SENT %0d after the clear", counters[2][LBS_CNT_STATUS_SENT]));
    end
    wait_cycles(50);
    read_counter(LBS_CNT_STATUS_SENT, counters[3][LBS_CNT_STATUS_SENT]);
    if (counters[3][LBS_CNT_STATUS_SENT] <= counters[2][LBS_CNT_STATUS_SENT]) begin
      fail("counter_clear", "STATUS_SENT stopped after the clear");
    end
    read_node_status(value);
  endtask

  // Table loading, refusal and the switch registers
  task automatic test_tables();
    logic [31:0] value;
    int unsigned position;
    int unsigned frame;
    int unsigned new_len;
    int unsigned new_epoch;
    longint unsigned refused;
    longint from;
    longint to;
    longint switch_slot;
    int unsigned expected_old;
    int unsigned expected_new;
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    for (int c = 0; c < 8; c++) thresholds[c] = 24;
    irq_enable = (1 << LBS_IRQ_WRITE_REFUSED) | (1 << LBS_IRQ_EPOCH_SWITCH);
    configure();

    // Table 0 is written freely until it is picked
    load_table(0, frame_len, cold_epoch, 1);
    reg_check(LBS_REG_TABLE_STATUS, 32'h0);
    cold_start(1);
    wait_input_enable();
    wait_cycles(4 * frame_len);
    reg_check(LBS_REG_TABLE_STATUS,
              (32'(frame_len) << LBS_TABLE_STATUS_FRAME_LEN_LSB) |
              (32'(cold_epoch) << LBS_TABLE_STATUS_EPOCH_LSB) |
              (32'h1 << LBS_TABLE_STATUS_ACTIVE_VALID_LSB));
    reg_check(LBS_REG_POS_EPOCH, 32'(cold_epoch) << LBS_POS_EPOCH_EPOCH_LSB,
              32'hf << LBS_POS_EPOCH_EPOCH_LSB);

    // Refused writes to the active table, flipping an entry so that a change would show
    position = (N - node_id) % N;
    value = exp_table[0][position] ^ (1 << LBS_TABLE_VALID_LSB);
    reg_write(LBS_TABLE0_BASE + 16'(4 * position), value, 1);
    reg_write(LBS_TABLE0_BASE + 16'(4 * (frame_len - 1)), 32'h0, 1);
    counter_check(LBS_CNT_WRITE_REFUSED, 2, "writes to the active table");
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_WRITE_REFUSED, 32'h1 << LBS_IRQ_WRITE_REFUSED);
    irq_expect = 1;
    irq_expect_from = cyc();

    // Table 1 loads while table 0 runs
    new_len = 2 * frame_len <= CFG.max_frame ? 2 * frame_len : frame_len;
    new_epoch = (cold_epoch + 3) % 16;
    load_table(1, new_len, new_epoch, 1);
    expected_old = self_entries(0, frame_len);
    expected_new = self_entries(1, new_len);
    traffic_gap_max = 0;
    traffic_len_min = 240;
    traffic_len_max = 1000;
    traffic_on = 1;
    wait_cycles(8 * frame_len);
    from = slot_of(cyc()) + 2;
    wait_cycles(16 * frame_len);
    to = slot_of(cyc()) - L_SLOTS - N - 1;

    // Refused arms
    reg_read(LBS_REG_FRAME, value);
    frame = value;
    reg_write(LBS_REG_SWITCH_CFG, (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len);
    refused = 2;
    reg_write(LBS_REG_SWITCH_FRAME, frame + 1);
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len, 1);
    reg_write(LBS_REG_SWITCH_FRAME, frame + 6);
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | (new_len + 2), 1);
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | (CFG.max_frame + N),
              1);
    reg_write(LBS_REG_SWITCH_CFG, 32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB), 1);
    refused += 4;
    reg_check(LBS_REG_SWITCH_CFG, (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len);
    counter_check(LBS_CNT_WRITE_REFUSED, refused, "refused arms");

    // Arm and switch
    reg_read(LBS_REG_FRAME, value);
    frame = value + 4;
    reg_write(LBS_REG_SWITCH_FRAME, frame);
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len);
    wait_cycles(8);
    reg_check(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len);
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len, 1);
    refused++;
    do reg_read(LBS_REG_FRAME, value); while (value < frame + 1);
    reg_check(LBS_REG_SWITCH_CFG, (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len);
    reg_check(LBS_REG_TABLE_STATUS,
              (32'(new_len) << LBS_TABLE_STATUS_FRAME_LEN_LSB) |
              (32'(new_epoch) << LBS_TABLE_STATUS_EPOCH_LSB) |
              (32'h1 << LBS_TABLE_STATUS_ACTIVE_VALID_LSB) | 32'h1);
    reg_check(LBS_REG_POS_EPOCH,
              (32'(new_epoch) << LBS_POS_EPOCH_EPOCH_LSB) |
              (32'(cold_epoch) << LBS_POS_EPOCH_PREV_EPOCH_LSB),
              32'hff << LBS_POS_EPOCH_EPOCH_LSB);
    counter_check(LBS_CNT_EPOCH_SWITCH, 1, "one switch");
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_EPOCH_SWITCH, 32'h1 << LBS_IRQ_EPOCH_SWITCH);
    switch_slot = tl_epoch_slot;

    // Table 1 now active
    reg_write(LBS_TABLE1_BASE, 32'h0, 1);
    refused++;
    reg_write(LBS_TABLE0_BASE, 32'h0);
    counter_check(LBS_CNT_WRITE_REFUSED, refused, "after the switch");

    // A frame longer than the largest frame table needs a checked BvN table of the switch epoch
    // and that length. Table 0 becomes a BvN table whose check refuses it for its entry count.
    reg_read(LBS_REG_FRAME, value);
    reg_write(LBS_REG_SWITCH_FRAME, value + 6);
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'((new_epoch + 5) % 16) << LBS_SWITCH_CFG_EPOCH_LSB) |
              32'(LBS_BVN_MAX_FRAME),
              1);
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'((new_epoch + 5) % 16) << LBS_SWITCH_CFG_EPOCH_LSB) |
              32'(LBS_BVN_MAX_FRAME + N),
              1);
    refused += 2;
    reg_write(LBS_REG_TABLE0_BVN, LBS_BVN_MAX_FRAME);
    reg_write(LBS_REG_TABLE0_EXCL, 32'h0);
    reg_write(LBS_REG_TABLE0_CFG,
              (32'h1 << LBS_TABLE0_CFG_READY_LSB) |
              (32'h1 << LBS_TABLE0_CFG_MODE_LSB) | ((new_epoch + 5) % 16));
    do reg_read(LBS_REG_TABLE_STATUS, value); while (value[LBS_TABLE_STATUS_CHECKING_LSB]);
    reg_check(LBS_REG_TABLE_STATUS, 32'h0, 32'h1 << LBS_TABLE_STATUS_READY_LSB);
    reg_check(LBS_REG_TABLE_CAUSE, 32'd1 << LBS_TABLE_CAUSE_CAUSE0_LSB,
              32'h7 << LBS_TABLE_CAUSE_CAUSE0_LSB);
    reg_check(LBS_REG_TABLE0_SIG, 32'h0);
    counter_check(LBS_CNT_TABLE_REFUSED, 1, "a BvN table without entries");
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TABLE_REFUSED, 32'h1 << LBS_IRQ_TABLE_REFUSED);
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'((new_epoch + 5) % 16) << LBS_SWITCH_CFG_EPOCH_LSB) |
              32'(LBS_BVN_MAX_FRAME),
              1);
    refused++;
    reg_write(LBS_REG_SWITCH_CFG, (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len);
    reg_write(LBS_REG_TABLE0_CFG, 32'h0);
    reg_check(LBS_REG_TABLE_CAUSE, 32'h0);
    counter_check(LBS_CNT_WRITE_REFUSED, refused, "long frames without a checked BvN table");
    wait_cycles(20 * new_len);
    traffic_on = 0;
    check_service(cold_epoch, expected_old, from, to, frame_len, 0);
    check_service(new_epoch, expected_new, switch_slot, slot_of(cyc()) - L_SLOTS - N - 1, new_len,
                  switch_slot);
    traffic_gap_max = 24;
    traffic_len_min = 6;
    traffic_len_max = 700;
    drain(3000, 40000);
    read_counters(1);
    account(-1, 1, 0, "tables");
    if (counters[1][LBS_CNT_TABLE_MISS] != 0) fail("counter", "TABLE_MISS with a ready table");
  endtask
