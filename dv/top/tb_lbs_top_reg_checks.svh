  // Register map of an idle node and BvN table checks through the registers

  // Expected reads of a node that is initialized, unlocked and has never been in service
  function automatic bit idle_value(int index, logic [31:0] irq_status,
                                    output logic [31:0] expected, output logic [31:0] mask);
    logic [15:0] addr;
    logic [31:0] others;
    int unsigned programmed_id;
    addr = LBS_REG_ADDRS[index];
    programmed_id = shadow[reg_index(LBS_REG_NODE_ID)] % N;
    others = ((N == 32) ? 32'hffff_ffff : ((32'h1 << N) - 1)) & ~(32'h1 << programmed_id);
    mask = LBS_REG_MASKS[index];
    case (LBS_REG_KINDS[index])
      1: expected = shadow[index];
      2: expected = 32'h0;
      default: expected = reset_of(index);
    endcase
    case (addr)
      LBS_REG_NODE_STATUS: begin
        expected = 32'h1 << LBS_NODE_STATUS_INIT_DONE_LSB;
        mask = ~(32'h1 << LBS_NODE_STATUS_LOCKED_LSB);
      end
      LBS_REG_PEER_UP: mask = others;
      LBS_REG_SLOT_LO, LBS_REG_SLOT_HI, LBS_REG_FRAME, LBS_REG_POS_EPOCH: mask = 32'h0;
      LBS_REG_PEER_JOINING: begin
        expected = others;
        mask = others;
      end
      LBS_REG_VOQ_FREE: expected = CFG.voq_cells;
      LBS_REG_EGRESS_FREE: expected = CFG.egress_chunks;
      LBS_REG_IRQ_STATUS: expected = irq_status;
      default: ;
    endcase
    return 1;
  endfunction

  task automatic check_idle_map(string where, logic [31:0] irq_status = 32'h0);
    for (int n = 0; n < LBS_NUM_REGS; n++) begin
      logic [31:0] expected;
      logic [31:0] mask;
      logic [31:0] data;
      void'(idle_value(n, irq_status, expected, mask));
      reg_read(LBS_REG_ADDRS[n], data);
      if ((data & mask) !== (expected & mask)) begin
        fail("reg_reset", $sformatf(
             "%s: register %h reads %h, expected %h (mask %h)",
             where,
             LBS_REG_ADDRS[n],
             data,
             expected,
             mask
             ));
      end
      if ((data & ~LBS_REG_MASKS[n]) !== 32'h0) begin
        fail("reg_undefined", $sformatf(
             "%s: register %h reads %h outside its fields %h",
             where,
             LBS_REG_ADDRS[n],
             data,
             LBS_REG_MASKS[n]
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // BvN table checks through the registers
  // ---------------------------------------------------------------------------------------------

  // CRC-32/BZIP2 of a byte stream, written from the signature's definition
  function automatic logic [31:0] crc_bzip2(byte unsigned stream[$]);
    logic [31:0] crc;
    crc = 32'hffff_ffff;
    foreach (stream[n]) begin
      crc ^= {stream[n], 24'h0};
      for (int b = 0; b < 8; b++) crc = crc[31] ? ((crc << 1) ^ 32'h04c1_1db7) : (crc << 1);
    end
    return ~crc;
  endfunction

  function automatic void push_word(ref byte unsigned stream[$], input logic [31:0] word);
    for (int b = 0; b < 4; b++) stream.push_back(word[8*b+:8]);
  endfunction

  int unsigned bvn_refusals;
  logic [31:0] bvn_last_sig;
  int bvn_reset_after = -1;

  // Load bank t with the given weights, check it, and compare the outcome with the cause and the
  // signature that the specification gives
  task automatic bvn_case(string what, int t, int unsigned weights[$], logic [31:0] excluded,
                          int unsigned frame, int entries, int unsigned expected_cause,
                          bit keep = 0);
    byte unsigned stream[$];
    logic [31:0] status;
    logic [31:0] causes;
    logic [31:0] expected_sig;
    logic [31:0] sig;
    logic [15:0] base;
    int unsigned polls;
    base = t ? LBS_TABLE1_BASE : LBS_TABLE0_BASE;
    foreach (weights[h]) begin
      logic [31:0] word;
      logic [ 9:0] id;
      id = 10'(rng.below(1024));
      word = (32'(id) << LBS_TABLE_BVN_ID_LSB) | (32'(rng.below(2)) << LBS_TABLE_BVN_VALID_LSB) |
          (32'(rng.below(N)) << LBS_TABLE_BVN_OUT_LSB) | 32'(weights[h] - 1);
      reg_write(base + 16'(4 * h), word);
      push_word(stream, {6'b0, id, 16'(weights[h] - 1)});
    end
    push_word(stream, excluded & ((N == 32) ? 32'hffff_ffff : ((32'h1 << N) - 1)));
    push_word(stream, frame);
    expected_sig = crc_bzip2(stream);
    bvn_last_sig = expected_sig;

    reg_write(t ? LBS_REG_TABLE1_BVN : LBS_REG_TABLE0_BVN, frame);
    reg_write(t ? LBS_REG_TABLE1_EXCL : LBS_REG_TABLE0_EXCL, excluded);
    reg_write(t ? LBS_REG_TABLE1_CFG : LBS_REG_TABLE0_CFG,
              (32'(entries < 0 ? weights.size() : entries) << LBS_TABLE0_CFG_ENTRIES_LSB) |
              (32'h1 << LBS_TABLE0_CFG_MODE_LSB) | (32'h1 << LBS_TABLE0_CFG_READY_LSB) | 32'(t + 1));

    // A datapath reset that falls while the check runs
    if (bvn_reset_after >= 0) begin
      automatic int unsigned delay = bvn_reset_after;
      fork
        begin
          wait_cycles(delay);
          dp_reset_assert();
          $display("%s: datapath reset from cycle %0d, check started in cycle %0d", what, dp_fall,
                   apb_done_cycle);
        end
      join_none
      bvn_reset_after = -1;
    end

    // The check shows as running from the cycle after the write, and ends within H + 70 cycles
    reg_read(LBS_REG_TABLE_STATUS, status);
    if (!status[LBS_TABLE_STATUS_CHECKING_LSB+t] || status[LBS_TABLE_STATUS_READY_LSB+t]) begin
      fail("bvn_check", $sformatf("%s: TABLE_STATUS %h right after READY was written", what, status
           ));
    end
    polls = 0;
    while (status[LBS_TABLE_STATUS_CHECKING_LSB+t] && polls < 2000) begin
      reg_read(LBS_REG_TABLE_STATUS, status);
      polls++;
    end
    reg_read(LBS_REG_TABLE_CAUSE, causes);
    reg_read(t ? LBS_REG_TABLE1_SIG : LBS_REG_TABLE0_SIG, sig);
    if (status[LBS_TABLE_STATUS_CHECKING_LSB+t] ||
        status[LBS_TABLE_STATUS_READY_LSB+t] != (expected_cause == 0) ||
        ((causes >> (t ? LBS_TABLE_CAUSE_CAUSE1_LSB : LBS_TABLE_CAUSE_CAUSE0_LSB)) & 7) !=
        expected_cause || sig != (expected_cause == 0 ? expected_sig : 32'h0)) begin
      fail("bvn_check", $sformatf(
           "%s: TABLE_STATUS %h TABLE_CAUSE %h signature %h, expected cause %0d signature %h",
           what,
           status,
           causes,
           sig,
           expected_cause,
           expected_cause == 0 ? expected_sig : 32'h0
           ));
    end
    if (expected_cause != 0) bvn_refusals++;
    counter_check(LBS_CNT_TABLE_REFUSED, bvn_refusals, what);

    // A window write clears an accepted table at once
    if (expected_cause == 0 && !keep) begin
      reg_write(base, 32'h0);
      reg_check(LBS_REG_TABLE_STATUS, 32'h0, 32'h1 << (LBS_TABLE_STATUS_READY_LSB + t));
      reg_check(t ? LBS_REG_TABLE1_SIG : LBS_REG_TABLE0_SIG, 32'h0);
    end
  endtask

  task automatic test_bvn_regs();
    int unsigned q;
    logic [31:0] signature;
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    irq_expect = 0;
    irq_expect_from = cyc();
    bvn_refusals = 0;
    q = N / 2;

    bvn_case("three strata", 0, '{3 * q, 2 * q, q}, 32'h0, 3 * N, -1, 0);
    bvn_case("one excluded", 1, '{N - 1, N - 1}, 32'h1 << (N - 1), 2 * N, -1, 0);
    bvn_case("one entry of 65,536", 0, '{65536}, 32'h0, 65536, -1, 0);
    bvn_case("excluded bits past N", 1, '{N, N}, ~((N == 32) ? 32'h0 : ((32'h1 << N) - 1)), 2 * N,
             -1, 0);
    bvn_case("rising stratum", 1, '{1, 2 * N - 1}, 32'h0, 2 * N, -1, 3);
    bvn_case("sum off", 0, '{N, N}, 32'h0, 3 * N, -1, 2);
    bvn_case("frame not a multiple of N", 1, '{N, N}, 32'h0, 2 * N + 1, -1, 2);
    bvn_case("every node excluded", 0, '{N, N}, 32'hffff_ffff, 2 * N, -1, 2);
    bvn_case("frame past 65,536", 1, '{N}, 32'h0, 65536 + N, -1, 2);
    bvn_case("frame 0", 0, '{N}, 32'h0, 0, -1, 2);
    bvn_case("no entries", 1, '{N}, 32'h0, N, 0, 1);
    bvn_case("too many entries", 0, '{N}, 32'h0, N, CFG.bvn_entries + 1, 1);
    bvn_case("count before order", 1, '{1, 2 * N - 1}, 32'h0, 0, 0, 1);
    bvn_case("length before order", 0, '{1, 2 * N - 1}, 32'h0, 3 * N, -1, 2);
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TABLE_REFUSED);

    // A datapath reset keeps the result and the signature of a checked table
    bvn_case("before a datapath reset", 0, '{3 * q, 2 * q, q}, 32'h0, 3 * N, -1, 0, 1);
    reg_read(LBS_REG_TABLE0_SIG, signature);
    dp_reset_assert();
    wait_cycles(40);
    dp_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    reg_check(LBS_REG_TABLE_STATUS, 32'h1 << LBS_TABLE_STATUS_READY_LSB,
              32'h3 << LBS_TABLE_STATUS_READY_LSB);
    reg_check(LBS_REG_TABLE_CAUSE, 32'h0, 32'h7 << LBS_TABLE_CAUSE_CAUSE0_LSB);
    reg_check(LBS_REG_TABLE0_SIG, signature);

    // A register reset clears the results and the configuration
    bvn_case("before a register reset", 1, '{3 * q, 2 * q, q}, 32'h0, 3 * N, -1, 0, 1);
    reg_check(LBS_REG_TABLE_STATUS, 32'h2 << LBS_TABLE_STATUS_READY_LSB,
              32'h2 << LBS_TABLE_STATUS_READY_LSB);
    reg_reset_assert();
    wait_cycles(12);
    reg_reset_release();
    wait_cycles(12);
    shadow_reset();
    check_idle_map("after a register reset");
  endtask

  // Weights of h entries, heaviest first, whose sum is a multiple of N
  function automatic void bvn_weights(int unsigned h, ref int unsigned weights[$],
                                      output int unsigned frame);
    int unsigned sum;
    weights.delete();
    sum = 0;
    for (int n = 0; n < h; n++) weights.push_back(rng.range(1, 400));
    weights.rsort();
    foreach (weights[n]) sum += weights[n];
    weights[0] += (N - sum % N) % N;
    frame = sum + (N - sum % N) % N;
  endfunction

  // Table checks while the datapath is in reset: register accesses work throughout, so a good
  // table is accepted with its signature and kept through the release, and a bad one refused
  task automatic bvn_checks_in_reset(string what, bit started_before);
    int unsigned weights[$];
    int unsigned frame;
    int unsigned bad_weights[$];
    int unsigned bad_frame;
    logic [31:0] signature;
    bvn_weights(rng.range(8, 40), weights, frame);
    if (started_before) bvn_reset_after = rng.range(1, 6);
    else begin
      dp_reset_assert();
      wait_cycles(ISOLATED_AFTER + 4 + rng.below(8));
    end
    bvn_case({what, ", good table in bank 1"}, 1, weights, 32'h0, frame, -1, 0, 1);
    signature = bvn_last_sig;
    if (rst_n !== 1'b0) fail("tb", {what, ": the datapath reset ended before the check"});

    bvn_weights(rng.range(8, 40), bad_weights, bad_frame);
    bvn_case({what, ", frame not a multiple of N in bank 0"}, 0, bad_weights, 32'h0,
             bad_frame + 1 + rng.below(N - 1), -1, 2);
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TABLE_REFUSED, 32'h1 << LBS_IRQ_TABLE_REFUSED);
    reg_write(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TABLE_REFUSED);
    if (rst_n !== 1'b0) fail("tb", {what, ": the datapath reset ended before the checks"});
    $display("%s: both checks done in cycle %0d, datapath reset from cycle %0d", what, cyc(),
             dp_fall);

    // The release keeps both results
    dp_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    reg_check(LBS_REG_TABLE_STATUS, 32'h2 << LBS_TABLE_STATUS_READY_LSB,
              32'h3 << LBS_TABLE_STATUS_READY_LSB);
    reg_check(LBS_REG_TABLE_CAUSE, 32'h2 << LBS_TABLE_CAUSE_CAUSE0_LSB,
              (32'h7 << LBS_TABLE_CAUSE_CAUSE0_LSB) | (32'h7 << LBS_TABLE_CAUSE_CAUSE1_LSB));
    reg_check(LBS_REG_TABLE1_SIG, signature);
    reg_check(LBS_REG_TABLE0_SIG, 32'h0);
    counter_check(LBS_CNT_TABLE_REFUSED, bvn_refusals, {what, ", after the release"});
  endtask

  task automatic test_bvn_dp_reset();
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    irq_expect = 0;
    irq_expect_from = cyc();
    bvn_refusals = 0;
    bvn_checks_in_reset("written during the reset", 0);
    bvn_checks_in_reset("check started before the reset", 1);
  endtask
