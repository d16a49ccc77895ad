  // Register resets against the configuration that the datapath reads: old values stop_at the
  // isolation lifts, reset values from that edge on

  // BvN tables as loaded, with the signature and the selector's picks worked out from the
  // specification
  int unsigned bvn_weight_of[2][$];
  logic [31:0] bvn_word_of[2][$];
  int unsigned bvn_frame_of[2];
  logic [31:0] bvn_excl_of[2];
  logic [31:0] bvn_sig_of[2];
  int unsigned bvn_epoch_of[2];

  function automatic int unsigned stratum_of(int unsigned weight);
    int unsigned s;
    s = 0;
    while (s < 15 && (longint'(1) << (s + 1)) <= weight) s++;
    return s;
  endfunction

  // Entry picked at every position of a BvN frame, -1 where the intermediate is excluded
  function automatic void bvn_picks(int unsigned weights[$], logic [31:0] excluded,
                                    int unsigned frame, ref int picks[$]);
    longint credit[16];
    longint total[16];
    int unsigned first[16];
    int unsigned count[16];
    int unsigned pointer[16];
    int unsigned round_number[16];
    bit second[16];
    longint sum;
    for (int s = 0; s < 16; s++) begin
      credit[s] = 0;
      total[s] = 0;
      first[s] = 0;
      count[s] = 0;
      pointer[s] = 0;
      round_number[s] = 0;
      second[s] = 0;
    end
    sum = 0;
    foreach (weights[h]) begin
      int unsigned s;
      s = stratum_of(weights[h]);
      if (count[s] == 0) first[s] = h;
      count[s]++;
      total[s] += weights[h];
      sum += weights[h];
    end
    picks.delete();
    for (int unsigned p = 0; p < frame; p++) begin
      int unsigned j;
      int unsigned best;
      int unsigned h;
      longint e;
      longint span;
      bit advance;
      j = (N - p % N) % N;
      if (excluded[j]) begin
        picks.push_back(-1);
        continue;
      end
      for (int s = 0; s < 16; s++) credit[s] += total[s];
      best = 0;
      for (int s = 1; s < 16; s++) if (credit[s] >= credit[best]) best = s;
      credit[best] -= sum;
      h = first[best] + pointer[best];
      picks.push_back(h);
      span = longint'(1) << best;
      e = longint'(weights[h]) - span;
      advance = 0;
      if (second[best]) begin
        second[best] = 0;
        advance = 1;
      end else if ((longint'(round_number[best]) * e) % span + e >= span) second[best] = 1;
      else advance = 1;
      if (advance) begin
        pointer[best]++;
        if (pointer[best] == count[best]) begin
          pointer[best] = 0;
          round_number[best] = (round_number[best] + 1) % span;
        end
      end
    end
  endfunction

  // The worked examples of the selector and the signature
  function automatic void bvn_examples();
    int picks[$];
    int expected[$];
    byte unsigned stream[$];
    bvn_picks('{3, 2, 2, 1}, 32'h0, 8, picks);
    expected = '{0, 1, 2, 0, 3, 0, 1, 2};
    if (picks != expected) fail("tb", $sformatf("selector model gives %p", picks));
    if (N == 4) begin
      bvn_picks('{2, 2, 1, 1}, 32'h8, 8, picks);
      expected = '{0, -1, 2, 1, 0, -1, 3, 1};
      if (picks != expected) fail("tb", $sformatf("selector model with node 3 out gives %p", picks));
    end
    for (int h = 0; h < 4; h++) push_word(stream, {6'b0, 10'(h), 16'(h == 0 ? 2 : (h == 3 ? 0 : 1))});
    push_word(stream, 32'h0);
    push_word(stream, 32'h8);
    if (crc_bzip2(stream) != 32'hc0ab_a6ae) fail("tb", "signature model misses the example");
  endfunction

  function automatic logic [15:0] bank_cfg(int b);
    return b ? LBS_REG_TABLE1_CFG : LBS_REG_TABLE0_CFG;
  endfunction

  function automatic logic [31:0] bvn_cfg_word(int b);
    return (32'(bvn_weight_of[b].size()) << LBS_TABLE0_CFG_ENTRIES_LSB) |
        (32'h1 << LBS_TABLE0_CFG_MODE_LSB) | (32'h1 << LBS_TABLE0_CFG_READY_LSB) |
        32'(bvn_epoch_of[b]);
  endfunction

  function automatic logic [31:0] node_mask();
    return (N == 32) ? 32'hffff_ffff : ((32'h1 << N) - 1);
  endfunction

  // Signature and own picks of the table held for bank b
  function automatic void bvn_expect(int b);
    byte unsigned stream[$];
    int picks[$];
    foreach (bvn_word_of[b][h]) begin
      push_word(stream, {6'b0, bvn_word_of[b][h][LBS_TABLE_BVN_ID_LSB+:10], bvn_word_of[b][h][15:0]});
    end
    push_word(stream, bvn_excl_of[b] & node_mask());
    push_word(stream, bvn_frame_of[b]);
    bvn_sig_of[b] = crc_bzip2(stream);
    bvn_picks(bvn_weight_of[b], bvn_excl_of[b], bvn_frame_of[b], picks);
    bvn_use[b].delete();
    foreach (picks[p]) begin
      logic [31:0] word;
      if (picks[p] < 0) begin
        bvn_use[b].push_back(0);
        continue;
      end
      word = bvn_word_of[b][picks[p]];
      bvn_use[b].push_back(word[LBS_TABLE_BVN_VALID_LSB] &&
                          word[LBS_TABLE_BVN_OUT_LSB+:5] == node_id);
    end
  endfunction

  // A random table of the given size for bank b, with most entries served by this node itself, and
  // its window words written
  task automatic bvn_load(int b, int unsigned entries, int unsigned frame, logic [31:0] excluded,
                          int unsigned epoch);
    int unsigned sum;
    int unsigned left;
    int unsigned d;
    d = 0;
    for (int n = 0; n < N; n++) if (excluded[n]) d++;
    sum  = frame / N * (N - d);
    left = sum - entries;
    bvn_weight_of[b].delete();
    bvn_word_of[b].delete();
    for (int h = 0; h < entries; h++) begin
      int unsigned extra;
      extra = (h == entries - 1) ? left : rng.below(2 * left / (entries - h) + 1);
      if (extra > left) extra = left;
      left -= extra;
      bvn_weight_of[b].push_back(1 + extra);
    end
    bvn_weight_of[b].rsort();
    foreach (bvn_weight_of[b][h]) begin
      logic [31:0] word;
      bit own;
      own  = rng.percent(75);
      word = (32'(rng.below(1024)) << LBS_TABLE_BVN_ID_LSB) |
          (32'(own || rng.percent(50)) << LBS_TABLE_BVN_VALID_LSB) |
          (32'(own ? node_id : rng.below(N)) << LBS_TABLE_BVN_OUT_LSB) | 32'(bvn_weight_of[b][h] - 1);
      bvn_word_of[b].push_back(word);
      reg_write((b ? LBS_TABLE1_BASE : LBS_TABLE0_BASE) + 16'(4 * h), word);
    end
    bvn_frame_of[b] = frame;
    bvn_excl_of[b]  = excluded;
    bvn_epoch_of[b] = epoch;
    bvn_expect(b);
    reg_write(b ? LBS_REG_TABLE1_BVN : LBS_REG_TABLE0_BVN, frame);
    reg_write(b ? LBS_REG_TABLE1_EXCL : LBS_REG_TABLE0_EXCL, excluded);
  endtask

  // Waits for the check of bank b and compares its outcome with the cause and signature expected
  task automatic bvn_judge(string what, int b, int unsigned cause, logic [31:0] signature);
    logic [31:0] status;
    logic [31:0] causes;
    logic [31:0] sig;
    longint start;
    int unsigned limit;
    start = cyc();
    limit = 4 * (CFG.bvn_entries + 70) + 2000;
    do begin
      reg_read(LBS_REG_TABLE_STATUS, status);
      if (cyc() - start > limit) begin
        fail("bvn_check", $sformatf("%s: check of bank %0d still running", what, b));
        break;
      end
    end while (status[LBS_TABLE_STATUS_CHECKING_LSB+b]);
    reg_read(LBS_REG_TABLE_CAUSE, causes);
    reg_read(b ? LBS_REG_TABLE1_SIG : LBS_REG_TABLE0_SIG, sig);
    if (status[LBS_TABLE_STATUS_READY_LSB+b] != (cause == 0) ||
        ((causes >> (b ? LBS_TABLE_CAUSE_CAUSE1_LSB : LBS_TABLE_CAUSE_CAUSE0_LSB)) & 7) != cause ||
        sig !== (cause == 0 ? signature : 32'h0)) begin
      fail("bvn_check", $sformatf(
           "%s: bank %0d gives TABLE_STATUS %h TABLE_CAUSE %h signature %h, expected cause %0d signature %h",
           what,
           b,
           status,
           causes,
           sig,
           cause,
           cause == 0 ? signature : 32'h0
           ));
    end
  endtask

  // Every own match slot from first_slot whose pick this node serves, launched in an even cycle up
  // to last_cycle, went out; returns how many were due from from_cycle on
  function automatic int check_bvn_served(string what, int b, longint epoch_slot,
                                          longint first_slot, longint from_cycle,
                                          longint last_cycle);
    int due;
    int late_due;
    int missing;
    due = 0;
    late_due = 0;
    missing = 0;
    for (longint t = first_slot; ; t++) begin
      longint launch_slot;
      longint launch_cycle;
      longint pos;
      if ((t + node_id) % N != 0 || t < epoch_slot) continue;
      launch_slot = t + L_SLOTS;
      while (launch_slot % N != 0) launch_slot++;
      launch_cycle = tl_cycle + 2 * (launch_slot - tl_slot);
      if (launch_cycle > last_cycle) break;
      pos = (t - epoch_slot) % bvn_frame_of[b];
      if (!bvn_use[b][pos]) continue;
      due++;
      if (launch_cycle >= from_cycle) late_due++;
      if (!launched_t.exists(t)) begin
        if (missing == 0) begin
          fail("bvn_served", $sformatf(
               "%s: match slot %0d (position %0d, launch cycle %0d) sent no cell",
               what,
               t,
               pos,
               launch_cycle
               ));
        end
        missing++;
      end
    end
    $display("%s: %0d own match slots due up to cycle %0d, %0d of them from cycle %0d, %0d missing",
             what, due, last_cycle, late_due, from_cycle, missing);
    return late_due;
  endfunction

  // The first access after a register reset and those right behind it: the check results,
  // ready bits and signatures read as reset, and nothing of a check cut by the reset shows later
  string preg_first = "";
  int unsigned preg_refusals = 0;

  task automatic preg_first_access();
    logic [31:0] data;
    logic [31:0] mask;
    logic slverr;
    mask = (32'h3 << LBS_TABLE_STATUS_READY_LSB) | (32'h3 << LBS_TABLE_STATUS_CHECKING_LSB);
    case (preg_first)
      "status": begin
        apb_access(0, LBS_REG_TABLE_STATUS, 32'h0, 4'h0, data, slverr);
        if ((data & mask) !== 32'h0) begin
          fail("preg_first", $sformatf("TABLE_STATUS %h in the first access", data));
        end
      end
      "cause": begin
        apb_access(0, LBS_REG_TABLE_CAUSE, 32'h0, 4'h0, data, slverr);
        if (data !== 32'h0) fail("preg_first", $sformatf("TABLE_CAUSE %h in the first access", data));
      end
      "sig0", "sig1": begin
        apb_access(0, preg_first == "sig1" ? LBS_REG_TABLE1_SIG : LBS_REG_TABLE0_SIG, 32'h0, 4'h0,
                   data, slverr);
        if (data !== 32'h0) begin
          fail("preg_first", $sformatf("%s signature %h in the first access", preg_first, data));
        end
      end
      default: begin
        // The write of READY starts a check at once, on the reset configuration of the bank
        apb_access(1, LBS_REG_TABLE0_CFG, bvn_cfg_word(0), 4'hf, data, slverr);
        shadow[reg_index(LBS_REG_TABLE0_CFG)] = bvn_cfg_word(0) & LBS_REG_MASKS[reg_index(
            LBS_REG_TABLE0_CFG
        )];
        exp_table_ready[0] = 1;
        exp_table_epoch[0] = bvn_epoch_of[0];
      end
    endcase
    if (slverr !== 1'b0) fail("preg_first", $sformatf("first access (%s) refused", preg_first));
    $display("register reset from cycle %0d to %0d; first access (%s) done in cycle %0d", reg_fall,
             reg_rise, preg_first, apb_done_cycle);
    if (apb_done_cycle < reg_rise + LIFT_MIN ||
        apb_done_cycle > reg_rise + LIFT_MAX + FIRST_READY_SLACK) begin
      fail("first_access", $sformatf("access waiting through the reset done in cycle %0d",
                                     apb_done_cycle));
    end

    // Right behind it
    if (preg_first == "ready") begin
      reg_read(LBS_REG_TABLE_STATUS, data);
      if ((data & mask) !== (32'h1 << LBS_TABLE_STATUS_CHECKING_LSB)) begin
        fail("preg_first", $sformatf("TABLE_STATUS %h right after READY was written", data));
      end
    end else begin
      reg_check(LBS_REG_TABLE_STATUS, 32'h0, mask);
      reg_check(LBS_REG_TABLE_CAUSE, 32'h0);
    end
    reg_check(LBS_REG_TABLE1_SIG, 32'h0);
    reg_check(LBS_REG_TABLE0_SIG, 32'h0);
    reg_check(LBS_REG_TABLE1_CFG, 32'h0);
    reg_check(LBS_REG_TABLE0_BVN, 32'h0);
    reg_check(LBS_REG_TABLE1_BVN, 32'h0);
    reg_check(LBS_REG_TABLE0_EXCL, 32'h0);
    reg_check(LBS_REG_TABLE1_EXCL, 32'h0);
    if (preg_first == "ready") begin
      // T_b reads 0 after the reset, so the check refuses the table by its length
      bvn_judge("READY written in the first access", 0, 2, 32'h0);
      preg_refusals++;
      counter_check(LBS_CNT_TABLE_REFUSED, preg_refusals, "check of the first access");
      reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TABLE_REFUSED,
                32'h1 << LBS_IRQ_TABLE_REFUSED);
      reg_write(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TABLE_REFUSED);
    end else begin
      reg_check(LBS_REG_TABLE0_CFG, 32'h0);
      counter_check(LBS_CNT_TABLE_REFUSED, 0, "after the register reset");
    end

    // Long enough for any check cut by the reset to have ended
    begin
      longint stop_at;
      logic [31:0] causes;
      stop_at = cyc() + 2 * (CFG.bvn_entries + 70);
      while (cyc() < stop_at) begin
        reg_read(LBS_REG_TABLE_STATUS, data);
        reg_read(LBS_REG_TABLE_CAUSE, causes);
        if ((data & mask) !== 32'h0 || causes !== (preg_first == "ready" ? 32'h2 : 32'h0)) begin
          fail("preg_stale", $sformatf("TABLE_STATUS %h TABLE_CAUSE %h after the reset", data,
                                       causes));
          break;
        end
      end
      reg_check(LBS_REG_TABLE0_SIG, 32'h0);
      reg_check(LBS_REG_TABLE1_SIG, 32'h0);
    end
  endtask

  // After both resets, with traffic still offered: every register reads as on an idle node but
  // for the counters, the buffer and the interrupt state that the traffic moves
  task automatic preg_idle_check();
    for (int n = 0; n < LBS_NUM_REGS; n++) begin
      logic [31:0] expected;
      logic [31:0] mask;
      logic [31:0] data;
      logic [15:0] addr;
      addr = LBS_REG_ADDRS[n];
      if (addr == LBS_REG_VOQ_FREE || addr == LBS_REG_EGRESS_FREE ||
          addr == LBS_REG_IRQ_STATUS) begin
        continue;
      end
      void'(idle_value(n, 32'h0, expected, mask));
      if (addr == LBS_REG_CIOQ_STATUS) mask = 32'h1 << LBS_CIOQ_STATUS_ACTIVE_LSB;
      if (addr == LBS_REG_TABLE_CAUSE && preg_first == "ready") expected = 32'h2;
      reg_read(addr, data);
      if ((data & mask) !== (expected & mask)) begin
        fail("reg_reset", $sformatf(
             "after both resets: register %h reads %h, expected %h (mask %h)",
             addr,
             data,
             expected,
             mask
             ));
      end
    end
  endtask

  // Bring-up on a frame table, table A checked in bank 1 and switched to, backlog to the node
  // itself, and a frame of BvN service; returns the epoch's first slot
  int unsigned bvn_len_a;
  int unsigned bvn_len_b;

  task automatic preg_bvn_service(output longint epoch_slot);
    logic [31:0] status;
    int unsigned epoch_a;
    logic [31:0] excluded;
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    bvn_examples();
    for (int c = 0; c < 8; c++) thresholds[c] = rng.range(64, 200);
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    cold_start(1);
    full_from = cyc() + 2;
    wait_input_enable();

    // Table A, maybe with an excluded intermediate other than this node
    epoch_a = (cold_epoch + 1) % 16;
    excluded = 32'h0;
    if (rng.percent(50)) excluded = 32'h1 << ((node_id + 1 + rng.below(N - 1)) % N);
    begin
      int unsigned uses;
      int unsigned most;
      uses = bvn_len_a / N * (excluded == 0 ? N : N - 1);
      most = uses / 2 < CFG.bvn_entries ? uses / 2 : CFG.bvn_entries;
      bvn_load(1, rng.range(most / 2, most), bvn_len_a, excluded, epoch_a);
    end
    reg_write(LBS_REG_TABLE1_CFG, bvn_cfg_word(1));
    bvn_judge("table A", 1, 0, bvn_sig_of[1]);
    bvn_mode[1] = 1;
    $display("table A: %0d entries, T_b %0d, X %h, epoch %0d, signature %h",
             bvn_weight_of[1].size(), bvn_len_a, excluded, epoch_a, bvn_sig_of[1]);

    backlog(240, 1000);
    switch_and_wait(epoch_a, bvn_len_a);
    reg_read(LBS_REG_TABLE_STATUS, status);
    if (status[LBS_TABLE_STATUS_ACTIVE_LSB] !== 1'b1 ||
        status[LBS_TABLE_STATUS_ACTIVE_VALID_LSB] !== 1'b1 ||
        status[LBS_TABLE_STATUS_MODE_LSB+:2] !== 2'd1) begin
      fail("bvn_active", $sformatf("TABLE_STATUS %h after the switch to table A", status));
    end
    epoch_slot = tl_epoch_slot;
    sig_expect = bvn_sig_of[1];
    sig_check_from = cyc() + 2;
    sig_check_to = FOREVER;
    wait_cycles(2 * bvn_len_a);
  endtask

  // Reset pattern: preset_n alone, or with rst_n overlapping it in one of three orders. The
  // cycles are those in which preset_n falls and rises and rst_n falls and rises.
  int preg_overlap = -1;
  longint preg_at[4];

  task automatic preg_drive_resets(longint base, int unsigned hold);
    int unsigned dp_hold;
    int unsigned lead;
    dp_hold = rng.range(4, 80);
    case (preg_overlap)
      0: begin
        lead = rng.below(hold);
        preg_at = '{base, base + hold, base + lead, base + lead + dp_hold};
      end
      1: begin
        lead = rng.below(dp_hold);
        preg_at = '{base + lead, base + lead + hold, base, base + dp_hold};
      end
      2: preg_at = '{base + dp_hold, base + dp_hold + hold, base, base + dp_hold};
      default: preg_at = '{base, base + hold, -1, -1};
    endcase
    $display("resets: preset_n low in cycles %0d to %0d, rst_n low in cycles %0d to %0d",
             preg_at[0], preg_at[1] - 1, preg_at[2], preg_at[3] - 1);
    fork
      begin
        longint top;
        top = preg_at[1] > preg_at[3] ? preg_at[1] : preg_at[3];
        while (cyc() < top) begin
          longint next;
          next = cyc() + 1;
          if (next == preg_at[2]) dp_reset_assert();
          if (next == preg_at[3]) dp_reset_release();
          if (next == preg_at[0]) begin
            reg_reset_assert();
            irq_expect = -1;
          end
          if (next == preg_at[1]) reg_reset_release();
          @(posedge clk);
        end
      end
    join_none
  endtask

  function automatic longint earlier(longint a, longint b);
    return (b >= 0 && b < a) ? b : a;
  endfunction

  // Cases 1 to 3: a check of table B running in bank 0 at the reset, table A in service
  task automatic test_preg_bvn();
    longint epoch_slot;
    longint first_slot;
    longint base;
    longint end_cycle;
    longint dp_iso;
    longint power_on;
    longint last_rise;
    int unsigned hold;
    int unsigned gap;
    int unsigned epoch_b;
    int due;
    logic [31:0] word;
    void'($value$plusargs("preg_overlap=%d", preg_overlap));
    if (!$value$plusargs("preg_first=%s", preg_first)) begin
      string choices[5] = '{"status", "cause", "sig0", "sig1", "ready"};
      preg_first = choices[rng.below(5)];
    end
    bvn_len_a = (frame_len * 8 > CFG.max_frame) ? CFG.max_frame : frame_len * 8;
    bvn_len_b = 2 * CFG.bvn_entries;
    preg_bvn_service(epoch_slot);
    first_slot = slot_of(cyc()) + 2;

    // Table B in bank 0, whose READY write comes gap cycles before preset_n falls
    epoch_b = (cold_epoch + 2) % 16;
    reg_write(LBS_REG_TABLE0_CFG, 32'h0);
    bvn_load(0, CFG.bvn_entries, bvn_len_b, 32'h0, epoch_b);
    hold = rng.range(hold_min, hold_max);
    gap = rng.range(1, 12);
    void'($value$plusargs("preg_gap=%d", gap));
    reg_write(LBS_REG_TABLE0_CFG, bvn_cfg_word(0));
    bvn_mode[0] = 1;
    base = apb_done_cycle + gap;
    $display("READY of bank 0 accepted in cycle %0d, first reset %0d cycles later; first access %s",
             apb_done_cycle, gap, preg_first);
    preg_drive_resets(base, hold);

    // The node serves up to the lift, or up to the isolation of a datapath reset before it. When
    // the two lows overlap, the second fall is a power-on and stops the port in its own cycle.
    dp_iso = preg_at[2] >= 0 ? preg_at[2] + ISOLATED_AFTER : -1;
    power_on = -1;
    if (preg_at[2] >= 0 && preg_at[2] < preg_at[1] && preg_at[0] < preg_at[3]) begin
      power_on = preg_at[0] > preg_at[2] ? preg_at[0] : preg_at[2];
      $display("resets overlap: power-on in cycle %0d", power_on);
    end
    end_cycle = earlier(preg_at[1] + LIFT_MIN - 1, dp_iso >= 0 ? dp_iso - 2 : -1);
    end_cycle = earlier(end_cycle, power_on >= 0 ? power_on - 1 : -1);
    sig_check_to = end_cycle;
    full_to = earlier(preg_at[1] + LIFT_MIN - 1, preg_at[2] >= 0 ? preg_at[2] - 1 : -1);
    full_to = earlier(full_to, power_on >= 0 ? power_on - 1 : -1);
    quiet_from = earlier(earlier(preg_at[1] + LIFT_MAX + 4, dp_iso), power_on);
    quiet_to = FOREVER;
    sos_quiet_from = 0;

    // The first access waits through the reset
    wait_until(preg_at[0] + ISOLATED_AFTER);
    apb.timeout_cycles = 4 * INIT_LIMIT + 1000;
    preg_first_access();
    last_rise = preg_at[1] > preg_at[3] ? preg_at[1] : preg_at[3];
    wait_until(last_rise + LIFT_MAX + 1);
    due = check_bvn_served("table A through the reset", 1, epoch_slot, first_slot,
                           earlier(preg_at[0], preg_at[2]), end_cycle);
    if (due == 0 && preg_overlap < 0) begin
      fail("tb", "no own match slot of table A due between the fall and the lift");
    end
    irq_expect = 0;
    irq_expect_from = cyc();
    wait_init_done(INIT_LIMIT + 200);
    if (preg_overlap >= 0) begin
      wait_cycles(2 * (2 * N + fab_lambda + 4));
      preg_idle_check();
    end else begin
      for (int n = 0; n < LBS_NUM_REGS; n++) begin
        if (LBS_REG_KINDS[n] == 1) reg_check(LBS_REG_ADDRS[n], shadow[n]);
      end
    end

    // Fresh checks of both banks: B with one identifier changed, A as it was
    word = bvn_word_of[0][0] ^ (32'h1 << LBS_TABLE_BVN_ID_LSB);
    bvn_word_of[0][0] = word;
    bvn_expect(0);
    reg_write(LBS_TABLE0_BASE, word);
    reg_write(LBS_REG_TABLE0_BVN, bvn_frame_of[0]);
    reg_write(LBS_REG_TABLE0_EXCL, bvn_excl_of[0]);
    reg_write(LBS_REG_TABLE0_CFG, bvn_cfg_word(0));
    reg_write(LBS_REG_TABLE1_BVN, bvn_frame_of[1]);
    reg_write(LBS_REG_TABLE1_EXCL, bvn_excl_of[1]);
    reg_write(LBS_REG_TABLE1_CFG, bvn_cfg_word(1));
    bvn_judge("table B checked again after the reset", 0, 0, bvn_sig_of[0]);
    bvn_judge("table A checked again after the reset", 1, 0, bvn_sig_of[1]);
    irq_expect = -1;

    // Back in service straight into table A's epoch
    sig_check_from = FOREVER;
    sig_check_to = -1;
    for (int c = 0; c < 8; c++) thresholds[c] = rng.range(64, 200);
    configure();
    reg_write(LBS_REG_COLD_FRAME, (bvn_epoch_of[1] << LBS_COLD_FRAME_EPOCH_LSB) | bvn_frame_of[1]);
    exp_cold_len = bvn_frame_of[1];
    exp_cold_epoch = bvn_epoch_of[1];
    full_from = FOREVER;
    cold_start(preg_overlap >= 0);
    wait_input_enable();
    wait_cycles(2 * bvn_frame_of[1]);
    sig_check_from = cyc();
    sig_check_to = FOREVER;
    first_slot = slot_of(cyc()) + 2;
    wait_cycles(4 * bvn_frame_of[1]);
    sig_check_to = cyc();
    if (check_bvn_served("table A after the resets", 1, tl_epoch_slot, first_slot, 0, cyc() - 2)
        == 0) begin
      fail("tb", "no own match slot of table A due after the resets");
    end
    drain(3000, 40000);
  endtask

  // Case 4: a class threshold. The node serves nothing, the queue of the class sits at its
  // threshold, and packets that arrive stop_at the lift are dropped, those after it accepted
  task automatic test_preg_thresh();
    int unsigned cls;
    int unsigned limit;
    int unsigned hold;
    longint lift_first;
    longint lift_last;
    int unsigned first_id;
    int unsigned last_id;
    int checked[3];
    longint fall_at;
    limit = 3 + rng.below(4);
    cls = rng.below(C);
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    for (int c = 0; c < 8; c++) thresholds[c] = 1000;
    thresholds[cls] = limit;
    configure();
    for (int p = 0; p < frame_len; p++) reg_write(LBS_TABLE0_BASE + 16'(4 * p), 32'h0);
    reg_write(LBS_REG_TABLE0_CFG, (32'h1 << LBS_TABLE0_CFG_READY_LSB) | cold_epoch);
    cold_start(1);

    // One cell per packet, spaced well past the age of the counts the decision uses
    first_id = next_id;
    hold = rng.range(hold_min, hold_max);
    fall_at = cyc() + 16 * (limit + 3) + rng.below(16);
    fork
      begin
        wait_until(fall_at - 1);
        reg_reset_assert();
        irq_expect = -1;
        wait_until(fall_at + hold - 1);
        reg_reset_release();
        full_to = reg_rise + LIFT_MIN - 1;
        sos_quiet_from = 0;
        quiet_from = reg_rise + LIFT_MAX + 4;
        quiet_to = FOREVER;
      end
    join_none
    for (int n = 0; n < limit + 4 + hold / 16 + 12; n++) begin
      queue_packet(node_id, cls, 240);
      wait_cycles(16);
    end
    last_id = next_id - 1;
    while (send_queue.size() != 0 || ingress_busy) @(posedge clk);
    wait_until(fall_at + hold + LIFT_MAX + 1);
    lift_first = reg_rise + LIFT_MIN;
    lift_last = reg_rise + LIFT_MAX;
    $display("class %0d threshold %0d; register reset from cycle %0d to %0d", cls, limit, reg_fall,
             reg_rise);

    // Programmed again, with a table that serves the node
    for (int c = 0; c < 8; c++) thresholds[c] = 1000;
    wait_cycles(64);
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    cold_start(0);
    wait_input_enable();
    drain(4000, 60000);
    checked = '{0, 0, 0};
    for (int unsigned id = first_id; id <= last_id; id++) begin
      longint key;
      longint first_cycle;
      bit delivered;
      int expect_delivered;
      key = longint'(id) * 256;
      if (!npkt_of.exists(key)) begin
        fail("tb", $sformatf("packet %0d never taken", id));
        continue;
      end
      first_cycle = npkts[npkt_of[key]].first_cycle;
      delivered = npkts[npkt_of[key]].delivered;
      if (id < first_id + limit) expect_delivered = 1;
      else if (first_cycle + COUNT_LAG / 2 < lift_first) expect_delivered = 0;
      else if (first_cycle > lift_last + COUNT_LAG / 2) expect_delivered = 1;
      else expect_delivered = -1;
      if (expect_delivered >= 0) checked[expect_delivered]++;
      else checked[2]++;
      if (expect_delivered >= 0 && delivered != expect_delivered) begin
        fail("preg_thresh", $sformatf(
             "packet %0d with its first beat in cycle %0d (lift in cycles %0d to %0d) %s",
             id,
             first_cycle,
             lift_first,
             lift_last,
             delivered ? "delivered past the old threshold" : "dropped under the default threshold"
             ));
      end
    end
    $display("threshold: %0d packets dropped, %0d delivered as expected, %0d at the lift",
             checked[0], checked[1], checked[2]);
    if (checked[0] < 3 || checked[1] < limit + 3) fail("tb", "too few packets on either side");
  endtask

  // Case 4: CIOQ_CTRL.EN in effect in frame mode stays in effect until the lift, so status cells
  // show cioq_on and data cells stop at 229 bytes; after the lift both go back
  task automatic test_preg_cioq();
    logic [31:0] value;
    int unsigned hold;
    longint fall_at;
    longint start;
    longint long_before;
    bring_up(1000);
    full_from = cyc() + 2;
    backlog(240, 1000);
    wait_cycles(400);
    cioq_blocks = 1;
    reg_write(LBS_REG_CIOQ_CTRL, 32'h1 << LBS_CIOQ_CTRL_EN_LSB);

    // Without new arrivals, so that strict classes cannot hold the long cells of the others back
    traffic_on = 0;
    start = cyc();
    do begin
      reg_read(LBS_REG_CIOQ_STATUS, value);
      if (cyc() - start > 150000) begin
        fail("cioq_active", $sformatf("CIOQ_STATUS %h: EN not in effect", value));
        break;
      end
    end while (!value[LBS_CIOQ_STATUS_ACTIVE_LSB]);
    backlog(240, 1000);
    cioq_expect = 1;
    cioq_check_from = cyc() + 2 * (2 * N + 8);
    cioq_check_to = FOREVER;
    wait_cycles(4 * (2 * N + 8) + rng.below(100));

    hold = rng.range(hold_min, hold_max);
    fall_at = cyc() + 2;
    wait_until(fall_at - 1);
    reg_reset_assert();
    irq_expect = -1;
    full_to = fall_at + hold + LIFT_MIN - 1;
    cioq_check_to = full_to;
    sos_quiet_from = 0;
    quiet_from = fall_at + hold + LIFT_MAX + 4;
    quiet_to = FOREVER;
    wait_until(fall_at + hold - 1);
    reg_reset_release();
    wait_until(reg_rise + LIFT_MAX + 1);
    $display("register reset from cycle %0d to %0d with CIOQ_CTRL.EN in effect", reg_fall, reg_rise);
    reg_check(LBS_REG_CIOQ_CTRL, 32'h0);
    reg_check(LBS_REG_CIOQ_STATUS, 32'h0, 32'h1 << LBS_CIOQ_STATUS_ACTIVE_LSB);

    // Back in service with the bit clear: no blocks, cioq_on 0, and cells of 240 bytes again
    wait_cycles(200);
    for (int c = 0; c < 8; c++) thresholds[c] = 1000;
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    full_from = FOREVER;
    cold_start(0);
    wait_input_enable();
    cioq_blocks = 0;
    cioq_expect = 0;
    cioq_check_from = cyc();
    cioq_check_to = FOREVER;
    long_before = long_cells;
    backlog(240, 1000);
    start = cyc();
    while (long_cells == long_before && cyc() - start < 100000) @(posedge clk);
    if (long_cells == long_before) fail("cioq_long", "no cell of more than 229 bytes after the lift");
    drain(3000, 40000);
  endtask
