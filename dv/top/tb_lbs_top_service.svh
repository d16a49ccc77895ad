  // Tests in service: fences, aborted packets, enable, strobes and egress overflow

  // Traffic to the node itself with no gap, so that its queues stay backlogged
  task automatic backlog(int unsigned length_min, int unsigned length_max);
    traffic_gap_max = 0;
    traffic_len_min = length_min;
    traffic_len_max = length_max;
    traffic_on = 1;
  endtask

  // A table whose one valid entry is the node's own first position, marked ready
  task automatic self_only_table(int table_index, int unsigned length, int unsigned epoch);
    for (int p = 0; p < length; p++) begin
      reg_write((table_index == 0 ? LBS_TABLE0_BASE : LBS_TABLE1_BASE) + 16'(4 * p),
                p == (N - node_id) % N ? (1 << LBS_TABLE_VALID_LSB) | node_id : 32'h0);
    end
    reg_write(table_index == 0 ? LBS_REG_TABLE0_CFG : LBS_REG_TABLE1_CFG,
              (32'h1 << LBS_TABLE0_CFG_READY_LSB) | epoch);
  endtask

  // A switch four frames ahead, waited for
  task automatic switch_and_wait(int unsigned epoch, int unsigned length);
    logic [31:0] value;
    longint frame;
    reg_read(LBS_REG_FRAME, value);
    frame = longint'(value) + 4;
    reg_write(LBS_REG_SWITCH_FRAME, 32'(frame));
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | length);
    do reg_read(LBS_REG_FRAME, value); while (longint'(value) < frame + 1);
  endtask

  // Power-on, programming and a cold start as master with the input role on
  task automatic bring_up(int unsigned threshold);
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    for (int c = 0; c < 8; c++) thresholds[c] = threshold;
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    cold_start(1);
    wait_input_enable();
  endtask

  // Default traffic settings again, everything drained and the account closed
  task automatic drain_and_account(string where);
    traffic_on = 0;
    traffic_gap_max = 24;
    traffic_len_min = 6;
    traffic_len_max = 700;
    drain(3000, 40000);
    read_counters(1);
    account(-1, 1, 0, where);
  endtask

  // FENCE_SET and FENCE_CLEAR with every bit set: the bit of the node itself is ignored, so it
  // stays up and keeps serving its own entries while every other peer is down
  task automatic test_own_fence();
    logic [31:0] others;
    int unsigned expected;
    longint from;
    longint to;
    bring_up(24);
    full_from = cyc() + 2;
    expected = self_entries(0, frame_len);
    others = ((N == 32) ? 32'hffff_ffff : ((32'h1 << N) - 1)) & ~(32'h1 << node_id);
    backlog(240, 1000);
    wait_cycles(4 * frame_len);

    // Every peer fenced, the node itself included in the write
    full_to  = cyc();
    sos_from = cyc();
    reg_write(LBS_REG_FENCE_SET, 32'hffff_ffff);
    exp_fence = others;
    fence_settle = apb_done_cycle + FENCE_SETTLE;
    wait_cycles(8);
    reg_check(LBS_REG_PEER_UP, 32'h1 << node_id);
    reg_check(LBS_REG_PEER_DOWN, others);
    reg_check(LBS_REG_PEER_JOINING, 32'h0);
    reg_check(LBS_REG_FENCE_VEC, others);
    from = slot_of(cyc()) + 2;
    wait_cycles(16 * frame_len);
    to = slot_of(cyc()) - L_SLOTS - N - 1;

    // Every fence cleared
    reg_write(LBS_REG_FENCE_CLEAR, 32'hffff_ffff);
    exp_fence = 32'h0;
    fence_settle = apb_done_cycle + FENCE_SETTLE;
    wait_cycles(8);
    reg_check(LBS_REG_PEER_UP, 32'h1 << node_id);
    reg_check(LBS_REG_PEER_DOWN, 32'h0);
    reg_check(LBS_REG_PEER_JOINING, others);
    reg_check(LBS_REG_FENCE_VEC, 32'h0);
    sos_to = cyc();
    full_from = cyc() + 8;
    full_to = FOREVER;
    wait_cycles(4 * frame_len);
    traffic_on = 0;
    check_service(cold_epoch, expected, from, to, frame_len, 0);
    drain_and_account("own_fence");
  endtask

  // Packets that break the ingress rules among good ones, with MAX_PKT set (0 for the build's
  // largest packet): longer than MAX_PKT or with a broken tkeep in a later beat, each aborted and
  // discarded at the output, or with a broken first beat, dropped whole. The good packets around
  // them are delivered whole and in order.
  task automatic test_aborts();
    int unsigned max_pkt;
    int unsigned limit;
    int unsigned count;
    int unsigned oversize;
    int unsigned broken_later;
    int unsigned broken_first;
    max_pkt = 400 + rng.below(1200);
    void'($value$plusargs("max_pkt=%d", max_pkt));
    limit = (max_pkt == 0 || max_pkt > CFG.max_packet) ? CFG.max_packet : max_pkt;
    count = 400;
    irq_enable = 1 << LBS_IRQ_TAIL_DROP;
    bring_up(1000);
    reg_write(LBS_REG_MAX_PKT, max_pkt);
    reg_check(LBS_REG_IRQ_STATUS, 32'h0, 32'h1 << LBS_IRQ_TAIL_DROP);

    oversize = 0;
    broken_later = 0;
    broken_first = 0;
    for (int n = 0; n < count; n++) begin
      int unsigned id;
      int unsigned kind;
      int unsigned length;
      int unsigned beats;
      kind = rng.below(100);
      if (kind < 15) begin
        length = limit + 1 + rng.below(400);
        if (rng.percent(30)) length = limit + 1;
      end else if (kind < 25 && limit > 3 * BEAT) begin
        length = 3 * BEAT + 1 + rng.below(limit - 3 * BEAT);
      end else if (kind < 30) begin
        length = BEAT + 1 + rng.below(3 * BEAT);
      end else begin
        length = rng.range(6, limit);
        if (rng.percent(10)) length = limit;
      end
      if (length % BEAT != 0 && length % BEAT < 6) length += 6 - length % BEAT;
      id = new_packet(node_id, rng.below(8), length);
      beats = (length + BEAT - 1) / BEAT;
      if (length > limit) begin
        offers[id].refused = 1;
        oversize++;
      end else if (kind >= 15 && kind < 25 && limit > 3 * BEAT) begin
        offers[id].broken_beat = 1 + rng.below(beats - 2);
        offers[id].refused = 1;
        broken_later++;
      end else if (kind >= 25 && kind < 30) begin
        offers[id].broken_beat = 0;
        offers[id].refused = 1;
        broken_first++;
      end
      send_queue.push_back(id);
      while (send_queue.size() > 1) @(posedge clk);

      // Paced to the node's own entries, so that no packet meets a full queue
      wait_cycles((length / LBS_PAYLOAD_BYTES + 2) * 2 * frame_len / self_entries(0, frame_len
                  ) + rng.below(16));
    end
    drain(3000, 40000);
    $display(
        "MAX_PKT %0d (limit %0d): %0d packets, %0d too long, %0d broken later, %0d broken first",
        max_pkt, limit, count, oversize, broken_later, broken_first);
    read_counters(1);
    if (counters[1][LBS_CNT_DROP_THRESH] + counters[1][LBS_CNT_DROP_RESERVE] != 0) begin
      fail("tb", "tail drops in a test that counts aborts exactly");
    end
    counter_check(LBS_CNT_OVERSIZE, oversize + broken_later, "packets aborted after acceptance");
    counter_check(LBS_CNT_ABORTED, oversize + broken_later, "aborted packets at the output");
    counter_check(LBS_CNT_MALFORMED, broken_first, "packets with a broken first beat");
    account(-1, 1, 0, "aborts");
    if (irq !== 1'(oversize + broken_later + broken_first != 0))
      fail("irq", "irq does not follow TAIL_DROP");
    reg_check(LBS_REG_IRQ_STATUS,
              32'(oversize + broken_later + broken_first != 0) << LBS_IRQ_TAIL_DROP,
              32'h1 << LBS_IRQ_TAIL_DROP);
  endtask

  // CTRL.ENABLE cleared in service: the node is unlocked and silent from the third cycle after
  // the access, counts one loss of lock, and its transmit counters then match every word seen on
  // the port. Enabled again as master, it comes back and what it held is delivered or counted.
  task automatic test_enable_off();
    logic [31:0] status;
    longint off_at;
    irq_enable = 1 << LBS_IRQ_LOCK_LOST;
    bring_up(1000);
    full_from = cyc() + 2;
    irq_expect = 0;
    irq_expect_from = cyc();
    traffic_gap_max = 8;
    traffic_len_max = 500;
    run_traffic(1500 + rng.below(500));

    // Disabled with traffic still offered
    traffic_on = 1;
    full_to = cyc();
    reg_write(LBS_REG_CTRL, 32'h0);
    off_at = apb_done_cycle;
    quiet_from = off_at + 3;
    $display("CTRL.ENABLE cleared by the access ending in cycle %0d, setup in cycle %0d", off_at,
             apb_setup_cycle);
    quiet_to = FOREVER;
    irq_expect = 1;
    irq_expect_from = off_at + 8;
    wait_cycles(200);
    traffic_on = 0;
    read_node_status(status);
    if (status[1:0] != 0)
      fail("node_status", $sformatf("NODE_STATUS %h with ENABLE clear", status));
    counter_check(LBS_CNT_LOCK_LOST, 1, "CTRL.ENABLE cleared in service");
    counter_check(LBS_CNT_IN_SERVICE, 1, "one entry into service");
    counter_check(LBS_CNT_STATUS_SENT, tx_status_count, "status cells on the port");
    counter_check(LBS_CNT_DATA_SENT, tx_s1_count, "first-stage cells on the port");
    counter_check(LBS_CNT_MID_SENT, tx_s2_count, "second-stage cells on the port");
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_LOCK_LOST, 32'h1 << LBS_IRQ_LOCK_LOST);
    reg_write(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_LOCK_LOST);
    irq_expect = 0;
    irq_expect_from = apb_done_cycle + 2;

    // Back as master
    cold_start(0);
    full_from = cyc() + 2;
    full_to   = FOREVER;
    run_traffic(1500);
    drain(4000, 60000);
    read_counters(1);
    account(-1, 1, 0, "enable_off");
    if (counters[1][LBS_CNT_IN_SERVICE] != 2)
      fail("counter", "IN_SERVICE is not 2 after the return");
  endtask

  // Byte strobes on command registers: ignored on the write-only ones, so a command with its
  // byte disabled still acts, and honoured on SWITCH_CFG, where only a write with byte 3 enabled
  // and ARMED set is an arm. An arm of byte 3 alone uses the length and epoch stored before.
  task automatic test_strobes();
    logic [31:0] value;
    logic [31:0] unused;
    logic slverr;
    longint unsigned status_sent;
    longint unsigned flushed;
    int unsigned peer;
    int unsigned new_len;
    int unsigned new_epoch;
    longint switch_frame;
    bring_up(24);

    // COUNTER_CLEAR with no byte enabled, before any packet
    read_counter(LBS_CNT_STATUS_SENT, status_sent);
    apb_access(1, LBS_REG_COUNTER_CLEAR, 32'h1, 4'h0, unused, slverr);
    read_counter(LBS_CNT_STATUS_SENT, status_sent);
    if (slverr !== 1'b0 || status_sent > 16) begin
      fail("strobe", $sformatf("COUNTER_CLEAR without strobes: STATUS_SENT %0d", status_sent));
    end

    backlog(200, 900);
    wait_cycles(600);

    // FENCE_SET and FENCE_CLEAR with the peer's byte disabled
    peer = (node_id + 1) % N;
    full_to = cyc();
    apb_access(1, LBS_REG_FENCE_SET, 32'h1 << peer, 4'b1110, unused, slverr);
    exp_fence = 32'h1 << peer;
    fence_settle = apb_done_cycle + FENCE_SETTLE;
    wait_cycles(8);
    reg_check(LBS_REG_PEER_DOWN, 32'h1 << peer, ~(32'h1 << node_id));
    apb_access(1, LBS_REG_FENCE_CLEAR, 32'h1 << peer, 4'h0, unused, slverr);
    exp_fence = 32'h0;
    fence_settle = apb_done_cycle + FENCE_SETTLE;
    wait_cycles(8);
    reg_check(LBS_REG_PEER_DOWN, 32'h0, ~(32'h1 << node_id));
    reg_check(LBS_REG_PEER_JOINING, 32'h1 << peer, 32'h1 << peer);
    full_from = cyc() + 8;
    full_to   = FOREVER;

    // VOQ_FLUSH with no byte enabled, under a backlog
    for (int c = 0; c < 8; c++) flow_flushed[c] = 1;
    apb_access(1, LBS_REG_VOQ_FLUSH, node_id, 4'h0, unused, slverr);
    wait_cycles(200);
    read_counter(LBS_CNT_FLUSHED, flushed);
    if (slverr !== 1'b0 || flushed == 0) begin
      fail("strobe", $sformatf("VOQ_FLUSH without strobes removed %0d cells", flushed));
    end

    // SWITCH_CFG: ARMED set without byte 3 only stores, then byte 3 alone arms
    new_len   = 2 * frame_len <= CFG.max_frame ? 2 * frame_len : frame_len;
    new_epoch = (cold_epoch + 7) % 16;
    load_table(1, new_len, new_epoch, 1);
    reg_read(LBS_REG_FRAME, value);
    switch_frame = longint'(value) + 5;
    reg_write(LBS_REG_SWITCH_FRAME, 32'(switch_frame));
    apb_access(1, LBS_REG_SWITCH_CFG,
               32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len, 4'b0111,
               unused, slverr);
    if (slverr !== 1'b0) fail("strobe", "SWITCH_CFG write without byte 3 refused");
    reg_check(LBS_REG_SWITCH_CFG, (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len);
    apb_access(1, LBS_REG_SWITCH_CFG, 32'h8000_0000, 4'b1000, unused, slverr);
    if (slverr !== 1'b0) fail("strobe", "arm by byte 3 alone refused");
    wait_cycles(8);
    reg_check(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len);
    do reg_read(LBS_REG_FRAME, value); while (longint'(value) < switch_frame + 1);
    reg_check(LBS_REG_TABLE_STATUS,
              (32'(new_len) << LBS_TABLE_STATUS_FRAME_LEN_LSB) |
              (32'(new_epoch) << LBS_TABLE_STATUS_EPOCH_LSB) |
              (32'h1 << LBS_TABLE_STATUS_ACTIVE_VALID_LSB) | 32'h1);
    counter_check(LBS_CNT_EPOCH_SWITCH, 1, "arm by byte 3 alone");
    counter_check(LBS_CNT_WRITE_REFUSED, 0, "no write refused");
    wait_cycles(4 * new_len);

    traffic_on = 0;
    while (send_queue.size() != 0 || ingress_busy) @(posedge clk);
    wait_cycles(100);
    for (int c = 0; c < C; c++) queue_packet(node_id, c, 300);
    traffic_len_min = 6;
    traffic_len_max = 700;
    drain(3000, 40000);
    read_counters(1);
    uncounted_choices.delete();
    for (int n = 0; n <= C; n++) uncounted_choices.push_back(-n);
    account(-1, 1, 0, "strobes", 1, 1);
  endtask

  // Egress stalled long enough under a backlog that its buffer overflows. Packets that find no
  // room are dropped whole and counted once, every packet that leaves is whole, and the buffer
  // is free again once drained.
  task automatic test_egress_overflow();
    int unsigned stall;
    longint unsigned dropped;
    stall = 9000;
    void'($value$plusargs("stall=%d", stall));
    irq_enable = 1 << LBS_IRQ_EGRESS_OVERFLOW;
    bring_up(1000);
    backlog(100, 1500);
    sink_stall_until = cyc() + stall;
    wait_cycles(stall);
    read_counter(LBS_CNT_OVERFLOW_DROP, dropped);
    $display("%0d packets dropped at egress after a stall of %0d cycles", dropped, stall);
    if (dropped == 0) fail("overflow", "the stall filled no egress buffer");
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_EGRESS_OVERFLOW,
              32'h1 << LBS_IRQ_EGRESS_OVERFLOW);
    if (irq !== 1'b1) fail("irq", "irq low with EGRESS_OVERFLOW pending and enabled");
    traffic_on = 0;
    traffic_gap_max = 24;
    traffic_len_min = 6;
    traffic_len_max = 700;
    drain(3000, 60000);
    read_counters(1);
    account(-1, 1, 0, "egress_overflow");
  endtask

  // CTRL.ENABLE cleared while the node is syncing as master: it is unlocked and silent like when
  // it leaves service, counts one loss of lock, and a second clear while unlocked counts nothing.
  // Enabled again it comes up as master with the reset flag still set.
  task automatic test_enable_syncing();
    logic [31:0] status;
    longint limit;
    longint off_at;
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    for (int c = 0; c < 8; c++) thresholds[c] = 1000;
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    exp_reset_flag = 1;
    sync_first = -1;
    fab_marker = 1;
    fab_loop = 1;
    reg_write(LBS_REG_CTRL, (1 << LBS_CTRL_ENABLE_LSB) | (1 << LBS_CTRL_MASTER_LSB));
    quiet_to = apb_done_cycle;
    limit = cyc() + 2 * (6 * N + 2 * fab_lambda + 32) + INIT_LIMIT;
    while (sync_first < 0 && cyc() < limit) @(posedge clk);
    if (sync_first < 0) $fatal(1, "no syncing status cell by cycle %0d", limit);
    wait_cycles(2 * rng.below(N));
    read_node_status(status);
    if (status[1:0] != 1)
      fail("node_status", $sformatf("NODE_STATUS %h, expected syncing", status));

    // Cleared while syncing, then once more while unlocked
    reg_write(LBS_REG_CTRL, 32'h0);
    off_at = apb_done_cycle;
    quiet_from = off_at + 3;
    quiet_to = FOREVER;
    $display("CTRL.ENABLE cleared while syncing by the access ending in cycle %0d", off_at);
    wait_cycles(100);
    reg_write(LBS_REG_CTRL, 32'h0);
    wait_cycles(20);
    read_node_status(status);
    if (status[1:0] != 0)
      fail("node_status", $sformatf("NODE_STATUS %h with ENABLE clear", status));
    counter_check(LBS_CNT_LOCK_LOST, 1, "CTRL.ENABLE cleared while syncing, then while unlocked");
    counter_check(LBS_CNT_IN_SERVICE, 0, "never in service");

    // Back as master, the reset flag still set
    cold_start(1);
    wait_input_enable();
    full_from = cyc() + 2;
    traffic_gap_max = 8;
    traffic_len_max = 500;
    run_traffic(1500);
    drain_and_account("enable_syncing");
  endtask
