  // Datapath reset alone and register reset alone, in mid-traffic

  // Datapath reset alone, with ingress traffic offered
  task automatic test_dp_alone();
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] irq_status;
    int unsigned hold;
    longint unsigned refused;
    longint fall_at;
    longint from;
    longint snapshot;
    longint early;
    int unsigned errors_kept[$];
    int unsigned waiting_id;
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    irq_enable = (1 << LBS_IRQ_IN_SERVICE) | (1 << LBS_IRQ_TAIL_DROP);
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    load_table(1, frame_len, (cold_epoch + 1) % 16, 1);
    cold_start(1);
    full_from = cyc() + 2;
    queue_packet(N + rng.below(32 - N), 0, 64);
    run_traffic(1500);
    reg_check(LBS_REG_IRQ_STATUS, irq_enable, irq_enable);
    irq_expect = 1;
    irq_expect_from = cyc();
    traffic_on = 1;
    wait_cycles(rng.range(400, 900));
    reg_read(LBS_REG_IRQ_STATUS, irq_status);
    read_counters(0);
    for (int n = 0; n < LBS_NUM_REGS; n++) begin
      if (LBS_REG_KINDS[n] == 1) reg_check(LBS_REG_ADDRS[n], shadow[n]);
    end

    // The packet on the port stays on offer, and those not yet offered are given up. With
    // first_access the port is idle at the fall, so that the first beat after the reset is the
    // first beat of a packet.
    hold = rng.range(hold_min, hold_max);
    wait_cycles(rng.below(8));
    if (first_access) begin
      traffic_on = 0;
      while (send_queue.size() != 0 || ingress_busy) @(posedge clk);
    end
    dp_reset_assert();
    fall_at = dp_fall;
    traffic_on = 0;
    send_queue.delete();
    quiet_from = dp_fall + ISOLATED_AFTER;
    quiet_to = FOREVER;
    sos_quiet_from = FOREVER;
    full_to = dp_fall - 1;
    release_done = 0;
    $display("datapath reset from cycle %0d for %0d cycles", dp_fall, hold);
    fork
      begin
        wait_until(fall_at + hold - 1);
        dp_reset_release();
        sos_quiet_from = dp_rise + 3;
        release_done   = 1;
      end
    join_none

    // Register access during the reset
    wait_until(fall_at + ISOLATED_AFTER);
    waiting_id = next_id;
    if (first_access) queue_packet(node_id, rng.below(8), pick_length(64, 700));
    apb.timeout_cycles = 16;
    refused = counters[0][LBS_CNT_WRITE_REFUSED];
    read_node_status(status);
    if (hold >= 24) begin
      reg_write(LBS_REG_FENCE_SET, 32'h1 << ((node_id + 1) % N), 1);
      reg_write(LBS_REG_VOQ_FLUSH, node_id, 1);
      reg_write(LBS_REG_FENCE_CLEAR, 32'h1 << ((node_id + 2) % N), 1);
      refused += 3;
    end
    value = rng.next();
    reg_write(LBS_REG_THRESH6, value);
    reg_check(LBS_REG_THRESH6, value, 32'hffff);
    reg_check(LBS_REG_FENCE_VEC, 32'h0);
    while (!release_done) read_node_status(status);

    // First command after INIT_DONE. With first_access the commands go back to back from the
    // release on, and every one checked in a cycle at or after the first one with s_axis_tready
    // high must be taken.
    if (first_access) begin
      logic [31:0] unused;
      logic slverr;
      do begin
        apb_access(1, LBS_REG_VOQ_FLUSH, (node_id + 1) % N, 4'hf, unused, slverr);
        if (slverr === 1'b1) refused++;
        if (slverr !== 1'b0 && dp_first_high[0] >= 0 && apb_setup_cycle >= dp_first_high[0]) begin
          fail("first_command", $sformatf(
               "VOQ_FLUSH refused with its setup in cycle %0d, s_axis_tready high from %0d",
               apb_setup_cycle,
               dp_first_high[0]
               ));
        end
        if (cyc() > dp_rise + LIFT_MAX + INIT_LIMIT + 64) begin
          fail("first_command", "VOQ_FLUSH still refused after the initialization");
          break;
        end
      end while (slverr !== 1'b0);
      $display(
          "first flush command taken with its setup in cycle %0d, s_axis_tready first high in %0d",
          apb_setup_cycle, dp_first_high[0]);
    end
    wait_init_done(INIT_LIMIT + 200);
    if (!first_access) reg_write(LBS_REG_VOQ_FLUSH, (node_id + 1) % N);
    apb.timeout_cycles = 1000;
    $display("datapath released in cycle %0d, INIT_DONE seen in cycle %0d, tready first in %0d",
             dp_rise, dp_init_seen, dp_first_high[0]);
    while (ingress_busy) @(posedge clk);
    wait_cycles(2 * flush_timeout + 16);

    // Kept over the reset
    snapshot = cyc();
    read_counters(1);
    shadow[reg_index(LBS_REG_CTRL)] = 1 << LBS_CTRL_ENABLE_LSB;
    for (int n = 0; n < LBS_NUM_REGS; n++) begin
      if (LBS_REG_KINDS[n] == 1) reg_check(LBS_REG_ADDRS[n], shadow[n]);
    end
    reg_check(LBS_REG_IRQ_STATUS,
              irq_status | (refused != counters[0][LBS_CNT_WRITE_REFUSED] ?
                                                (32'h1 << LBS_IRQ_WRITE_REFUSED) : 32'h0),
              ~(32'h1 << LBS_IRQ_LOCK_LOST));
    read_node_status(status);
    if (status[1:0] != 0 || status[LBS_NODE_STATUS_TX_ENABLE_LSB] ||
        status[LBS_NODE_STATUS_INPUT_ENABLE_LSB] || !status[LBS_NODE_STATUS_INIT_DONE_LSB]) begin
      fail("node_status", $sformatf("NODE_STATUS %h after the datapath reset", status));
    end
    reg_check(LBS_REG_PEER_JOINING, ((32'h1 << N) - 1) & ~(32'h1 << node_id), ~(32'h1 << node_id));
    reg_check(LBS_REG_PEER_DOWN, 32'h0, ~(32'h1 << node_id));
    reg_check(LBS_REG_PEER_UP, 32'h0, ~(32'h1 << node_id));
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      if (counters[1][n] < counters[0][n]) begin
        fail("counter_kept", $sformatf(
             "counter %0d went from %0d to %0d over the datapath reset",
             n,
             counters[0][n],
             counters[1][n]
             ));
      end
    end
    if (counters[1][LBS_CNT_WRITE_REFUSED] != refused) begin
      fail("counter_kept", $sformatf(
           "WRITE_REFUSED %0d, expected %0d", counters[1][LBS_CNT_WRITE_REFUSED], refused));
    end
    wait_cycles(2 * (4 * N + fab_lambda + 8));
    read_counters(2);
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      if (counters[2][n] != counters[1][n]) begin
        fail("counter_frozen", $sformatf(
             "counter %0d moved from %0d to %0d on a silent node", n, counters[1][n], counters[2][n]
             ));
      end
    end

    // Table 0 served exactly after the return
    cold_start(1);
    full_from = cyc() + 2;
    full_to   = FOREVER;
    wait_input_enable();

    // Two frames for the backlog to build, and at least 2N slots, which frames of N slots need
    from = slot_of(cyc()) + 2 * frame_len + (frame_len < 2 * N ? 2 * N : 0);
    traffic_gap_max = 0;
    traffic_len_min = 240;
    traffic_len_max = 1000;
    run_traffic(80 * frame_len);
    check_service(cold_epoch, self_entries(0, frame_len), from, slot_of(cyc()) - L_SLOTS - N - 1,
                  frame_len, 0);
    traffic_gap_max = 24;
    traffic_len_min = 6;
    traffic_len_max = 700;
    run_traffic(1500);
    drain(3000, 40000);
    read_counters(3);

    // The packet offered through the reset is taken in the first cycle the port is ready
    if (first_access) begin
      longint key;
      key = longint'(waiting_id) * 256;
      if (!npkt_of.exists(key)) begin
        fail("first_beat", $sformatf(
             "packet %0d offered through the reset was never taken", waiting_id));
      end else if (npkts[npkt_of[key]].first_cycle != dp_first_high[0] ||
                   !npkts[npkt_of[key]].delivered) begin
        fail("first_beat", $sformatf(
             "packet %0d taken in cycle %0d with s_axis_tready first high in %0d, delivered %0b",
             waiting_id,
             npkts[npkt_of[key]].first_cycle,
             dp_first_high[0],
             npkts[npkt_of[key]].delivered
             ));
      end
    end

    // Packets taken between the reset and the first snapshot were all accepted
    early = 0;
    foreach (npkts[n]) begin
      if (npkts[n].era == era_of(cyc()) && npkts[n].first_cycle < snapshot) early++;
    end
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) counters[4][n] = counters[2][n];
    counters[4][LBS_CNT_PKT_ACCEPTED] -= early;
    account(4, 3, dp_rise, "after the datapath reset");
    if (counters[3][LBS_CNT_IN_SERVICE] != counters[2][LBS_CNT_IN_SERVICE] + 1) begin
      fail("counter", "IN_SERVICE did not count the return to service");
    end
    errors_kept = '{
        LBS_CNT_CRC_ERR_S1,
        LBS_CNT_CRC_ERR_S2,
        LBS_CNT_STAMP_ERR,
        LBS_CNT_EPOCH_ERR,
        LBS_CNT_DST_ERR,
        LBS_CNT_CONFLICT,
        LBS_CNT_GAP,
        LBS_CNT_LOST_CELLS,
        LBS_CNT_LOST_PKTS,
        LBS_CNT_PURGED,
        LBS_CNT_NOT_IN_SERVICE,
        LBS_CNT_MISALIGN,
        LBS_CNT_LEAKED,
        LBS_CNT_CBUF_DED,
        LBS_CNT_LINK_DED,
        LBS_CNT_FREE_DED,
        LBS_CNT_MID_DED,
        LBS_CNT_CTX_DED,
        LBS_CNT_EGRESS_DED
    };
    foreach (errors_kept[n]) begin
      if (counters[3][errors_kept[n]] != counters[2][errors_kept[n]]) begin
        fail("counter_after_reset", $sformatf(
             "error counter %0d went from %0d to %0d",
             errors_kept[n],
             counters[2][errors_kept[n]],
             counters[3][errors_kept[n]]
             ));
      end
    end
  endtask

  // Register reset alone in mid-traffic
  task automatic test_reg_alone();
    logic [31:0] value;
    logic [31:0] data;
    logic slverr;
    logic [31:0] status;
    int unsigned hold;
    longint fall_at;
    longint lift;
    longint beats_at_isolation;
    longint delivered_unlocked;
    longint counted;
    longint sent_early;
    longint sent_late;
    longint taken_early;
    longint taken_late;
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    for (int c = 0; c < 8; c++) thresholds[c] = 1000;
    irq_enable = (1 << LBS_IRQ_IN_SERVICE);
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    cold_start(1);
    full_from = cyc() + 2;
    irq_expect = 1;
    irq_expect_from = cyc();
    traffic_gap_max = 8;
    traffic_len_max = 500;
    run_traffic(1500);

    // Egress held back so that packets wait in its buffer over the reset
    traffic_on = 1;
    sink_stall_until = cyc() + 100_000;
    wait_cycles(rng.range(300, 500));
    read_counters(0);
    if (counters[0][LBS_CNT_DROP_THRESH] + counters[0][LBS_CNT_DROP_RESERVE] +
        counters[0][LBS_CNT_LOST_PKTS] + counters[0][LBS_CNT_PURGED] != 0) begin
      fail("tb", "packets lost before the register reset");
    end

    // The reset, with a read issued around the fall and a write waiting through it
    hold = rng.range(hold_min, hold_max);
    fall_at = cyc() + 8;
    release_done = 0;
    fork
      begin
        wait_until(fall_at - 1);
        reg_reset_assert();
        irq_expect = -1;
        wait_until(fall_at + ISOLATED_AFTER);
        beats_at_isolation = ingress_beats;
        wait_until(fall_at + hold - 1);
        reg_reset_release();
        full_to = reg_rise + LIFT_MIN - 1;
        sos_quiet_from = 0;
        quiet_from = reg_rise + LIFT_MAX + 4;
        quiet_to = FOREVER;
        tx_words_from = reg_rise + LIFT_MAX + 1;
        irq_expect = 0;
        irq_expect_from = reg_rise + 3;
        wait_until(reg_rise + LIFT_MIN - 1);
        if (hold > 16 && ingress_beats == beats_at_isolation) begin
          fail("ingress_stopped", "no ingress beat taken during the register reset");
        end
        release_done = 1;
      end
    join_none
    wait_until(fall_at - 3 + rng.below(7));
    apb_access(0, LBS_REG_ID, 32'h0, 4'h0, data, slverr);
    if (slverr !== 1'b0 || data !== LBS_RST_ID) fail("apb_across_reset", "ID read failed");
    if (apb_done_cycle >= fall_at + ISOLATED_AFTER &&
        (apb_done_cycle < reg_rise + LIFT_MIN ||
         apb_done_cycle > reg_rise + LIFT_MAX + FIRST_READY_SLACK)) begin
      fail("first_access", $sformatf(
           "read waiting through the reset completed in cycle %0d", apb_done_cycle));
    end
    if (apb_done_cycle < fall_at + ISOLATED_AFTER) wait_until(fall_at + ISOLATED_AFTER);
    value = 32'(rng.range(2000, 4000));
    reg_write(LBS_REG_THRESH3, value);
    while (!release_done) @(posedge clk);
    $display("register reset from cycle %0d to %0d; write waiting through it done in cycle %0d",
             reg_fall, reg_rise, apb_done_cycle);
    if (apb_done_cycle < reg_rise + LIFT_MIN ||
        apb_done_cycle > reg_rise + LIFT_MAX + FIRST_READY_SLACK + 4) begin
      fail("first_access", $sformatf("write completed in cycle %0d", apb_done_cycle));
    end
    lift = reg_rise + LIFT_MAX;
    sink_stall_until = lift + 40;
    reg_check(LBS_REG_THRESH3, value, 32'hffff);

    // Reset values, with the node unlocked and silent
    for (int n = 0; n < LBS_NUM_REGS; n++) begin
      if (LBS_REG_KINDS[n] == 1) reg_check(LBS_REG_ADDRS[n], shadow[n]);
    end
    wait_cycles(200);
    traffic_on = 0;
    while (send_queue.size() != 0 || ingress_busy) @(posedge clk);
    wait_cycles(2 * 256 + 64);
    read_node_status(status);
    if (status[1:0] != 0 || !status[LBS_NODE_STATUS_INIT_DONE_LSB]) begin
      fail("node_status", $sformatf("NODE_STATUS %h after the register reset", status));
    end
    read_counters(1);
    delivered_unlocked = 0;
    sent_early = 0;
    sent_late = 0;
    taken_early = 0;
    taken_late = 0;
    foreach (npkts[n]) begin
      if (npkts[n].delivered && npkts[n].delivered_cycle > lift + 8) delivered_unlocked++;
      if (npkts[n].delivered && npkts[n].delivered_cycle >= reg_rise + LIFT_MIN - 1) sent_early++;
      if (npkts[n].delivered && npkts[n].delivered_cycle > lift + 1) sent_late++;
      if (npkts[n].last_cycle >= reg_rise + LIFT_MIN - 1 - COUNT_LAG) taken_early++;
      if (npkts[n].first_cycle > lift + 1) taken_late++;
    end
    $display("%0d packets delivered while unlocked", delivered_unlocked);
    if (delivered_unlocked == 0) fail("egress_stopped", "egress did not drain after the reset");
    if (counters[1][LBS_CNT_PKT_SENT] < sent_late || counters[1][LBS_CNT_PKT_SENT] > sent_early)
    begin
      fail("counter", $sformatf(
           "PKT_SENT %0d, %0d to %0d packets delivered after the lift",
           counters[1][LBS_CNT_PKT_SENT],
           sent_late,
           sent_early
           ));
    end
    counted = counters[1][LBS_CNT_PKT_ACCEPTED] + counters[1][LBS_CNT_DROP_THRESH] +
        counters[1][LBS_CNT_DROP_RESERVE] + counters[1][LBS_CNT_MALFORMED];
    if (counted < taken_late || counted > taken_early) begin
      fail("counter", $sformatf(
           "%0d packets counted at ingress, %0d to %0d taken after the lift",
           counted,
           taken_late,
           taken_early
           ));
    end
    counted = counters[1][LBS_CNT_STATUS_SENT] + counters[1][LBS_CNT_DATA_SENT] +
        counters[1][LBS_CNT_MID_SENT];
    if (counted > tx_words_after + 4) begin
      fail("counter", $sformatf(
           "%0d words counted after the lift, %0d seen", counted, tx_words_after));
    end
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      if ((n == LBS_CNT_IN_SERVICE || n == LBS_CNT_EPOCH_SWITCH || n == LBS_CNT_PEER_UP ||
           n == LBS_CNT_PEER_DOWN || n == LBS_CNT_WRITE_REFUSED || n == LBS_CNT_CRC_ERR_S1 ||
           n == LBS_CNT_CRC_ERR_S2 || n == LBS_CNT_CONFLICT || n == LBS_CNT_TABLE_MISS ||
           n == LBS_CNT_SWITCH_SKIPPED || n == LBS_CNT_MISALIGN) && counters[1][n] != 0) begin
        fail("counter", $sformatf(
             "counter %0d reads %0d after the register reset", n, counters[1][n]));
      end
    end
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      if (counters[1][n] != 0) $display("  after the lift, counter %0d: %0d", n, counters[1][n]);
    end
    if (counters[1][LBS_CNT_LOCK_LOST] != 1) begin
      fail("counter", $sformatf(
           "LOCK_LOST %0d: leaving service at the lift counts once", counters[1][LBS_CNT_LOCK_LOST]
           ));
    end
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_LOCK_LOST, 32'h1 << LBS_IRQ_LOCK_LOST);

    // Programmed again, it rejoins and the kept packets come out
    irq_expect = -1;
    for (int c = 0; c < 8; c++) thresholds[c] = 1000;
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    cold_start(0);
    run_traffic(1500);
    drain(4000, 60000);
    read_counters(2);
    baseline_losses(reg_rise + LIFT_MIN - 2, reg_rise + LIFT_MAX + 4 + 2 * fab_lambda,
                    uncounted_choices);
    $display("packets the baselines leave uncounted: %p", uncounted_choices);
    account(-1, 2, 0, "after the register reset", 1);
  endtask
