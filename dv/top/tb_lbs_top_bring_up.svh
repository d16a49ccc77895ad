  // Bring-up, traffic runs, drains and the closing checks of the account, service and sequences

  int unsigned thresholds[8];
  int unsigned flush_timeout = 64;
  logic [31:0] irq_enable = '0;

  task automatic configure();
    reg_write(LBS_REG_NODE_ID, node_id);
    reg_write(LBS_REG_LAMBDA, fab_lambda);
    reg_write(LBS_REG_COLD_FRAME, (cold_epoch << LBS_COLD_FRAME_EPOCH_LSB) | frame_len);
    for (int c = 0; c < 8; c++) reg_write(LBS_REG_THRESH0 + 16'(4 * c), thresholds[c]);
    reg_write(LBS_REG_FLUSH_TIMEOUT, flush_timeout);
    reg_write(LBS_REG_CLASS_STRICT, 8'(rng.below(256)));
    reg_write(LBS_REG_QUANTUM_LO, {
              8'(rng.range(1, 4)), 8'(rng.range(1, 4)), 8'(rng.range(1, 4)), 8'(rng.range(1, 4))});
    reg_write(LBS_REG_QUANTUM_HI, {
              8'(rng.range(1, 4)), 8'(rng.range(1, 4)), 8'(rng.range(1, 4)), 8'(rng.range(1, 4))});
    reg_write(LBS_REG_IRQ_ENABLE, irq_enable);
    exp_cold_len   = frame_len;
    exp_cold_epoch = cold_epoch;
  endtask

  // Random row, with entries this node serves as its own intermediate and entries that must stay
  // masked because their output or intermediate is not up
  task automatic load_table(int table_index, int unsigned length, int unsigned epoch,
                            bit mark_ready);
    int unsigned count;
    count = 0;
    for (int p = 0; p < length; p++) begin
      int unsigned entry;
      if (self_position(p) && (rng.percent(70) || (count == 0 && p + N >= length))) begin
        entry = (1 << LBS_TABLE_VALID_LSB) | node_id;
        count++;
      end else if (rng.percent(60)) begin
        entry = (1 << LBS_TABLE_VALID_LSB) | rng.below(N);
      end else begin
        entry = rng.below(N);
      end
      reg_write((table_index == 0 ? LBS_TABLE0_BASE : LBS_TABLE1_BASE) + 16'(4 * p), entry);
    end
    reg_write(table_index == 0 ? LBS_REG_TABLE0_CFG : LBS_REG_TABLE1_CFG,
              (32'(mark_ready) << LBS_TABLE0_CFG_READY_LSB) | epoch);
  endtask

  function automatic int unsigned self_entries(int table_index, int unsigned length);
    int unsigned count;
    count = 0;
    for (int p = 0; p < length; p++) begin
      if (self_position(
              p
          ) && exp_table[table_index][p][LBS_TABLE_VALID_LSB] &&
              exp_table[table_index][p][4:0] == node_id) begin
        count++;
      end
    end
    return count;
  endfunction

  // Cold start as timing master
  task automatic cold_start(bit reset_flag);
    logic [31:0] status;
    longint limit;
    longint base;
    exp_reset_flag = reset_flag;
    sync_first = -1;
    service_first = -1;
    tl_valid = 0;
    tl_prev_valid = 0;
    cold_check_pending = 1;
    served.delete();
    launched_word.delete();
    service_period++;
    if (!era_first_period.exists(era_of(cyc()))) era_first_period[era_of(cyc())] = service_period;
    fab_marker = 1;
    fab_loop   = 1;
    reg_write(LBS_REG_CTRL, (1 << LBS_CTRL_ENABLE_LSB) | (1 << LBS_CTRL_MASTER_LSB));
    quiet_to = apb_done_cycle;
    base = apb_done_cycle;
    if (dp_rise > dp_fall && dp_rise + LIFT_MAX + INIT_LIMIT + 2 * (2 * N + fab_lambda + 4) > base)
    begin
      base = dp_rise + LIFT_MAX + INIT_LIMIT + 2 * (2 * N + fab_lambda + 4);
    end
    // Generous, since the time to marker lock has no stated bound
    limit = base + 2 * (6 * N + 2 * fab_lambda + 32);
    while (service_first < 0) begin
      @(posedge clk);
      if (cyc() > limit) begin
        fail("cold_start", $sformatf(
             "not in service by cycle %0d (syncing from %0d)", limit, sync_first));
        report_status();
        $fatal(1, "bring-up failed");
      end
    end
    if (sync_first < 0 || service_first - sync_first < 2 * N) begin
      fail("cold_start", $sformatf(
           "syncing from cycle %0d, in service from %0d", sync_first, service_first));
    end
    wait_cycles(4);
    shadow[reg_index(LBS_REG_CTRL)] = 1 << LBS_CTRL_ENABLE_LSB;
    reg_check(LBS_REG_CTRL, 1 << LBS_CTRL_ENABLE_LSB);
    read_node_status(status);
    if (status[1:0] != 2 || !status[LBS_NODE_STATUS_INIT_DONE_LSB] ||
        !status[LBS_NODE_STATUS_TX_ENABLE_LSB]) begin
      fail("node_status", $sformatf("NODE_STATUS %h in service", status));
    end
    $display("cycle %0d: in service (syncing from %0d, in service from %0d)", cyc(), sync_first,
             service_first);
  endtask

  // The input role starts at a frame boundary after the entry to service
  task automatic wait_input_enable();
    logic [31:0] status;
    longint limit;
    limit = cyc() + 2 * frame_len * (8 + (fab_lambda + 16) / N);
    do begin
      read_node_status(status);
      if (cyc() > limit) begin
        fail("input_enable", $sformatf("NODE_STATUS %h: input role not on", status));
        return;
      end
    end while (!status[LBS_NODE_STATUS_INPUT_ENABLE_LSB]);
  endtask

  task automatic report_status();
    logic [31:0] value;
    reg_read(LBS_REG_NODE_STATUS, value);
    $display("NODE_STATUS %h", value);
    reg_read(LBS_REG_TABLE_STATUS, value);
    $display("TABLE_STATUS %h", value);
  endtask

  task automatic run_traffic(int unsigned cycles);
    traffic_on = 1;
    wait_cycles(cycles);
    traffic_on = 0;
  endtask

  // Packets of this era not yet delivered, of one class or of all (-1)
  function automatic int outstanding(int class_index = -1);
    int count;
    count = 0;
    foreach (npkts[n]) begin
      if ((class_index < 0 || npkts[n].flow == class_index) && npkts[n].era == era_of(
              cyc()
          ) && npkts[n].complete && !npkts[n].malformed && !npkts[n].delivered) begin
        count++;
      end
    end
    return count;
  endfunction

  // Stops the traffic and waits until nothing more comes out
  task automatic drain(int unsigned quiet_cycles, int unsigned limit);
    longint last;
    int unsigned idle;
    longint start;
    traffic_on = 0;
    start = cyc();
    while (send_queue.size() != 0 || ingress_busy) begin
      @(posedge clk);
      if (cyc() - start > limit) begin
        fail("ingress_stuck", "ingress did not drain");
        return;
      end
    end
    sink_ready = 100;
    sink_stall_until = -1;
    idle = 0;
    last = delivered_total;
    while (outstanding() != 0 && idle < quiet_cycles && cyc() - start < limit) begin
      @(posedge clk);
      if (delivered_total != last) begin
        last = delivered_total;
        idle = 0;
      end else idle++;
    end
    wait_cycles(2 * flush_timeout + 64);
  endtask

  // Packets lost in the cells before a flow's first one at reassembly are counted nowhere. A test
  // that loses such cells lists here every total that the timing rules allow, else it is 0.
  longint uncounted_choices[$];

  // Totals of packets counted nowhere that the baselines allow. A flow with no cell at reassembly
  // before the loss takes its baseline from its first cell after it, and the packets ended in
  // the cells before that one (the cell's end count) are not counted. Cells that arrive in
  // [edge_from, edge_to] may or may not find the node in service, so both outcomes are allowed.
  function automatic void baseline_losses(longint edge_from, longint edge_to,
                                          ref longint totals[$]);
    totals.delete();
    totals.push_back(0);
    for (int unsigned class_index = 0; class_index < C; class_index++) begin
      longint options[$];
      longint sums[$];
      int early;
      int near;
      int late;
      early = -1;
      near  = -1;
      late  = -1;
      foreach (arrivals[n]) begin
        if (arrivals[n].flow != class_index) continue;
        if (arrivals[n].cycle < edge_from) begin
          if (early < 0) early = n;
        end else if (arrivals[n].cycle <= edge_to) begin
          if (near < 0) near = n;
        end else if (late < 0) late = n;
      end
      if (early >= 0) options.push_back(arrivals[early].ends);
      else begin
        if (near >= 0) options.push_back(arrivals[near].ends);
        if (late >= 0) options.push_back(arrivals[late].ends);
        else options.push_back(outstanding(class_index));
      end
      foreach (totals[m]) begin
        foreach (options[o]) begin
          if (!(totals[m] + options[o] inside {sums})) sums.push_back(totals[m] + options[o]);
        end
      end
      totals = sums;
    end
  endfunction

  // Every packet taken from cycle from on must be delivered or counted as dropped or lost.
  // With flushed_at_input the packets of a flush are taken from CNT_FLUSHED_PKTS, not from
  // CNT_LOST_PKTS. The output counts a flush only for a flow whose context already has a baseline
  // and only modulo 64 ends, so a backlog flush can lose more packets there than it counts. The
  // test must then have no other source of gaps.
  task automatic account(int base, int final_index, longint from, string where, bit loss_only = 0,
                         bit flushed_at_input = 0);
    longint unsigned delta[LBS_NUM_COUNTERS];
    longint taken;
    longint missing;
    longint delivered;
    longint counted;
    logic [31:0] free;
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      delta[n] = counters[final_index][n];
      if (base >= 0) delta[n] -= counters[base][n];
    end
    taken = 0;
    missing = 0;
    delivered = 0;
    foreach (npkts[n]) begin
      if (npkts[n].era == era_of(cyc()) && npkts[n].complete && npkts[n].first_cycle >= from) begin
        taken++;
        if (!npkts[n].delivered) missing++;
        else delivered++;
      end
    end
    counted = delta[LBS_CNT_DROP_THRESH] + delta[LBS_CNT_DROP_RESERVE] + delta[LBS_CNT_MALFORMED] +
        delta[flushed_at_input ? LBS_CNT_FLUSHED_PKTS : LBS_CNT_LOST_PKTS] + delta[LBS_CNT_PURGED] +
        delta[LBS_CNT_ABORTED] + delta[LBS_CNT_OVERFLOW_DROP] + delta[LBS_CNT_EGRESS_LOST];
    if (!loss_only && taken != delta[LBS_CNT_PKT_ACCEPTED] + delta[LBS_CNT_DROP_THRESH] +
        delta[LBS_CNT_DROP_RESERVE] + delta[LBS_CNT_MALFORMED]) begin
      fail("account_ingress", $sformatf(
           "%s: %0d packets taken, counters account for %0d",
           where,
           taken,
           delta[LBS_CNT_PKT_ACCEPTED] +
                                        delta[LBS_CNT_DROP_THRESH] + delta[LBS_CNT_DROP_RESERVE] +
                                        delta[LBS_CNT_MALFORMED]
           ));
    end
    if (uncounted_choices.size() == 0) uncounted_choices.push_back(0);
    if (!(missing - counted inside {uncounted_choices})) begin
      fail("account_loss", $sformatf(
           "%s: %0d packets missing at egress, counters account for %0d, uncounted may be %p",
           where,
           missing,
           counted,
           uncounted_choices
           ));
    end
    if (!loss_only && delivered != delta[LBS_CNT_PKT_SENT]) begin
      fail("account_egress", $sformatf(
           "%s: %0d packets delivered, PKT_SENT counts %0d",
           where,
           delivered,
           delta[LBS_CNT_PKT_SENT]
           ));
    end
    reg_read(LBS_REG_VOQ_FREE, free);
    if (free != CFG.voq_cells) fail("account_voq", $sformatf("%s: VOQ_FREE %0d", where, free));
    reg_read(LBS_REG_EGRESS_FREE, free);
    if (free != CFG.egress_chunks) begin
      fail("account_egress_free", $sformatf("%s: EGRESS_FREE %0d", where, free));
    end
    $display("%s: %0d packets taken, %0d delivered, %0d dropped or lost and counted", where, taken,
             delivered, missing);
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      if (delta[n] != 0) $display("  counter %0d: %0d", n, delta[n]);
    end
  endtask

  // Every whole frame of match slots in [from, to] serves the table's own entries exactly once
  task automatic check_service(int epoch, int unsigned expected, longint from, longint to,
                               int unsigned length, longint epoch_slot);
    int frames;
    frames = 0;
    for (longint frame = 0; epoch_slot + (frame + 1) * length <= to; frame++) begin
      longint key;
      longint count;
      if (epoch_slot + frame * length < from) continue;
      key   = (longint'(epoch) << 40) | frame;
      count = served.exists(key) ? served[key] : 0;
      frames++;
      if (count != expected) begin
        fail("backlog_service", $sformatf(
             "epoch %0d frame %0d served %0d cells, the table has %0d entries for this node",
             epoch,
             frame,
             count,
             expected
             ));
      end
    end
    if (frames < 3) fail("backlog_service", $sformatf("only %0d whole frames checked", frames));
    $display("epoch %0d: %0d backlogged frames served %0d cells each", epoch, frames, expected);
  endtask

  // Per flow in match order, sequence numbers step by one and end counts by the cell's ends. Both
  // start at 0 after a datapath reset, and a flush or a stay out of service may skip ahead.
  task automatic check_sequences();
    launch_t by_flow[int unsigned][$];
    int checked;
    checked = 0;
    foreach (launches[n]) by_flow[launches[n].flow].push_back(launches[n]);
    foreach (by_flow[flow]) begin
      launch_t list[$];
      bit flushed;
      list = by_flow[flow];
      flushed = flow_flushed.exists(flow);
      list.sort() with (item.era * 64'h1_0000_0000_0000 + item.period * 64'h1_0000_0000 + item.t);
      for (int n = 0; n < list.size(); n++) begin
        bit first_of_era;
        bit first_of_period;
        int unsigned want_seq;
        int unsigned want_ends;
        first_of_era = n == 0 || list[n].era != list[n-1].era;
        first_of_period = !first_of_era && list[n].period != list[n-1].period;
        checked++;
        if (first_of_era) begin
          // Cells dropped from the launch table on leaving service use up numbers, and so do
          // cells flushed before the flow's first launch
          if ((list[n].seq != 0 || list[n].ends != 0) && !flushed &&
              list[n].period == era_first_period[list[n].era]) begin
            fail("seq_start", $sformatf(
                 "class %0d: first cell after reset has seq %0d ends %0d",
                 flow,
                 list[n].seq,
                 list[n].ends
                 ));
          end
          continue;
        end
        want_seq  = (list[n-1].seq + 1) % 4096;
        want_ends = (list[n-1].ends + list[n-1].cell_ends) % 64;
        if (list[n].seq == want_seq && list[n].ends == want_ends) continue;
        if ((first_of_period || flow_flushed.exists(
                flow
            )) && ((list[n].seq - want_seq) % 4096) < 2048)
          continue;
        fail("seq_order", $sformatf(
             "class %0d: match slot %0d has seq %0d ends %0d after seq %0d ends %0d (+%0d ends)",
             flow,
             list[n].t,
             list[n].seq,
             list[n].ends,
             list[n-1].seq,
             list[n-1].ends,
             list[n-1].cell_ends
             ));
      end
    end
    $display("sequence numbers: %0d launched cells checked", checked);
  endtask
