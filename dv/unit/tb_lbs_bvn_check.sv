// lbs_bvn_check against a behavioral reference of the table check, with a table RAM model that
// denies reads at random
module tb_lbs_bvn_check;
  import lbs_pkg::*;

`ifndef LBS_TB_CFG
  `define LBS_TB_CFG LBS_CFG_DEFAULT
`endif

  localparam lbs_cfg_t CFG = lbs_pkg::`LBS_TB_CFG;
  localparam int N = CFG.nodes;
  localparam int MAX_ENTRIES = CFG.bvn_entries;
  localparam int DEPTH = 1 << LBS_TBL_ADDR_W;
  localparam int WATCHDOG_CYCLES = 4_000_000;

  typedef struct {
    lbs_bvn_cause_e cause;
    lbs_bvn_plan_t  plan;
  } result_t;

  typedef struct packed {
    logic        valid;
    logic [31:0] data;
    logic        sec;
    logic        ded;
  } response_t;

  string test_name;
  int unsigned errors;
  int unsigned checks_seen;
  int unsigned refused_seen;
  int unsigned sec_seen;
  int unsigned ded_seen;
  int unsigned grant_percent;
  longint unsigned cycle;
  longint unsigned denied;
  int unsigned cause_seen[8];
  int unsigned stratum_sizes_seen[5];
  int unsigned restarts;

  // DUT ports
  logic clk;
  logic preset_n;
  logic por_n;
  logic iso;
  lbs_tbl_cfg_t tbl_cfg[2];
  logic [1:0] check_start;
  logic [1:0] bank_clear;
  logic rd_req;
  logic [LBS_TBL_ADDR_W:0] rd_addr;
  logic rd_gnt;
  logic rd_valid;
  logic [31:0] rd_data;
  logic rd_sec;
  logic rd_ded;
  logic [1:0] bank_ready;
  logic [1:0] bank_checking;
  lbs_bvn_cause_e cause[2];
  lbs_bvn_plan_t plan[2];
  lbs_bvn_ev_t ev;

  // Table RAM model
  logic [31:0] mem[2][DEPTH];
  bit sec_at[2][DEPTH];
  bit ded_at[2][DEPTH];
  response_t resp[2];
  logic junk_valid;
  logic [31:0] junk_data;
  logic junk_sec;
  logic junk_ded;

  // Power-on and isolation follow preset_n, except in the test that sequences them apart
  bit sequenced;
  logic sequenced_por_n;
  logic sequenced_iso;

  assign por_n = sequenced ? sequenced_por_n : preset_n;
  assign iso   = sequenced ? sequenced_iso : !preset_n;

  // Completion monitor
  logic [1:0] checking_before;
  longint unsigned started_at[2];
  longint unsigned denied_at[2];
  bit solo;
  int unsigned done_count[2];
  int last_finished;
  longint worst_overhead;

  lbs_bvn_check #(
      .CFG   (CFG),
      .plan_t(lbs_bvn_plan_t),
      .ev_t  (lbs_bvn_ev_t)
  ) dut (
      .clk          (clk),
      .por_n        (por_n),
      .preset_n     (preset_n),
      .iso          (iso),
      .tbl_cfg      (tbl_cfg),
      .check_start  (check_start),
      .bank_clear   (bank_clear),
      .rd_req       (rd_req),
      .rd_addr      (rd_addr),
      .rd_gnt       (rd_gnt),
      .rd_valid     (rd_valid),
      .rd_data      (rd_data),
      .rd_sec       (rd_sec),
      .rd_ded       (rd_ded),
      .bank_ready   (bank_ready),
      .bank_checking(bank_checking),
      .cause        (cause),
      .plan         (plan),
      .ev           (ev)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------------------------

  function automatic int stratum_of(longint w);
    int s;
    s = 0;
    while (s < 15 && (64'd1 << (s + 1)) <= w) s++;
    return s;
  endfunction

  // CRC-32/BZIP2, one byte at a time, most significant bit first
  function automatic logic [31:0] crc_byte(logic [31:0] crc_in, logic [7:0] value);
    logic [31:0] crc;
    logic feedback;
    crc = crc_in;
    for (int i = 7; i >= 0; i--) begin
      feedback = crc[31] ^ value[i];
      crc = crc << 1;
      if (feedback) crc = crc ^ 32'h04c1_1db7;
    end
    return crc;
  endfunction

  function automatic logic [31:0] crc_le32(logic [31:0] crc_in, logic [31:0] value);
    logic [31:0] crc;
    crc = crc_in;
    for (int i = 0; i < 4; i++) crc = crc_byte(crc, value[8*i+:8]);
    return crc;
  endfunction

  function automatic result_t reference(int bank);
    result_t r;
    lbs_tbl_cfg_t c;
    longint w[];
    int s_of[];
    int h_count;
    longint wsum;
    longint tb;
    int d;
    logic [31:0] xmask;
    bit order_bad;
    bit ecc_bad;
    bit length_bad;
    logic [31:0] crc;

    c = tbl_cfg[bank];
    r.cause = LBS_BVN_OK;
    r.plan = '0;
    h_count = int'(c.entries);
    if (h_count == 0 || h_count > MAX_ENTRIES) begin
      r.cause = LBS_BVN_COUNT;
      return r;
    end

    w = new[h_count];
    s_of = new[h_count];
    wsum = 0;
    order_bad = 0;
    ecc_bad = 0;
    for (int h = 0; h < h_count; h++) begin
      w[h] = longint'(mem[bank][h][15:0]) + 1;
      s_of[h] = stratum_of(w[h]);
      wsum += w[h];
      if (h > 0 && s_of[h] > s_of[h-1]) order_bad = 1;
      if (ded_at[bank][h]) ecc_bad = 1;
    end

    xmask = 0;
    for (int j = 0; j < N; j++) xmask[j] = c.excluded[j];
    d = $countones(xmask);
    tb = longint'(c.bvn_len);
    length_bad = tb == 0 || tb > 65536 || tb % N != 0 || d == N || wsum * N != tb * (N - d);

    if (ecc_bad) r.cause = LBS_BVN_ECC;
    else if (length_bad) r.cause = LBS_BVN_LENGTH;
    else if (order_bad) r.cause = LBS_BVN_ORDER;
    if (r.cause != LBS_BVN_OK) return r;

    crc = 32'hffff_ffff;
    for (int h = 0; h < h_count; h++) begin
      crc = crc_le32(crc, {6'd0, mem[bank][h][31:22], mem[bank][h][15:0]});
    end
    crc = crc_le32(crc, xmask);
    crc = crc_le32(crc, 32'(tb));

    r.plan.ok = 1'b1;
    r.plan.tb = LBS_FLEN_W'(tb);
    r.plan.wsum = LBS_BVN_USES_W'(wsum);
    r.plan.excluded = xmask;
    r.plan.sig = crc ^ 32'hffff_ffff;

    for (int s = 0; s < LBS_BVN_STRATA; s++) begin
      int start;
      int n;
      longint uses;
      start = -1;
      n = 0;
      uses = 0;
      for (int h = 0; h < h_count; h++) begin
        if (s_of[h] == s) begin
          if (start < 0) start = h;
          n++;
          uses += w[h];
        end
      end
      if (n == 0) continue;
      r.plan.stratum[s].start = LBS_TBL_ADDR_W'(start);
      r.plan.stratum[s].count = LBS_BVN_CNT_W'(n);
      r.plan.stratum[s].uses  = LBS_BVN_USES_W'(uses);
      for (int k = 0; k < LBS_BVN_PRIME; k++) begin
        int h;
        longint round;
        longint e;
        longint span;
        h = start + k % n;
        round = k / n;
        span = 64'd1 << s;
        e = w[h] - span;
        r.plan.prime[s][k].valid = mem[bank][h][21];
        r.plan.prime[s][k].out = mem[bank][h][20:16];
        r.plan.prime[s][k].extra = ((round * e) % span) + e >= span;
      end
      r.plan.stratum[s].fetch_ptr   = LBS_TBL_ADDR_W'(LBS_BVN_PRIME % n);
      r.plan.stratum[s].fetch_round = LBS_BVN_ROUND_W'((LBS_BVN_PRIME / n) % (1 << s));
    end
    return r;
  endfunction

  function automatic void compare_plan(int bank, lbs_bvn_plan_t got, lbs_bvn_plan_t want);
    if (got === want) return;
    fail($sformatf("bank %0d plan differs", bank));
    $display("  ok %0d/%0d tb %0d/%0d wsum %0d/%0d excluded %h/%h sig %h/%h", got.ok, want.ok,
             got.tb, want.tb, got.wsum, want.wsum, got.excluded, want.excluded, got.sig, want.sig);
    for (int s = 0; s < LBS_BVN_STRATA; s++) begin
      if (got.stratum[s] !== want.stratum[s] || got.prime[s] !== want.prime[s]) begin
        $display("  stratum %0d: got start %0d count %0d uses %0d fetch %0d/%0d prime %h", s,
                 got.stratum[s].start, got.stratum[s].count, got.stratum[s].uses,
                 got.stratum[s].fetch_ptr, got.stratum[s].fetch_round, got.prime[s]);
        $display("  stratum %0d: want start %0d count %0d uses %0d fetch %0d/%0d prime %h", s,
                 want.stratum[s].start, want.stratum[s].count, want.stratum[s].uses,
                 want.stratum[s].fetch_ptr, want.stratum[s].fetch_round, want.prime[s]);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Table RAM model
  // ---------------------------------------------------------------------------------------------

  // Data comes back two cycles after a grant. In other cycles the data lines carry noise with
  // valid set at random, which the check must not take.
  always @(posedge clk) begin
    resp[1] <= resp[0];
    resp[0].valid <= rd_req && rd_gnt;
    resp[0].data <= mem[rd_addr[LBS_TBL_ADDR_W]][rd_addr[LBS_TBL_ADDR_W-1:0]];
    resp[0].sec <= sec_at[rd_addr[LBS_TBL_ADDR_W]][rd_addr[LBS_TBL_ADDR_W-1:0]];
    resp[0].ded <= ded_at[rd_addr[LBS_TBL_ADDR_W]][rd_addr[LBS_TBL_ADDR_W-1:0]];
    junk_valid <= $urandom_range(1);
    junk_data <= $urandom;
    junk_sec <= $urandom_range(1);
    junk_ded <= $urandom_range(1);
    if (rd_req && !rd_gnt) denied++;
    cycle++;
  end

  assign rd_valid = resp[1].valid || junk_valid;
  assign rd_data  = resp[1].valid ? resp[1].data : junk_data;
  assign rd_sec   = resp[1].valid ? resp[1].sec : junk_sec;
  assign rd_ded   = resp[1].valid ? resp[1].ded : junk_ded;

  always @(posedge clk) begin
    #1 rd_gnt <= $urandom_range(99) < grant_percent;
  end

  // ---------------------------------------------------------------------------------------------
  // Completion monitor
  // ---------------------------------------------------------------------------------------------

  always @(negedge clk) begin
    if (preset_n && !iso) begin
      for (int b = 0; b < 2; b++) begin
        if (!checking_before[b] && bank_checking[b]) begin
          started_at[b] = cycle;
          denied_at[b]  = denied;
        end

        // A restart counts from its own pulse
        if (bank_checking[b] && check_start[b]) begin
          started_at[b] = cycle + 1;
          denied_at[b]  = denied;
        end
        if (bank_checking[b] && bank_ready[b]) fail($sformatf("bank %0d ready while checking", b));
      end

      if (ev.sec) sec_seen++;
      if (ev.ded) ded_seen++;

      if (ev.check_done) begin
        int finished;
        result_t want;
        finished = -1;
        for (int b = 0; b < 2; b++) begin
          if (checking_before[b] && !bank_checking[b]) begin
            if (finished >= 0) fail("two banks finished at once");
            finished = b;
          end
        end
        if (finished < 0) begin
          fail("check done with no bank finishing");
        end else begin
          want = reference(finished);
          checks_seen++;
          done_count[finished]++;
          last_finished = finished;
          cause_seen[want.cause]++;
          if (cause[finished] !== want.cause)
            fail($sformatf(
                 "bank %0d cause %s, expected %s",
                 finished,
                 cause[finished].name(),
                 want.cause.name()
                 ));
          if (bank_ready[finished] !== (want.cause == LBS_BVN_OK))
            fail($sformatf(
                 "bank %0d ready %b, expected cause %s",
                 finished,
                 bank_ready[finished],
                 want.cause.name()
                 ));
          if (ev.refused !== (want.cause != LBS_BVN_OK))
            fail($sformatf("refused event %b with cause %s", ev.refused, want.cause.name()));
          if (ev.refused) refused_seen++;
          compare_plan(finished, plan[finished], want.plan);
          if (want.cause == LBS_BVN_OK) begin
            for (int s = 0; s < LBS_BVN_STRATA; s++) begin
              int n;
              n = int'(want.plan.stratum[s].count);
              if (n > 4) stratum_sizes_seen[4]++;
              else if (n > 0) stratum_sizes_seen[n-1]++;
            end
          end

          // A lone check takes at most H + 64 cycles plus the cycles its reads were denied
          if (solo && want.cause != LBS_BVN_COUNT) begin
            longint overhead;
            longint entries;
            entries = longint'(tbl_cfg[finished].entries);
            overhead = longint'(cycle - started_at[finished]) - entries -
                longint'(denied - denied_at[finished]);
            if (overhead > worst_overhead) worst_overhead = overhead;
          end
          if (solo && cycle - started_at[finished] >
              longint'(tbl_cfg[finished].entries) + 64 + (denied - denied_at[finished]))
            fail($sformatf(
                 "check of bank %0d took %0d cycles for %0d entries, %0d denied",
                 finished,
                 cycle - started_at[finished],
                 tbl_cfg[finished].entries,
                 denied - denied_at[finished]
                 ));
        end
      end else if (ev.refused) begin
        fail("refused event without a finished check");
      end
      checking_before = bank_checking;
    end else begin
      checking_before = '0;
    end
  end

  // Finished checks, counted by the isolation of their last cycle. A check that finishes while
  // isolated must leave its result untaken.
  int unsigned open_done;
  int unsigned isolated_done;
  logic iso_before;

  always @(negedge clk) begin
    if (preset_n && ev.check_done) begin
      if (iso_before) isolated_done++;
      else open_done++;
    end
    iso_before = iso;
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------------

  task automatic step(int cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      check_start = '0;
      bank_clear  = '0;
    end
  endtask

  task automatic set_cfg(int bank, int entries, longint frame, logic [31:0] excluded);
    tbl_cfg[bank].ready = 1'b1;
    tbl_cfg[bank].epoch = LBS_EPOCH_W'($urandom);
    tbl_cfg[bank].mode = LBS_TBL_BVN;
    tbl_cfg[bank].entries = LBS_BVN_CNT_W'(entries);
    tbl_cfg[bank].bvn_len = LBS_FLEN_W'(frame);
    tbl_cfg[bank].excluded = excluded;
  endtask

  task automatic load_words(int bank, logic [31:0] words[$]);
    for (int h = 0; h < DEPTH; h++) begin
      mem[bank][h] = h < words.size() ? words[h] : $urandom;
      sec_at[bank][h] = 0;
      ded_at[bank][h] = 0;
    end
  endtask

  function automatic logic [31:0] entry_word(longint weight);
    lbs_bvn_entry_t entry;
    entry.id = LBS_BVN_ID_W'($urandom);
    entry.valid = $urandom_range(3) != 0;
    entry.out = LBS_NODE_W'($urandom_range(N - 1));
    entry.wcode = LBS_BVN_WCODE_W'(weight - 1);
    return entry;
  endfunction

  // Excluded mask with d of the N nodes, and for small N noise above them that must be ignored
  function automatic logic [31:0] random_mask(int d);
    logic [31:0] mask;
    int placed;
    mask   = '0;
    placed = 0;
    while (placed < d) begin
      int j;
      j = $urandom_range(N - 1);
      if (!mask[j]) begin
        mask[j] = 1'b1;
        placed++;
      end
    end
    for (int j = N; j < 32; j++) mask[j] = $urandom_range(1);
    return mask;
  endfunction

  // Weights in stratum order from per-stratum counts, then ones until W is a multiple of N - d.
  // Returns the frame length, or 0 if the table does not fit.
  function automatic longint shape_table(int counts[16], int d, ref longint weights[$]);
    longint wsum;
    longint m;
    longint bucket[$];
    weights.delete();
    wsum = 0;
    m = N - d;
    for (int s = 15; s >= 0; s--) begin
      bucket.delete();
      for (int i = 0; i < counts[s]; i++) begin
        longint w;
        if (s == 15 && $urandom_range(3) == 0) w = 65536;
        else w = (64'd1 << s) + longint'($urandom_range((1 << s) - 1));
        bucket.push_back(w);
      end
      bucket.shuffle();
      foreach (bucket[i]) begin
        weights.push_back(bucket[i]);
        wsum += bucket[i];
      end
    end
    while (wsum % m != 0) begin
      weights.push_back(1);
      wsum++;
    end
    if (weights.size() == 0 || weights.size() > MAX_ENTRIES) return 0;
    if (wsum / m * N > 65536) return 0;
    return wsum / m * N;
  endfunction

  // A valid table of random shape in the bank
  task automatic random_table(int bank, int d, int max_count, output longint frame);
    int counts[16];
    longint weights[$];
    logic [31:0] words[$];
    frame = 0;
    while (frame == 0) begin
      for (int s = 0; s < 16; s++) begin
        unique case ($urandom_range(
            7
        ))
          0, 1, 2: counts[s] = 0;
          3: counts[s] = 1;
          4: counts[s] = 2;
          5: counts[s] = 3;
          6: counts[s] = 4 + $urandom_range(2);
          default: counts[s] = $urandom_range(max_count);
        endcase
      end

      // Keep the weights within W = 65,536 (N - d) / N and the entries within the build
      begin
        longint budget;
        int total;
        budget = 65536 / N * (N - d);
        total  = 0;
        for (int s = 15; s >= 0; s--) begin
          longint fit;
          fit = budget / (64'd1 << (s + 1));
          if (counts[s] > fit) counts[s] = int'(fit);
          if (total + counts[s] > MAX_ENTRIES - N) counts[s] = MAX_ENTRIES - N - total;
          budget -= longint'(counts[s]) << (s + 1);
          total += counts[s];
        end
      end
      frame = shape_table(counts, d, weights);
    end
    foreach (weights[h]) words.push_back(entry_word(weights[h]));
    load_words(bank, words);
    set_cfg(bank, weights.size(), frame, random_mask(d));
  endtask

  task automatic start_check(int bank);
    check_start[bank] = 1'b1;
    step();
  endtask

  task automatic wait_done(int bank, int count);
    int guard;
    guard = 0;
    while (done_count[bank] < count) begin
      step();
      guard++;
      if (guard > 100_000) begin
        fail($sformatf("bank %0d check never finished", bank));
        return;
      end
    end
  endtask

  task automatic check_bank(int bank);
    int done_before;
    done_before = done_count[bank];
    start_check(bank);
    if (!bank_checking[bank]) fail($sformatf("bank %0d not checking after its start", bank));
    wait_done(bank, done_before + 1);
    step(2);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------

  // Strata of 1, 2, 3, 4 and more entries, at several exclusion counts
  task automatic test_strata();
    longint frame;
    for (int t = 0; t < 24; t++) begin
      int bank;
      bank = t % 2;
      random_table(bank, $urandom_range(N / 4), MAX_ENTRIES / 16, frame);
      check_bank(bank);
    end
    for (int i = 0; i < 5; i++) begin
      if (stratum_sizes_seen[i] == 0)
        fail($sformatf("no accepted stratum of %0d%s entries", i + 1, i == 4 ? " or more" : ""));
    end
  endtask

  // One entry of the full weight, alone in a frame of 65,536 slots and then with a neighbor
  task automatic test_full();
    logic [31:0] words[$];
    words.push_back(entry_word(65536));
    load_words(0, words);
    set_cfg(0, 1, 65536, '0);
    check_bank(0);
    if (!bank_ready[0] || plan[0].stratum[15].uses != LBS_BVN_USES_W'(65536))
      fail("full-weight table not accepted with U_15 = 65,536");
    words.push_back(entry_word(65536));
    load_words(1, words);
    set_cfg(1, 2, 65536, '0);
    check_bank(1);
    set_cfg(1, 2, 131072 - N, '0);
    check_bank(1);
    // Weights 65,536 and 32,768 in one stratum
    words.delete();
    words.push_back(entry_word(32768));
    words.push_back(entry_word(65536));
    for (int i = 0; i < N / 2 - 1; i++) words.push_back(entry_word(2048));
    load_words(1, words);
    set_cfg(1, words.size(), 65536 + 32768 + (N / 2 - 1) * 2048, '0);
    check_bank(1);
  endtask

  // Every cause, alone and together with those of lower priority
  task automatic test_causes();
    longint frame;
    int h;
    logic [31:0] word;

    // Count
    random_table(0, 0, 8, frame);
    check_bank(0);
    tbl_cfg[0].entries = 0;
    check_bank(0);
    tbl_cfg[0].entries = LBS_BVN_CNT_W'(MAX_ENTRIES + 1);
    check_bank(0);
    tbl_cfg[0].entries = '1;
    tbl_cfg[0].bvn_len = 0;
    check_bank(0);

    // Length, one condition at a time
    random_table(1, 1, 8, frame);
    tbl_cfg[1].bvn_len = 0;
    check_bank(1);
    tbl_cfg[1].bvn_len = LBS_FLEN_W'(frame + 1);
    check_bank(1);
    tbl_cfg[1].bvn_len = LBS_FLEN_W'(frame + N);
    check_bank(1);
    tbl_cfg[1].bvn_len  = LBS_FLEN_W'(frame);
    tbl_cfg[1].excluded = tbl_cfg[1].excluded | ((64'd1 << N) - 1);
    check_bank(1);
    random_table(1, 0, 8, frame);
    mem[1][0] = mem[1][0] + 1;
    check_bank(1);

    // A frame above 65,536 that otherwise balances
    begin
      logic [31:0] words[$];
      words.push_back(entry_word(65536));
      words.push_back(entry_word(N));
      load_words(1, words);
      set_cfg(1, 2, 65536 + N, '0);
      check_bank(1);
    end

    // Order: the last entry made one stratum heavier than its neighbor above
    random_table(0, 2, 8, frame);
    h = int'(tbl_cfg[0].entries);
    while (h < 2 || stratum_of(
        longint'(mem[0][h-1][15:0]) + 1
    ) >= stratum_of(
        longint'(mem[0][h-2][15:0]) + 1
    )) begin
      random_table(0, 2, 8, frame);
      h = int'(tbl_cfg[0].entries);
    end
    word = mem[0][h-1];
    mem[0][h-1] = mem[0][h-2];
    mem[0][h-2] = word;
    check_bank(0);

    // Order and length together: length wins
    tbl_cfg[0].bvn_len = LBS_FLEN_W'(frame + N);
    check_bank(0);

    // Order and ECC: order wins
    tbl_cfg[0].bvn_len = LBS_FLEN_W'(frame);
    ded_at[0][0] = 1;
    check_bank(0);

    // ECC alone, with corrected errors beside it
    random_table(0, 0, 8, frame);
    sec_seen = 0;
    ded_seen = 0;
    ded_at[0][int'(tbl_cfg[0].entries)-1] = 1;
    sec_at[0][0] = 1;
    check_bank(0);
    if (sec_seen != 1 || ded_seen != 1)
      fail($sformatf(
           "%0d corrected and %0d uncorrectable events, expected 1 and 1", sec_seen, ded_seen));

    // Corrected errors alone are accepted
    random_table(0, 0, 8, frame);
    sec_seen = 0;
    for (int i = 0; i < int'(tbl_cfg[0].entries); i += 2) sec_at[0][i] = 1;
    check_bank(0);
    if (sec_seen != (int'(tbl_cfg[0].entries) + 1) / 2)
      fail($sformatf(
           "%0d corrected events, expected %0d", sec_seen, (int'(tbl_cfg[0].entries) + 1) / 2));

    // An error past the H entries is not read
    random_table(1, 0, 8, frame);
    ded_at[1][int'(tbl_cfg[1].entries)] = 1;
    check_bank(1);

    for (int c = 0; c <= int'(LBS_BVN_ECC); c++) begin
      if (cause_seen[c] == 0) fail($sformatf("cause %0d never seen", c));
    end
  endtask

  // Window and configuration writes in mid-check
  task automatic test_restart();
    longint frame;
    int done_before;
    int h;

    for (int t = 0; t < 6; t++) begin
      // A window write ends the check without a result, and a new READY checks the new word
      random_table(0, $urandom_range(2), MAX_ENTRIES / 8, frame);
      done_before = done_count[0];
      start_check(0);
      step($urandom_range(int'(tbl_cfg[0].entries) + 8));
      if (bank_checking[0]) begin
        h = $urandom_range(int'(tbl_cfg[0].entries) - 1);
        if (t % 2 == 0) mem[0][h] = mem[0][h] ^ 32'h0000_0001;
        else mem[0][h] = mem[0][h] ^ 32'hffc0_0000;
        bank_clear[0] = 1'b1;
        restarts++;
        step();
        if (bank_ready[0] || bank_checking[0]) fail("a write left the check running");
        step(int'(tbl_cfg[0].entries) + 80);
        if (done_count[0] != done_before || bank_ready[0]) fail("an ended check gave a result");
        check_bank(0);
        done_before = done_count[0] - 1;
      end else begin
        wait_done(0, done_before + 1);
      end
      step(3);
      if (done_count[0] != done_before + 1) fail("more than one result for one check");
    end

    // A second start restarts it too
    random_table(1, 0, MAX_ENTRIES / 8, frame);
    done_before = done_count[1];
    start_check(1);
    step(int'(tbl_cfg[1].entries) / 2);
    check_bank(1);
    if (done_count[1] != done_before + 1) fail("restarted check gave two results");

    // A write to a ready bank clears it at once and starts nothing
    if (!bank_ready[1]) fail("bank 1 not ready before the clear");
    bank_clear[1] = 1'b1;
    step();
    if (bank_ready[1] || bank_checking[1] || plan[1] != '0 || cause[1] != LBS_BVN_OK)
      fail("clear left the bank ready, checking or with a plan");
    step(int'(tbl_cfg[1].entries) + 80);
    if (done_count[1] != done_before + 1) fail("a clear started a check");

    // READY written 0 in mid-check ends it without a result
    random_table(0, 0, MAX_ENTRIES / 8, frame);
    done_before = done_count[0];
    start_check(0);
    step(int'(tbl_cfg[0].entries) / 2);
    tbl_cfg[0].ready = 1'b0;
    bank_clear[0] = 1'b1;
    step();
    if (bank_checking[0]) fail("check still running after READY was cleared");
    step(int'(tbl_cfg[0].entries) + 80);
    if (done_count[0] != done_before || bank_ready[0]) fail("a dropped check gave a result");

    // READY falling on its own, with no clear pulse, ends the check as well
    random_table(0, 0, MAX_ENTRIES / 8, frame);
    done_before = done_count[0];
    start_check(0);
    step(int'(tbl_cfg[0].entries) / 2);
    tbl_cfg[0].ready = 1'b0;
    step(int'(tbl_cfg[0].entries) + 80);
    if (done_count[0] != done_before || bank_ready[0] || bank_checking[0])
      fail("a check ran on after READY fell without a clear");
    tbl_cfg[0].ready = 1'b1;

    // So does a switch to frame mode with no clear pulse
    random_table(0, 0, MAX_ENTRIES / 8, frame);
    done_before = done_count[0];
    start_check(0);
    step(3);
    tbl_cfg[0].mode = LBS_TBL_FRAME;
    step(int'(tbl_cfg[0].entries) + 80);
    if (done_count[0] != done_before || bank_ready[0] || bank_checking[0])
      fail("a check ran on in frame mode without a clear");
    tbl_cfg[0].mode = LBS_TBL_BVN;

    // A switch to frame mode in mid-check does the same
    random_table(0, 0, MAX_ENTRIES / 8, frame);
    done_before = done_count[0];
    start_check(0);
    step(3);
    tbl_cfg[0].mode = LBS_TBL_FRAME;
    bank_clear[0]   = 1'b1;
    step(int'(tbl_cfg[0].entries) + 80);
    if (done_count[0] != done_before || bank_ready[0] || bank_checking[0])
      fail("a check ran on in frame mode");

    // Start and clear in one cycle start the check
    tbl_cfg[0].mode = LBS_TBL_BVN;
    done_before = done_count[0];
    bank_clear[0] = 1'b1;
    check_bank(0);
    if (done_count[0] != done_before + 1 || !bank_ready[0])
      fail("start with clear was not checked");
  endtask

  // Both banks, started together and one during the other's check
  task automatic test_banks();
    longint frame;
    int done_before[2];
    solo = 0;
    for (int t = 0; t < 8; t++) begin
      random_table(0, $urandom_range(3), MAX_ENTRIES / 8, frame);
      random_table(1, $urandom_range(3), MAX_ENTRIES / 8, frame);
      if (t % 3 == 2) tbl_cfg[1].bvn_len = tbl_cfg[1].bvn_len + LBS_FLEN_W'(N);
      done_before[0] = done_count[0];
      done_before[1] = done_count[1];
      if (t % 2 == 0) begin
        int first;
        // The bank checked less recently goes first
        first = 1 - last_finished;
        check_start = 2'b11;
        step();
        if (bank_checking != 2'b11) fail("both banks not under check");
        wait_done(first, done_before[first] + 1);
        if (done_count[1-first] != done_before[1-first])
          fail($sformatf("bank %0d checked before bank %0d", 1 - first, first));
      end else begin
        start_check(t % 4 == 1 ? 0 : 1);
        step($urandom_range(40));
        start_check(t % 4 == 1 ? 1 : 0);
      end
      wait_done(0, done_before[0] + 1);
      wait_done(1, done_before[1] + 1);
      step(2);
      if (!bank_ready[0]) fail("bank 0 not ready");
      if (bank_ready[1] != (t % 3 != 2)) fail("bank 1 result wrong");
    end

    // A ready bank keeps its plan while the other is checked
    begin
      lbs_bvn_plan_t kept;
      kept = plan[0];
      random_table(1, 0, MAX_ENTRIES / 8, frame);
      check_bank(1);
      if (plan[0] !== kept || !bank_ready[0]) fail("bank 0 plan changed by a check of bank 1");
    end
  endtask

  // Excluded masks of every size from none to N - 1
  task automatic test_excluded();
    longint frame;
    for (int d = 0; d < N; d += (N > 8 ? 3 : 1)) begin
      random_table(d % 2, d, MAX_ENTRIES / 16, frame);
      check_bank(d % 2);
      if (!bank_ready[d%2]) fail($sformatf("table with %0d excluded refused", d));
    end
    random_table(0, N - 1, MAX_ENTRIES / 16, frame);
    check_bank(0);
  endtask

  // Random tables, some with one fault, at the largest size too
  task automatic test_random();
    longint frame;
    for (int t = 0; t < 40; t++) begin
      int bank;
      int h;
      bank = $urandom_range(1);
      random_table(bank, $urandom_range(N / 2), MAX_ENTRIES / 4, frame);
      h = $urandom_range(int'(tbl_cfg[bank].entries) - 1);
      unique case ($urandom_range(
          9
      ))
        0: mem[bank][h] = mem[bank][h] ^ (32'd1 << $urandom_range(15));
        1: ded_at[bank][h] = 1;
        2: sec_at[bank][h] = 1;
        3: tbl_cfg[bank].entries = tbl_cfg[bank].entries + 1'b1;
        4: tbl_cfg[bank].excluded = tbl_cfg[bank].excluded ^ (32'd1 << $urandom_range(N - 1));
        default: ;
      endcase
      check_bank(bank);
    end

    // The largest table: H entries of the build, weights of one stratum
    begin
      logic [31:0] words[$];
      for (int i = 0; i < MAX_ENTRIES; i++) words.push_back(entry_word(64));
      load_words(1, words);
      set_cfg(1, MAX_ENTRIES, MAX_ENTRIES * 64, '0);
      check_bank(1);
      if (!bank_ready[1]) fail("largest table refused");
    end
  endtask

  // A table of the BvN model's test cases at one node, against the plan that the model wrote for
  // it: +table names the table file (every node's words) and +expect the selector expectation
  // file (summary, then per stratum start, count, uses, fetch pointer and round, four visits).
  logic [31:0] table_image [  LBS_MAX_NODES*DEPTH];
  logic [31:0] expect_image[LBS_BVN_MAX_FRAME+256];

  task automatic test_model();
    string table_file;
    string expect_file;
    int entries;
    int node;
    int at;
    lbs_bvn_plan_t got;
    logic [31:0] words[$];
    if (!$value$plusargs("table=%s", table_file) || !$value$plusargs("expect=%s", expect_file))
      $fatal(1, "model test needs +table and +expect");
    foreach (table_image[i]) table_image[i] = 'x;
    foreach (expect_image[i]) expect_image[i] = 'x;
    $readmemh(table_file, table_image);
    $readmemh(expect_file, expect_image);
    entries = int'(expect_image[0]);
    node = int'(expect_image[5]);
    for (int h = 0; h < entries; h++) words.push_back(table_image[node*entries+h]);
    load_words(0, words);
    set_cfg(0, entries, longint'(expect_image[1]), expect_image[3]);
    check_bank(0);
    got = plan[0];
    if (!bank_ready[0]) fail("model table refused");
    if (32'(got.tb) != expect_image[1] || 32'(got.wsum) != expect_image[2] ||
        got.excluded != expect_image[3] || got.sig != expect_image[4])
      fail($sformatf(
           "summary tb %0d wsum %0d excluded %h sig %h, model %0d %0d %h %h",
           got.tb,
           got.wsum,
           got.excluded,
           got.sig,
           expect_image[1],
           expect_image[2],
           expect_image[3],
           expect_image[4]
           ));
    at = 7;
    for (int s = 0; s < LBS_BVN_STRATA; s++) begin
      logic [31:0] want[9];
      logic [31:0] seen[9];
      for (int i = 0; i < 9; i++) want[i] = expect_image[at+i];
      at += 9;
      seen[0] = 32'(got.stratum[s].start);
      seen[1] = 32'(got.stratum[s].count);
      seen[2] = 32'(got.stratum[s].uses);
      seen[3] = 32'(got.stratum[s].fetch_ptr);
      seen[4] = 32'(got.stratum[s].fetch_round);
      for (int k = 0; k < LBS_BVN_PRIME; k++) begin
        seen[5+k] = {25'd0, got.prime[s][k].valid, got.prime[s][k].out, got.prime[s][k].extra};
      end
      for (int i = 0; i < 9; i++) begin
        if (seen[i] !== want[i])
          fail($sformatf("stratum %0d word %0d is %h, model %h", s, i, seen[i], want[i]));
      end
    end
    $display("model table of %0d entries at node %0d, signature %h", entries, node, got.sig);
  endtask

  // A register reset in mid-check clears every bank, and a check right after it works
  task automatic test_reset();
    longint frame;
    random_table(0, 0, MAX_ENTRIES / 8, frame);
    check_bank(0);
    random_table(1, 0, MAX_ENTRIES / 8, frame);
    start_check(1);
    step(int'(tbl_cfg[1].entries) / 2);
    preset_n = 1'b0;
    step(3);
    if (bank_ready != '0 || bank_checking != '0 || plan[0] != '0 || plan[1] != '0)
      fail("register reset left a bank ready or checking");
    preset_n = 1'b1;
    check_start[1] = 1'b1;
    step();
    wait_done(1, done_count[1] + 1);
    step(2);
    if (!bank_ready[1] || bank_ready[0]) fail("banks after reset and a new check");
  endtask

  // Results that the datapath must see through a register reset, from the reference
  logic [1:0] expect_ready;
  lbs_bvn_cause_e expect_cause[2];
  lbs_bvn_plan_t expect_plan[2];
  int unsigned held_compares;

  function automatic void expect_result(int bank, result_t want);
    expect_ready[bank] = want.cause == LBS_BVN_OK;
    expect_cause[bank] = want.cause;
    expect_plan[bank]  = want.plan;
  endfunction

  function automatic void expect_cleared(int bank);
    expect_ready[bank] = 1'b0;
    expect_cause[bank] = LBS_BVN_OK;
    expect_plan[bank]  = '0;
  endfunction

  function automatic void compare_results(string when);
    held_compares++;
    for (int b = 0; b < 2; b++) begin
      if (bank_ready[b] !== expect_ready[b] || cause[b] !== expect_cause[b])
        fail($sformatf(
             "%s: bank %0d ready %b cause %s, expected %b %s",
             when,
             b,
             bank_ready[b],
             cause[b].name(),
             expect_ready[b],
             expect_cause[b].name()
             ));
      if (plan[b] !== expect_plan[b]) fail($sformatf("%s: bank %0d plan changed", when, b));
    end
  endfunction

  // Bank 0 with an accepted plan and bank 1 with a refused table
  task automatic prepare_banks();
    longint frame;
    random_table(0, $urandom_range(N / 4), MAX_ENTRIES / 8, frame);
    check_bank(0);
    expect_result(0, reference(0));
    random_table(1, 0, MAX_ENTRIES / 8, frame);
    tbl_cfg[1].bvn_len = tbl_cfg[1].bvn_len + LBS_FLEN_W'(N);
    check_bank(1);
    expect_result(1, reference(1));
    if (!expect_ready[0] || expect_ready[1]) fail("bench tables not accepted and refused");
    compare_results("before the reset");
  endtask

  // A register reset as the reset sequencer runs it: isolation from now on, the reset lead
  // cycles later, and the lift trail cycles after the release. The configuration reads its
  // reset value from the reset on, so the lift drops both banks in the cycle after it.
  task automatic steps_compared(int count, string when);
    for (int i = 0; i < count; i++) begin
      step();
      compare_results(when);
    end
  endtask

  task automatic sequenced_reset(int lead, int held, int trail);
    sequenced_iso = 1'b1;
    compare_results("first isolated cycle");
    steps_compared(lead, "isolated before the reset");

    preset_n   = 1'b0;
    tbl_cfg[0] = '0;
    tbl_cfg[1] = '0;
    #1;
    compare_results("reset asserted");
    steps_compared(held, "in reset");

    preset_n = 1'b1;
    steps_compared(trail, "isolated after the release");

    sequenced_iso = 1'b0;
    compare_results("lift cycle");
    step();
    expect_cleared(0);
    expect_cleared(1);
    compare_results("cycle after the lift");
    if (bank_checking != '0) fail("a bank under check after the register reset");
  endtask

  // Register resets with power-on and isolation apart, as lbs_top drives them
  task automatic test_reg_reset();
    int done_before;
    int unsigned isolated_before;
    int unsigned open_before;
    int finish_steps;
    lbs_tbl_cfg_t saved;
    longint frame;

    sequenced = 1'b1;

    // Plain resets, with the reset two or three cycles into the isolation
    for (int lead = 2; lead <= 3; lead++) begin
      for (int trail = 2; trail <= 5; trail += 3) begin
        prepare_banks();
        sequenced_reset(lead, 4 + $urandom_range(20), trail);
      end
    end

    // A check start from a write accepted in the cycle before the isolation. The old plan is
    // kept, the check dies with the reset and gives no result.
    prepare_banks();
    done_before = done_count[0];
    isolated_before = isolated_done;
    check_start[0] = 1'b1;
    sequenced_reset(2, 6, 3);
    step(MAX_ENTRIES + 80);
    if (done_count[0] != done_before || isolated_done != isolated_before || bank_ready[0])
      fail("a check started at the isolation gave a result");

    // A check that ends just before or during the isolation. The check time is fixed by
    // granting every read.
    grant_percent = 100;
    prepare_banks();
    random_table(1, 0, MAX_ENTRIES / 8, frame);
    saved = tbl_cfg[1];
    open_before = open_done;
    start_check(1);
    finish_steps = 0;
    while (open_done == open_before && finish_steps < 100_000) begin
      step();
      finish_steps++;
    end
    step(2);
    expect_result(1, reference(1));
    compare_results("check before the sweep");
    isolated_before = isolated_done;
    for (int k = finish_steps - 4; k <= finish_steps + 1; k++) begin
      random_table(0, 0, MAX_ENTRIES / 8, frame);
      check_bank(0);
      expect_result(0, reference(0));
      tbl_cfg[1]  = saved;
      open_before = open_done;
      start_check(1);
      step(k);

      // A done event now comes from the cycle before the isolation, whose result is taken
      if (open_done != open_before || ev.check_done) expect_result(1, reference(1));
      else expect_cleared(1);
      sequenced_reset(2, 5, 2);
    end
    if (isolated_done == isolated_before) fail("no check ended while isolated");

    // Power-on in the middle of a register reset clears the results at once, and its release
    // under isolation keeps them cleared
    prepare_banks();
    sequenced_iso = 1'b1;
    step(2);
    preset_n   = 1'b0;
    tbl_cfg[0] = '0;
    tbl_cfg[1] = '0;
    step(2);
    compare_results("register reset before power-on");
    sequenced_por_n = 1'b0;
    #1;
    expect_cleared(0);
    expect_cleared(1);
    compare_results("power-on");
    step(3);
    sequenced_por_n = 1'b1;
    step(2);
    preset_n = 1'b1;
    step(3);
    compare_results("power-on released while isolated");
    sequenced_iso = 1'b0;
    step();
    compare_results("after power-on");

    // A check started in the first cycle after the lift works
    random_table(0, 0, MAX_ENTRIES / 8, frame);
    check_bank(0);
    if (!bank_ready[0]) fail("check after the register reset refused");
    $display("%0d held-result compares, %0d checks ended while isolated", held_compares,
             isolated_done);
  endtask

  initial begin
    #(10 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    preset_n = 1'b0;
    sequenced = 1'b0;
    sequenced_por_n = 1'b1;
    sequenced_iso = 1'b0;
    check_start = '0;
    bank_clear = '0;
    rd_gnt = 1'b0;
    tbl_cfg[0] = '0;
    tbl_cfg[1] = '0;
    solo = 1;
    restarts = 0;
    last_finished = 1;
    worst_overhead = 0;
    resp[0] = '0;
    resp[1] = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "strata";
    if (!$value$plusargs("grant=%d", grant_percent)) grant_percent = 70;

    // The reference CRC against the CRC-32/BZIP2 check value
    begin
      logic [31:0] crc;
      string digits;
      digits = "123456789";
      crc = 32'hffff_ffff;
      for (int i = 0; i < digits.len(); i++) crc = crc_byte(crc, digits[i]);
      if ((crc ^ 32'hffff_ffff) != 32'hfc89_1918) fail("reference CRC check value");
    end

    step(3);
    preset_n = 1'b1;
    step(2);

    case (test_name)
      "strata": test_strata();
      "full": test_full();
      "causes": test_causes();
      "restart": test_restart();
      "banks": test_banks();
      "excluded": test_excluded();
      "random": test_random();
      "reset": test_reset();
      "reg_reset": test_reg_reset();
      "model": test_model();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    step(4);

    if (checks_seen == 0) fail("no check finished");
    if (test_name == "restart" && restarts == 0) fail("no check was restarted by a write");
    $display(
        "%s: %0d checks, %0d refused (count %0d, length %0d, order %0d, ecc %0d), %0d restarts",
        test_name, checks_seen, refused_seen, cause_seen[1], cause_seen[2], cause_seen[3],
        cause_seen[4], restarts);
    if (solo) $display("longest lone check: H + %0d cycles plus denied reads", worst_overhead);
    $display("accepted strata of 1, 2, 3, 4, more entries: %0d %0d %0d %0d %0d",
             stratum_sizes_seen[0], stratum_sizes_seen[1], stratum_sizes_seen[2],
             stratum_sizes_seen[3], stratum_sizes_seen[4]);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
