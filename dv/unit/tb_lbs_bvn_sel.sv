// Testbench of the BvN selector against the reference model's entry sequences

`ifndef LBS_TB_CFG
`define LBS_TB_CFG LBS_CFG_DEFAULT
`endif

module tb_lbs_bvn_sel;
  import lbs_pkg::*;

  localparam lbs_cfg_t CFG = lbs_pkg::`LBS_TB_CFG;
  localparam int N = CFG.nodes;
  localparam int BANK_WORDS = 1 << LBS_TBL_ADDR_W;
  localparam int SUMMARY_WORDS = 7;
  localparam int STRATUM_WORDS = 5 + LBS_BVN_PRIME;
  localparam int PLAN_WORDS = SUMMARY_WORDS + LBS_BVN_STRATA * STRATUM_WORDS;
  localparam int EXPECT_WORDS = PLAN_WORDS + LBS_BVN_MAX_FRAME;
  localparam int EXCLUDED_CODE = 'h400;
  localparam logic [31:0] UNREAD = 32'hffff_ffff;
  localparam int LAG_TARGET = 4;
  localparam int CHECK_SLACK = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic preset_n = 1'b0;

  always #5 clk = ~clk;

  // DUT ports
  lbs_tbl_cfg_t                      tbl_cfg       [2];
  logic           [             1:0] check_start;
  logic           [             1:0] bank_clear;
  logic           [             1:0] bank_ready;
  logic           [             1:0] bank_checking;
  lbs_bvn_cause_e                    cause         [2];
  lbs_bvn_plan_t                     plan          [2];
  logic                              step_valid;
  lbs_bvn_step_t                     step;
  logic                              pick_valid;
  lbs_bvn_pick_t                     pick;
  logic                              tbl_rd_req;
  logic           [LBS_TBL_ADDR_W:0] tbl_rd_addr;
  logic                              tbl_rd_gnt;
  logic                              tbl_rd_valid;
  logic           [            31:0] tbl_rd_data;
  logic                              tbl_rd_sec;
  logic                              tbl_rd_ded;
  lbs_bvn_ev_t                       ev;
  logic                              step_must_err = 1'b0;

  lbs_bvn_sel #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .por_n        (preset_n),
      .preset_n     (preset_n),
      .iso          (!preset_n),
      .tbl_cfg      (tbl_cfg),
      .check_start  (check_start),
      .bank_clear   (bank_clear),
      .bank_ready   (bank_ready),
      .bank_checking(bank_checking),
      .cause        (cause),
      .plan         (plan),
      .step_valid   (step_valid),
      .step         (step),
      .pick_valid   (pick_valid),
      .pick         (pick),
      .tbl_rd_req   (tbl_rd_req),
      .tbl_rd_addr  (tbl_rd_addr),
      .tbl_rd_gnt   (tbl_rd_gnt),
      .tbl_rd_valid (tbl_rd_valid),
      .tbl_rd_data  (tbl_rd_data),
      .tbl_rd_sec   (tbl_rd_sec),
      .tbl_rd_ded   (tbl_rd_ded),
      .ev           (ev)
  );

  // ---------------------------------------------------------------------------------------------
  // Table RAM, both banks, with the read port's two-cycle data path
  // ---------------------------------------------------------------------------------------------

  logic [31:0] ram[2*BANK_WORDS];
  logic read_stage_valid[2] = '{1'b0, 1'b0};
  logic [LBS_TBL_ADDR_W:0] read_stage_addr[2];
  logic [1:0] read_stage_fault[2];  // {ded, sec}
  int reads_of_bank[2];
  bit read_seen[2][BANK_WORDS];

  // One read of the running bank from a chosen position on gets a single or a double error
  typedef enum int {
    FAULT_NONE,
    FAULT_SEC,
    FAULT_DED
  } fault_e;

  fault_e fault_kind = FAULT_NONE;
  int fault_pos = -1;
  bit fault_armed = 1'b0;
  bit fault_done = 1'b0;
  int fault_entry = -1;
  int last_step_pos = -1;
  int fault_step = -1;
  int sec_events = 0;
  int ded_events = 0;
  int run_bank;
  int fault_bank;

  // With +deny=K the read port denies every K-th cycle in which no step is issued and no check
  // runs, as the schedule table denies a fetch that meets a frame lookup. Without it every read is
  // granted.
  int deny_every = 0;
  int denied_fetches = 0;
  bit deny_now = 1'b0;

  always @(negedge clk) begin
    deny_now <= deny_every > 0 && (cycle % deny_every == 0) && bank_checking == '0;
  end

  assign tbl_rd_gnt = !(deny_now && !step_valid);

  always @(posedge clk) if (tbl_rd_req && !tbl_rd_gnt && rst_n) denied_fetches++;
  assign tbl_rd_valid = read_stage_valid[1];
  assign tbl_rd_sec = read_stage_valid[1] && read_stage_fault[1][0];
  assign tbl_rd_ded = read_stage_valid[1] && read_stage_fault[1][1];
  // A double error flips VALID and an ID bit but leaves the weight, so that a check refuses the
  // table for the error alone and not for its length or order as well
  assign tbl_rd_data = read_stage_fault[1][1] ? ram[read_stage_addr[1]] ^ 32'h0060_0000 :
      ram[read_stage_addr[1]];

  always @(posedge clk) begin
    logic [1:0] fault;
    fault = 2'b00;
    if (tbl_rd_req && tbl_rd_gnt && fault_armed && !fault_done && last_step_pos >= fault_pos &&
        tbl_rd_addr[LBS_TBL_ADDR_W] == fault_bank[0]) begin
      fault = fault_kind == FAULT_DED ? 2'b10 : 2'b01;
      fault_done = 1'b1;
      fault_entry = int'(tbl_rd_addr[LBS_TBL_ADDR_W-1:0]);
      fault_step = last_step_pos;
    end
    read_stage_valid[0] <= tbl_rd_req && tbl_rd_gnt;
    read_stage_addr[0]  <= tbl_rd_addr;
    read_stage_fault[0] <= fault;
    read_stage_valid[1] <= read_stage_valid[0];
    read_stage_addr[1]  <= read_stage_addr[0];
    read_stage_fault[1] <= read_stage_fault[0];
    if (tbl_rd_req && tbl_rd_gnt) begin
      reads_of_bank[tbl_rd_addr[LBS_TBL_ADDR_W]]++;
      read_seen[tbl_rd_addr[LBS_TBL_ADDR_W]][tbl_rd_addr[LBS_TBL_ADDR_W-1:0]] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Test files
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    string name;
    int entries;
    int frame;
    int uses;
    logic [31:0] mask;
    logic [31:0] sig;
    int node;
    int lag_milli;
    logic [31:0] plan_words[PLAN_WORDS];
    int entry_at[];
    logic [31:0] words[];
  } table_t;

  // Test files sit in dv/tests/cases of the repository; tests run a few folders below it
  function automatic string case_file(string name);
    string candidates[$];
    string dir;
    if ($value$plusargs("cases=%s", dir)) candidates.push_back({dir, "/"});
    dir = "";
    for (int up = 0; up < 6; up++) begin
      candidates.push_back({dir, "dv/tests/cases/"});
      dir = {dir, "../"};
    end
    foreach (candidates[n]) begin
      int fd;
      fd = $fopen({candidates[n], name}, "r");
      if (fd != 0) begin
        $fclose(fd);
        return {candidates[n], name};
      end
    end
    $fatal(1, "test file %s not found", name);
    return "";
  endfunction

  // The model's expectation file and this node's words of the table file
  function automatic table_t read_table(string stem);
    table_t loaded;
    string prefix;
    logic [31:0] expect_words[EXPECT_WORDS];
    logic [31:0] table_words[LBS_MAX_NODES*BANK_WORDS];
    foreach (expect_words[i]) expect_words[i] = UNREAD;
    $readmemh(case_file({"seq_", stem, ".hex"}), expect_words);
    prefix = $sformatf("n%0d_", N);
    if (stem.substr(0, prefix.len() - 1) != prefix) begin
      $fatal(1, "table %s is not made for N = %0d", stem, N);
    end
    loaded.name = stem;
    loaded.entries = expect_words[0];
    loaded.frame = expect_words[1];
    loaded.uses = expect_words[2];
    loaded.mask = expect_words[3];
    loaded.sig = expect_words[4];
    loaded.node = expect_words[5];
    loaded.lag_milli = expect_words[6];
    foreach (loaded.plan_words[i]) loaded.plan_words[i] = expect_words[i];
    if (loaded.frame < N || loaded.frame > LBS_BVN_MAX_FRAME ||
        expect_words[PLAN_WORDS+loaded.frame-1] == UNREAD ||
        (loaded.frame < LBS_BVN_MAX_FRAME && expect_words[PLAN_WORDS+loaded.frame] != UNREAD)) begin
      $fatal(1, "%s: sequence length does not match T_b = %0d", stem, loaded.frame);
    end
    loaded.entry_at = new[loaded.frame];
    foreach (loaded.entry_at[p]) loaded.entry_at[p] = expect_words[PLAN_WORDS+p];

    $readmemh(case_file({"tbl_", stem, ".hex"}), table_words, 0, N * loaded.entries - 1);
    loaded.words = new[loaded.entries];
    foreach (loaded.words[h]) loaded.words[h] = table_words[loaded.node*loaded.entries+h];
    return loaded;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------------------------

  int errors = 0;
  longint cycle = 0;

  table_t run_table;
  table_t other_table;

  // Steps in flight and the lags of the running frame
  typedef struct packed {
    bit restart;
    int pos;
    bit excluded;
    bit must_err;
    longint issued;
  } step_rec_t;

  step_rec_t in_flight[$];
  int frame_uses[];
  int frame_picks;
  longint lag_worst_num;  // |p w - j T_b|, lag = num / T_b periods
  int lag_worst_entry;
  int lag_worst_use;
  int lag_worst_pos;
  int lag_misses;
  int observed_first[];
  int observed_now[];
  bit expect_err;
  int picks_checked;
  int err_picks;
  int case_log;
  bit measure_lag = 1'b1;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $error("%s", msg);
  endfunction

  function automatic int mod(int a, int b);
    return ((a % b) + b) % b;
  endfunction

  function automatic bit excluded_at(table_t t, int pos);
    return t.mask[mod(-pos, N)];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Pick monitor
  // ---------------------------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (ev.sec && rst_n && preset_n) sec_events++;
    if (ev.ded && rst_n && preset_n) ded_events++;
    if (!rst_n) in_flight.delete();
    if (step_valid && rst_n) begin
      step_rec_t rec;
      rec.restart = step.restart;
      rec.pos = int'(step.pos);
      rec.excluded = step.excluded;
      rec.must_err = step_must_err;
      rec.issued = cycle;
      in_flight.push_back(rec);
    end

    if (pick_valid && rst_n) begin
      if (in_flight.size() == 0) begin
        fail($sformatf("cycle %0d: pick without a step", cycle));
      end else begin
        step_rec_t rec;
        rec = in_flight.pop_front();
        if (cycle - rec.issued != LBS_BVN_SEL_LAT) begin
          fail($sformatf("cycle %0d: pick %0d cycles after its step", cycle, cycle - rec.issued));
        end
        check_pick(rec, pick);
      end
    end
    if (in_flight.size() > 0 && cycle - in_flight[0].issued > LBS_BVN_SEL_LAT) begin
      fail($sformatf("cycle %0d: no pick for the step of position %0d", cycle, in_flight[0].pos));
      void'(in_flight.pop_front());
    end
  end

  // After an uncorrectable error the picks may carry err, which then holds until the restart,
  // and must carry it by the first use of the damaged entry
  bit err_held = 1'b0;
  bit cut_held = 1'b0;
  int cut_err_picks = 0;
  int err_deadline = -1;
  int err_frame_picks = 0;

  function automatic void check_pick(step_rec_t rec, lbs_bvn_pick_t got);
    int want;
    logic [31:0] word;
    if (expect_err) begin
      if (!got.err) fail($sformatf("position %0d: no err before the first restart", rec.pos));
      err_picks++;
      return;
    end
    if (rec.restart) begin
      err_held = 1'b0;
      cut_held = 1'b0;
    end
    if (rec.must_err || cut_held) begin
      if (!got.err) fail($sformatf("position %0d: no err after the run's plan was cut", rec.pos));
      cut_held = 1'b1;
      cut_err_picks++;
      return;
    end
    if (err_held && !got.err)
      fail($sformatf("position %0d: err dropped before a restart", rec.pos));
    if (got.err) begin
      if (!(fault_kind == FAULT_DED && fault_done && fault_bank == run_bank)) begin
        fail($sformatf("%s position %0d: err set", run_table.name, rec.pos));
      end
      err_held = 1'b1;
      err_frame_picks++;
      return;
    end
    if (err_deadline >= 0 && rec.pos >= err_deadline) begin
      fail($sformatf(
           "position %0d: no err at the use of entry %0d after its double error",
           rec.pos,
           fault_entry
           ));
      err_deadline = -1;
    end
    want = run_table.entry_at[rec.pos];
    if (rec.excluded) begin
      if (got.used)
        fail($sformatf("%s position %0d: used in an excluded slot", run_table.name, rec.pos));
      if (want != EXCLUDED_CODE)
        fail($sformatf("%s position %0d: excluded, the model uses it", run_table.name, rec.pos));
      return;
    end
    word = run_table.words[want];
    picks_checked++;
    if (!got.used || int'(got.entry) != want || got.valid != word[21] ||
        (word[21] && got.out != word[20:16])) begin
      string line;
      line = $sformatf(
          "%s position %0d: model entry %0d (valid %0d out %0d), observed %s",
          run_table.name,
          rec.pos,
          want,
          word[21],
          word[20:16],
          describe(
              got
          )
      );
      fail(line);
      $fdisplay(case_log, "%s", line);
    end
    count_use(rec.pos, int'(got.entry));
  endfunction

  function automatic string describe(lbs_bvn_pick_t got);
    return
        $sformatf("used %0d entry %0d valid %0d out %0d", got.used, got.entry, got.valid, got.out);
  endfunction

  // Uses per entry and lag against j T_b / w_h, in the observed order
  function automatic void count_use(int pos, int h);
    longint weight;
    longint num;
    int j;
    if (h >= run_table.entries) return;
    weight = longint'(run_table.words[h][15:0]) + 1;
    j = frame_uses[h];
    num = longint'(pos) * weight - longint'(j) * run_table.frame;
    if (num < 0) num = -num;
    if (measure_lag && num > lag_worst_num) begin
      lag_worst_num   = num;
      lag_worst_entry = h;
      lag_worst_use   = j;
      lag_worst_pos   = pos;
    end
    if (num > longint'(LAG_TARGET) * run_table.frame) lag_misses++;
    frame_uses[h]++;
    frame_picks++;
    observed_now[pos] = h;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Driving
  // ---------------------------------------------------------------------------------------------

  int spacing_max;

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reset_all();
    rst_n <= 1'b0;
    preset_n <= 1'b0;
    step_valid <= 1'b0;
    step <= '0;
    check_start <= '0;
    bank_clear <= '0;
    foreach (tbl_cfg[b]) tbl_cfg[b] <= '0;
    wait_cycles(5);
    rst_n <= 1'b1;
    preset_n <= 1'b1;
    wait_cycles(2);
  endtask

  task automatic load_bank(int bank, table_t t);
    foreach (t.words[h]) ram[bank*BANK_WORDS+h] = t.words[h];
  endtask

  function automatic lbs_tbl_cfg_t config_of(int bank, table_t t);
    lbs_tbl_cfg_t cfg;
    cfg = '0;
    cfg.ready = 1'b1;
    cfg.epoch = LBS_EPOCH_W'(bank + 3);
    cfg.mode = LBS_TBL_BVN;
    cfg.entries = LBS_BVN_CNT_W'(t.entries);
    cfg.bvn_len = LBS_FLEN_W'(t.frame);
    cfg.excluded = t.mask;
    return cfg;
  endfunction

  // Configuration write, then READY written 1: clear, then the check start
  task automatic start_check(int bank, table_t t);
    start_check_cfg(bank, config_of(bank, t));
  endtask

  task automatic start_check_cfg(int bank, lbs_tbl_cfg_t cfg);
    tbl_cfg[bank] <= cfg;
    bank_clear[bank] <= 1'b1;
    @(posedge clk);
    bank_clear[bank] <= 1'b0;
    @(posedge clk);
    reads_of_bank[bank] = 0;
    for (int h = 0; h < BANK_WORDS; h++) read_seen[bank][h] = 1'b0;
    check_start[bank] <= 1'b1;
    @(posedge clk);
    check_start[bank] <= 1'b0;
  endtask

  // A check that must end refused with the given cause
  task automatic refused_check(int bank, table_t t, string fault);
    lbs_tbl_cfg_t cfg = config_of(bank, t);
    lbs_bvn_cause_e want;
    int waited = 0;
    bit refused_seen = 1'b0;
    int heavy = -1;
    case (fault)
      "count": begin
        cfg.entries = '0;
        want = LBS_BVN_COUNT;
      end
      "length": begin
        cfg.bvn_len = LBS_FLEN_W'(t.frame < LBS_BVN_MAX_FRAME ? t.frame + N : t.frame - N);
        want = LBS_BVN_LENGTH;
      end
      "order": begin
        for (int h = 1; h < t.entries && heavy < 0; h++) begin
          if ($clog2(int'(t.words[h][15:0]) + 2) < $clog2(int'(t.words[0][15:0]) + 2)) heavy = h;
        end
        if (heavy < 0) $fatal(1, "%s has one stratum, so no order fault", t.name);
        ram[bank*BANK_WORDS] = t.words[heavy];
        ram[bank*BANK_WORDS+heavy] = t.words[0];
        want = LBS_BVN_ORDER;
      end
      "ecc": begin
        fault_kind = FAULT_DED;
        fault_bank = bank;
        fault_pos = -1;
        fault_done = 1'b0;
        fault_armed = 1'b1;
        want = LBS_BVN_ECC;
      end
      default: $fatal(1, "+other_fault=%s: count, length, order or ecc", fault);
    endcase
    start_check_cfg(bank, cfg);
    while (waited <= 2 * t.entries + CHECK_SLACK) begin
      @(posedge clk);
      waited++;
      if (ev.refused) refused_seen = 1'b1;
      if (!bank_checking[bank] && refused_seen) break;
    end
    if (bank_ready[bank] || cause[bank] != want || !refused_seen) begin
      fail($sformatf(
           "bank %0d with the %s fault: ready %0d, cause %0d, refused event %0d, want cause %0d",
           bank,
           fault,
           bank_ready[bank],
           cause[bank],
           refused_seen,
           want
           ));
    end else begin
      $display(
          "bank %0d (%s): refused with cause %0d for the %s fault, %0d cycles after the check start",
          bank, t.name, cause[bank], fault, waited);
    end
    if (fault == "order") load_bank(bank, t);
    fault_armed = 1'b0;
    fault_kind  = FAULT_NONE;
    sec_events  = 0;
    ded_events  = 0;
  endtask

  // Ready within H + 64 cycles plus the cycles that the selector's fetches of the running bank
  // take from the check, every entry read once, and the plan as the model has it
  task automatic finish_check(int bank, table_t t);
    int waited = 0;
    int lost = 0;
    int other_reads = reads_of_bank[1-bank];
    bit done_seen = 1'b0;
    while (waited <= t.entries + CHECK_SLACK + lost) begin
      @(posedge clk);
      waited++;
      lost = reads_of_bank[1-bank] - other_reads;
      if (ev.check_done) done_seen = 1'b1;
      if (ev.refused) fail($sformatf("bank %0d: refused, cause %0d", bank, cause[bank]));
      if (!bank_checking[bank] && (bank_ready[bank] || done_seen)) break;
    end
    if (!bank_ready[bank]) begin
      fail($sformatf(
           "bank %0d (%s): not ready %0d cycles after the check start, %0d lost to the other bank, cause %0d",
           bank,
           t.name,
           waited,
           lost,
           cause[bank]
           ));
      return;
    end
    $display(
        "bank %0d (%s): ready %0d cycles after the check start, H = %0d, %0d cycles lost to the other bank",
        bank, t.name, waited, t.entries, lost);
    if (cause[bank] != LBS_BVN_OK) fail($sformatf("bank %0d: cause %0d", bank, cause[bank]));
    check_plan(bank, t);
  endtask

  task automatic check_reads(int bank, table_t t);
    int missing = 0;
    for (int h = 0; h < t.entries; h++) if (!read_seen[bank][h]) missing++;
    if (missing != 0) fail($sformatf("bank %0d: %0d entries not read by the check", bank, missing));
  endtask

  function automatic void check_plan(int bank, table_t t);
    lbs_bvn_plan_t got = plan[bank];
    if (!got.ok) fail($sformatf("bank %0d: plan not ok", bank));
    if (got.tb != LBS_FLEN_W'(t.frame)) fail($sformatf("bank %0d: plan T_b %0d", bank, got.tb));
    if (got.wsum != LBS_BVN_USES_W'(t.uses))
      fail($sformatf("bank %0d: plan W %0d, model %0d", bank, got.wsum, t.uses));
    if (got.excluded != t.mask) fail($sformatf("bank %0d: plan X %h", bank, got.excluded));
    if (got.sig != t.sig) fail($sformatf("bank %0d: signature %h, model %h", bank, got.sig, t.sig));
    for (int s = 0; s < LBS_BVN_STRATA; s++) begin
      int base = SUMMARY_WORDS + s * STRATUM_WORDS;
      int count = t.plan_words[base+1];
      lbs_bvn_stratum_t st = got.stratum[s];
      if (int'(st.count) != count || int'(st.uses) != t.plan_words[base+2]) begin
        fail($sformatf(
             "bank %0d stratum %0d: count %0d uses %0d, model %0d and %0d",
             bank,
             s,
             st.count,
             st.uses,
             count,
             t.plan_words[base+2]
             ));
      end
      if (count == 0) continue;
      if (int'(st.start) != t.plan_words[base]) begin
        fail($sformatf(
             "bank %0d stratum %0d: start %0d, model %0d", bank, s, st.start, t.plan_words[base]));
      end
      // The round counts modulo 2^s, so a fetch round is compared in that range
      if (int'(st.fetch_ptr) != t.plan_words[base+3] ||
          (int'(st.fetch_round) % (1 << s)) != t.plan_words[base+4]) begin
        fail($sformatf(
             "bank %0d stratum %0d: fetch at %0d round %0d, model %0d round %0d",
             bank,
             s,
             st.fetch_ptr,
             st.fetch_round,
             t.plan_words[base+3],
             t.plan_words[base+4]
             ));
      end
      for (int k = 0; k < LBS_BVN_PRIME; k++) begin
        logic [31:0] want = t.plan_words[base+5+k];
        lbs_bvn_visit_t visit = got.prime[s][k];
        if (visit.valid != want[6] || visit.extra != want[0] ||
            (want[6] && visit.out != want[5:1])) begin
          fail($sformatf(
               "bank %0d stratum %0d visit %0d: {%0d, %0d, %0d}, model {%0d, %0d, %0d}",
               bank,
               s,
               k,
               visit.valid,
               visit.out,
               visit.extra,
               want[6],
               want[5:1],
               want[0]
               ));
        end
      end
    end
  endfunction

  typedef enum int {
    CUT_NONE,
    CUT_CLEAR,
    CUT_CHECK
  } cut_e;

  // A clear or a check start of the running bank can come in the cycle of the step. The step's
  // pick must then carry err, as must its other picks up to the next restart.
  task automatic issue_step(bit restart, int pos, cut_e cut = CUT_NONE, bit must_err = 1'b0);
    int gap;
    step_valid <= 1'b1;
    step.restart <= restart;
    step.bank <= run_bank[0];
    step.pos <= LBS_POS_W'(pos);
    step.excluded <= excluded_at(run_table, pos);
    step_must_err <= must_err || cut != CUT_NONE;
    if (cut == CUT_CLEAR) bank_clear[run_bank] <= 1'b1;
    if (cut == CUT_CHECK) check_start[run_bank] <= 1'b1;
    last_step_pos = pos;
    @(posedge clk);
    step_valid <= 1'b0;
    step_must_err <= 1'b0;
    bank_clear[run_bank] <= 1'b0;
    check_start[run_bank] <= 1'b0;
    gap = spacing_max > 2 ? $urandom_range(spacing_max, 2) : 2;
    wait_cycles(gap - 1);
  endtask

  task automatic begin_frame();
    foreach (frame_uses[h]) frame_uses[h] = 0;
    frame_picks = 0;
  endtask

  // Every entry used exactly w_h times in a whole frame
  task automatic end_frame(string label);
    int wrong = 0;
    wait_cycles(LBS_BVN_SEL_LAT + 2);
    foreach (frame_uses[h]) begin
      if (frame_uses[h] != int'(run_table.words[h][15:0]) + 1) begin
        wrong++;
        if (wrong <= 5)
          fail($sformatf(
               "%s %s: entry %0d used %0d times, weight %0d",
               run_table.name,
               label,
               h,
               frame_uses[h],
               int'(run_table.words[h][15:0]) + 1
               ));
      end
    end
    if (frame_picks != run_table.uses)
      fail($sformatf("%s %s: %0d uses, W = %0d", run_table.name, label, frame_picks, run_table.uses
           ));
    $display("%s %s: %0d uses checked", run_table.name, label, frame_picks);
  endtask

  // One frame from its restart, up to (not including) position stop
  task automatic run_frame(int stop, int other_at);
    begin_frame();
    for (int p = 0; p < stop; p++) begin
      issue_step(p == 0, p);
      if (p == other_at) fork_other_check();
    end
  endtask

  // A frame in which one fetch of the running bank from fault_pos on has a single or a double
  // error. A single error changes nothing, a double one gives err from the use of that entry on.
  task automatic run_fault_frame();
    bit deadline_set = 1'b0;
    fault_armed = 1'b1;
    begin_frame();
    for (int p = 0; p < run_table.frame; p++) begin
      issue_step(p == 0, p);
      if (fault_kind == FAULT_DED && fault_done && !deadline_set) begin
        deadline_set = 1'b1;
        for (int q = fault_step; q < run_table.frame; q++) begin
          if (run_table.entry_at[q] == fault_entry) begin
            err_deadline = q;
            break;
          end
        end
      end
    end
    fault_armed  = 1'b0;
    err_deadline = -1;
    if (!fault_done) begin
      fail($sformatf(
           "no read of bank %0d after position %0d to put the error on", run_bank, fault_pos));
    end
    $display("%s: %s on the read of entry %0d after position %0d, %0d picks with err",
             run_table.name, fault_kind == FAULT_DED ? "double error" : "single error",
             fault_entry, fault_step, err_frame_picks);
    if (fault_kind == FAULT_SEC) begin
      end_frame("frame with a single error");
      if (sec_events == 0 || ded_events != 0) begin
        fail($sformatf("%0d sec and %0d ded events for one single error", sec_events, ded_events));
      end
    end else begin
      wait_cycles(LBS_BVN_SEL_LAT + 2);
      if (ded_events == 0) fail("no ded event for a double error");
    end
    sec_events = 0;
    ded_events = 0;
  endtask

  task automatic swap_banks();
    table_t keep = run_table;
    run_table = other_table;
    other_table = keep;
    run_bank = 1 - run_bank;
    frame_uses = new[run_table.entries];
    observed_now = new[run_table.frame];
  endtask

  // The other bank is loaded, configured and checked while the run goes on
  bit other_active;
  string other_fault = "";
  task automatic fork_other_check();
    int other = 1 - run_bank;
    other_active = 1'b1;
    load_bank(other, other_table);
    fork
      begin
        if (other_fault != "") refused_check(other, other_table, other_fault);
        start_check(other, other_table);
        finish_check(other, other_table);
        check_reads(other, other_table);
        other_active = 1'b0;
      end
    join_none
  endtask

  // The running bank cleared in the cycle of a step, and later its check started again in the
  // cycle of a step. Either ends the run with that step, and the bank gives no frame until its
  // next check has accepted it.
  task automatic run_plan_cuts();
    int at;
    int err_start;
    for (int c = 0; c < 2; c++) begin
      cut_e cut = c == 0 ? CUT_CLEAR : CUT_CHECK;
      string label = c == 0 ? "clear" : "check start";
      at = $urandom_range(run_table.frame - 5, 1);
      err_start = cut_err_picks;
      run_frame(at, -1);
      issue_step(1'b0, at, cut);
      for (int p = at + 1; p <= at + 3; p++) issue_step(1'b0, p);
      if (bank_ready[run_bank] || plan[run_bank].ok || bank_checking[run_bank] != (c == 1)) begin
        fail($sformatf(
             "bank %0d after the %s: ready %0d, plan ok %0d, checking %0d",
             run_bank,
             label,
             bank_ready[run_bank],
             plan[run_bank].ok,
             bank_checking[run_bank]
             ));
      end

      // A restart finds no plan to start from
      issue_step(1'b1, 0, CUT_NONE, 1'b1);
      wait_cycles(LBS_BVN_SEL_LAT + 1);
      if (cut_err_picks - err_start != 5) begin
        fail($sformatf("%0d err picks after the %s at position %0d, expected 5",
                       cut_err_picks - err_start, label, at));
      end
      $display("%s: run ended by a %s in the cycle of the step of position %0d", run_table.name,
               label, at);

      if (c == 0) start_check(run_bank, run_table);
      finish_check(run_bank, run_table);
      run_frame(run_table.frame, -1);
      end_frame($sformatf("frame after the %s", label));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------------

  initial begin
    string stem;
    string other_stem;
    string fault_name;
    int interrupt_at;
    real lag;

    if (!$value$plusargs("table=%s", stem)) $fatal(1, "give +table=<stem>");
    if (!$value$plusargs("other=%s", other_stem))
      other_stem = "n32_t2048_bvn_table_random_s4_x3_17_30";
    if (!$value$plusargs("bank=%d", run_bank)) run_bank = 0;
    if (!$value$plusargs("spacing=%d", spacing_max)) spacing_max = 2;
    void'($value$plusargs("other_fault=%s", other_fault));
    void'($value$plusargs("deny=%d", deny_every));
    if ($value$plusargs("fault=%s", fault_name)) begin
      fault_kind = fault_name == "ded" ? FAULT_DED : fault_name == "sec" ? FAULT_SEC : FAULT_NONE;
      if (fault_kind == FAULT_NONE) $fatal(1, "+fault=%s: sec or ded", fault_name);
      if (!$value$plusargs("fault_pos=%d", fault_pos)) fault_pos = 1000;
      fault_bank = run_bank;
    end
    case_log = $fopen("mismatches.txt", "w");

    run_table = read_table(stem);
    other_table = read_table(other_stem);
    frame_uses = new[run_table.entries];
    observed_first = new[run_table.frame];
    observed_now = new[run_table.frame];
    lag_worst_num = 0;
    lag_misses = 0;
    picks_checked = 0;
    err_picks = 0;
    expect_err = 1'b0;
    foreach (ram[i]) ram[i] = '0;

    reset_all();
    load_bank(run_bank, run_table);
    start_check(run_bank, run_table);
    finish_check(run_bank, run_table);
    check_reads(run_bank, run_table);
    if (reads_of_bank[run_bank] != run_table.entries) begin
      fail($sformatf(
           "bank %0d: the check read %0d times, H = %0d",
           run_bank,
           reads_of_bank[run_bank],
           run_table.entries
           ));
    end

    // A step with no restart since the plan was made has no entry to give
    expect_err = 1'b1;
    issue_step(1'b0, 1);
    issue_step(1'b0, 2);
    wait_cycles(LBS_BVN_SEL_LAT + 1);
    expect_err = 1'b0;
    if (err_picks != 2)
      fail($sformatf("%0d err picks before the first restart, expected 2", err_picks));

    if (fault_kind != FAULT_NONE) run_fault_frame();

    // Frame 0, then frame 1 with the other bank checked during it
    run_frame(run_table.frame, -1);
    end_frame("frame 0");
    observed_first = observed_now;
    run_frame(run_table.frame, run_table.frame / 4);
    end_frame("frame 1");
    wait (!other_active);
    foreach (observed_first[p]) begin
      if (observed_first[p] != observed_now[p]) begin
        fail($sformatf(
             "%s position %0d: frame 1 uses entry %0d, frame 0 entry %0d",
             run_table.name,
             p,
             observed_now[p],
             observed_first[p]
             ));
        break;
      end
    end
    check_plan(run_bank, run_table);

    if ($test$plusargs("cut")) run_plan_cuts();

    // A frame cut short, then a new run from position 0
    interrupt_at = $urandom_range(run_table.frame - 1, 1);
    run_frame(interrupt_at, -1);
    wait_cycles(LBS_BVN_SEL_LAT + 2);
    $display("%s: frame 2 stopped at position %0d", run_table.name, interrupt_at);
    run_frame(run_table.frame, -1);
    end_frame("frame 3");

    // A datapath reset in mid-frame keeps the plans, and the run starts again at position 0
    interrupt_at = $urandom_range(run_table.frame - 1, 1);
    run_frame(interrupt_at, -1);
    rst_n <= 1'b0;
    wait_cycles(3);
    $display("%s: datapath reset after position %0d", run_table.name, interrupt_at);
    if (!bank_ready[run_bank]) begin
      fail($sformatf("bank %0d not ready in a datapath reset", run_bank));
    end
    check_plan(run_bank, run_table);

    // The restart step comes in the first cycle after the reset
    rst_n <= 1'b1;
    run_frame(run_table.frame, -1);
    end_frame("frame 5");

    // A frame of the other bank, then back to this one
    swap_banks();
    measure_lag = 1'b0;
    run_frame(run_table.frame, -1);
    end_frame("frame 6");
    swap_banks();
    measure_lag = 1'b1;
    run_frame(run_table.frame, -1);
    end_frame("frame 7");

    // A register reset in mid-frame clears both plans. The bank is configured again in the first
    // cycle after it, checked, and run from position 0.
    interrupt_at = $urandom_range(run_table.frame - 1, 1);
    run_frame(interrupt_at, -1);
    preset_n <= 1'b0;
    foreach (tbl_cfg[b]) tbl_cfg[b] <= '0;
    wait_cycles(3);
    $display("%s: register reset after position %0d", run_table.name, interrupt_at);
    for (int b = 0; b < 2; b++) begin
      if (bank_ready[b] || bank_checking[b] || plan[b].ok) begin
        fail($sformatf(
             "bank %0d: ready %0d, checking %0d, plan ok %0d in a register reset",
             b,
             bank_ready[b],
             bank_checking[b],
             plan[b].ok
             ));
      end
    end
    preset_n <= 1'b1;
    start_check(run_bank, run_table);
    finish_check(run_bank, run_table);
    if (bank_ready[1-run_bank]) fail("the other bank is ready after a register reset");
    run_frame(run_table.frame, -1);
    end_frame("frame 9");

    if (sec_events != 0 || ded_events != 0) begin
      fail($sformatf(
           "%0d sec and %0d ded events with no error put on a read", sec_events, ded_events));
    end
    lag = real'(lag_worst_num) / real'(run_table.frame);
    $display(
        "worst lag %s: %.3f periods (entry %0d, weight %0d, use %0d at position %0d), model %.3f, target %0d",
        run_table.name, lag, lag_worst_entry, int'(run_table.words[lag_worst_entry][15:0]) + 1,
        lag_worst_use, lag_worst_pos, real'(run_table.lag_milli) / 1000.0, LAG_TARGET);
    if (lag_misses != 0)
      fail($sformatf(
           "%s: %0d uses more than %0d periods from their ideal slot",
           run_table.name,
           lag_misses,
           LAG_TARGET
           ));
    $display("%s: %0d picks checked in %0d cycles", run_table.name, picks_checked, cycle);
    if (deny_every > 0) begin
      $display("%0d table reads denied", denied_fetches);
      if (denied_fetches == 0) fail("no table read was denied");
    end
    $fclose(case_log);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    static longint limit = 16 * longint'(LBS_BVN_MAX_FRAME) * 4;
    wait (cycle > limit);
    $fatal(1, "watchdog: still running after %0d cycles", limit);
  end

endmodule
