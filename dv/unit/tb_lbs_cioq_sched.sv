// Testbench of the CIOQ scheduler against the reference model's vectors for one node

`ifndef LBS_TB_CFG
`define LBS_TB_CFG LBS_CFG_DEFAULT
`endif

module tb_lbs_cioq_sched;
  import lbs_pkg::*;

  localparam lbs_cfg_t CFG = lbs_pkg::`LBS_TB_CFG;
  localparam int N = CFG.nodes;
  localparam int MAX_SLOTS = 8192;
  localparam int MAX_RECORDS = 1024;
  localparam int MAX_CHANGES = 65536;
  localparam int MAX_EVENTS = 8192;
  localparam int HEADER_WORDS = 12;
  localparam int MATCH_W = 9 + 6 * LBS_MAX_NODES;
  localparam int LOOSE_BIT = 8 + 6 * N;
  localparam int REC_FRAME = 1;
  localparam int REC_DOWN = 2;
  localparam int REC_RESET = 3;
  localparam int REC_BIT = 4;
  localparam int REC_END = 15;
  localparam int EV_KINDS = 6;
  localparam int EV_STATE = 5;
  localparam int WATCHDOG_SLACK = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT ports
  lbs_time_t                                             slot_time;
  logic           [        LBS_NODE_W-1:0]               node_id;
  logic                                                  cioq_on;
  logic           [     LBS_MAX_NODES-1:0][LBS_CELL_CNT_W-1:0] dst_cells;
  logic           [     LBS_MAX_NODES-1:0]               dst_down;
  logic                                                  step_valid;
  lbs_cioq_step_t                                        step;
  logic                                                  pick_valid;
  lbs_cioq_pick_t                                        pick;
  logic                                                  rx_valid;
  lbs_cioq_rx_t                                          rx;
  lbs_cioq_tx_t                                          tx_block;
  logic                                                  voter;
  logic                                                  holding;
  lbs_cioq_ev_t                                          ev;
  logic                                                  obs_valid;
  logic           [        LBS_SLOT_W-1:0]               obs_mslot;
  logic           [     LBS_MAX_NODES-1:0][LBS_MAX_NODES-1:0] obs_req;
  logic           [     LBS_MAX_NODES-1:0]               obs_grant_valid;
  logic           [     LBS_MAX_NODES-1:0][LBS_NODE_W-1:0] obs_grant_out;

  lbs_cioq_sched #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_time      (slot_time),
      .node_id        (node_id),
      .cioq_on        (cioq_on),
      .dst_cells      (dst_cells),
      .dst_down       (dst_down),
      .step_valid     (step_valid),
      .step           (step),
      .pick_valid     (pick_valid),
      .pick           (pick),
      .rx_valid       (rx_valid),
      .rx             (rx),
      .tx_block       (tx_block),
      .voter          (voter),
      .holding        (holding),
      .ev             (ev),
      .obs_valid      (obs_valid),
      .obs_mslot      (obs_mslot),
      .obs_req        (obs_req),
      .obs_grant_valid(obs_grant_valid),
      .obs_grant_out  (obs_grant_out)
  );

  // ---------------------------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------------------------

  logic [127:0] ctl_mem[MAX_RECORDS];
  logic [47:0] cells_mem[MAX_CHANGES];
  logic [95:0] rx_mem[MAX_SLOTS];
  logic [95:0] tx_mem[MAX_SLOTS];
  logic [MATCH_W-1:0] match_mem[MAX_SLOTS];
  logic [35:0] req_mem[MAX_CHANGES];
  logic [71:0] ev_mem[MAX_EVENTS];

  // A word that no line of its file loaded reads X in a four-state simulator. Verilator has no X,
  // so there every word is first set to a pattern that no file holds, and that marks it instead.
`ifdef VERILATOR
  localparam logic [127:0] ABSENT = {4{32'h5a3c_e1f7}};
`define LBS_TB_ABSENT(word) ((word) == ABSENT[$bits(word)-1:0])
`else
`define LBS_TB_ABSENT(word) $isunknown(word)
`endif

  string case_name;
  int dut_node;
  int lambda;
  longint base_slot;
  int reset_cycles;
  longint first_mslot;
  longint last_mslot;
  longint last_slot;
  longint run_start;  // first slot in service, the first receive and transmit slot of the files
  // With +entry_jump_rounds=R the unit syncs on a time R rounds off before each entry to service,
  // and enters as the slot timer makes it: the time jumps at the even cycle of the entry slot and
  // the node is in service from its odd cycle.
  int entry_jump_rounds = 0;
  // With +slip_slots=S each span in which the case drops the unit's bit is played as a slip with
  // the bit kept in effect: the unit leaves service in the even cycle of the drop slot, its time
  // jumps by S slots in the odd cycle, and it enters service again as the slot timer makes it
  // where the bit would take effect. The steps and the received blocks follow the unit's time.
  int slip_slots = 0;
  longint first_frame;
  longint last_cycle;

  typedef struct {
    longint start;
    int length;
    bit active;
    logic [LBS_MAX_NODES-1:0] excluded;
  } frame_t;

  frame_t frames[$];
  logic [LBS_MAX_NODES-1:0] down_at[$];
  longint down_cycle[$];
  longint reset_at[$];  // a datapath reset of the unit in mid-run: first cycle, length, return
  int reset_len[$];
  longint back_at[$];
  longint bit_cycle[$];  // the bit in effect from a cycle on
  bit bit_value[$];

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

  task automatic load_case();
    string stem = {"cioq_", case_name};
    int idx;
`ifdef VERILATOR
    foreach (ctl_mem[i]) ctl_mem[i] = ABSENT;
    foreach (cells_mem[i]) cells_mem[i] = ABSENT[47:0];
    foreach (rx_mem[i]) rx_mem[i] = ABSENT[95:0];
    foreach (tx_mem[i]) tx_mem[i] = ABSENT[95:0];
    foreach (match_mem[i]) match_mem[i] = ABSENT[MATCH_W-1:0];
    foreach (req_mem[i]) req_mem[i] = ABSENT[35:0];
    foreach (ev_mem[i]) ev_mem[i] = ABSENT[71:0];
`endif
    $readmemh(case_file({stem, "_ctl.hex"}), ctl_mem);
    $readmemh(case_file({stem, "_cells.hex"}), cells_mem);
    $readmemh(case_file({stem, "_rx.hex"}), rx_mem);
    $readmemh(case_file({stem, "_tx.hex"}), tx_mem);
    $readmemh(case_file({stem, "_match.hex"}), match_mem);
    $readmemh(case_file({stem, "_req.hex"}), req_mem);
    $readmemh(case_file({stem, "_ev.hex"}), ev_mem);

    for (int w = 0; w < HEADER_WORDS; w++) begin
      if (`LBS_TB_ABSENT(ctl_mem[w])) $fatal(1, "%s: header word %0d missing", case_name, w);
    end
    if (int'(ctl_mem[0]) != N) $fatal(1, "%s is made for N = %0d", case_name, int'(ctl_mem[0]));
    dut_node = int'(ctl_mem[1]);
    lambda = int'(ctl_mem[2]);
    base_slot = (longint'(ctl_mem[3]) << 24) | longint'(ctl_mem[4]);
    reset_cycles = int'(ctl_mem[5]);
    first_mslot = base_slot + longint'(ctl_mem[6]);
    last_mslot = base_slot + longint'(ctl_mem[7]);
    last_slot = base_slot + longint'(ctl_mem[8]);
    run_start = base_slot + longint'(ctl_mem[10]);
    first_frame = base_slot + longint'(ctl_mem[11]);
    void'($value$plusargs("entry_jump_rounds=%d", entry_jump_rounds));
    void'($value$plusargs("slip_slots=%d", slip_slots));
    last_cycle = 2 * (last_slot - base_slot) + 1;

    idx = HEADER_WORDS;
    while (1) begin
      logic [127:0] word = ctl_mem[idx];
      if (`LBS_TB_ABSENT(word)) $fatal(1, "%s: control records not ended", case_name);
      if (int'(word[127:124]) == REC_END) break;
      if (int'(word[127:124]) == REC_FRAME) begin
        frame_t frame;
        frame.start = longint'(word[99:52]);
        frame.length = int'(word[51:33]);
        frame.active = word[32];
        frame.excluded = word[31:0];
        frames.push_back(frame);
      end else if (int'(word[127:124]) == REC_RESET) begin
        reset_at.push_back(longint'(word[123:100]));
        back_at.push_back(longint'(word[99:52]));
        reset_len.push_back(int'(word[51:33]));
      end else if (int'(word[127:124]) == REC_BIT) begin
        bit_cycle.push_back(longint'(word[123:100]));
        bit_value.push_back(word[32]);
      end else if (int'(word[127:124]) == REC_DOWN) begin
        down_cycle.push_back(longint'(word[123:100]));
        down_at.push_back(word[31:0]);
      end else begin
        $fatal(1, "%s: control record %0d of kind %0d", case_name, idx, word[127:124]);
      end
      idx++;
    end

    // dense files must hold exactly their slots
    if (`LBS_TB_ABSENT(rx_mem[last_slot-lambda-run_start-1]) ||
        !`LBS_TB_ABSENT(rx_mem[last_slot-lambda-run_start]))
      $fatal(1, "%s: receive file does not match the header", case_name);
    if (`LBS_TB_ABSENT(tx_mem[last_slot-run_start-1]) ||
        !`LBS_TB_ABSENT(tx_mem[last_slot-run_start]))
      $fatal(1, "%s: transmit file does not match the header", case_name);
    if (`LBS_TB_ABSENT(match_mem[last_mslot-first_mslot]) ||
        !`LBS_TB_ABSENT(match_mem[last_mslot-first_mslot+1]))
      $fatal(1, "%s: match file does not match the header", case_name);
  endtask

  function automatic bit in_reset(longint c);
    if (c < reset_cycles) return 1'b1;
    foreach (reset_at[j]) if (c >= reset_at[j] && c < reset_at[j] + reset_len[j]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit in_service(longint slot);
    if (slot < run_start) return 1'b0;
    foreach (reset_at[j]) begin
      if (slot >= base_slot + reset_at[j] / 2 && slot < back_at[j]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Entries to service: the run start and the return after each reset
  function automatic bit before_entry(longint c);
    if (c < 2 * (run_start - base_slot)) return 1'b1;
    foreach (reset_at[j]) begin
      if (c >= reset_at[j] && c < 2 * (back_at[j] - base_slot)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit entry_cycle(longint c);
    if (c == 2 * (run_start - base_slot)) return 1'b1;
    foreach (back_at[j]) if (c == 2 * (back_at[j] - base_slot)) return 1'b1;
    return 1'b0;
  endfunction

  // Slip spans, from the drop of the bit to its return
  function automatic bit slip_span(longint c, longint from_offset);
    if (slip_slots == 0) return 1'b0;
    foreach (bit_cycle[j]) begin
      if (!bit_value[j] && j + 1 < bit_cycle.size() && c >= bit_cycle[j] + from_offset &&
          c < bit_cycle[j+1])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit slipped(longint c);
    return slip_span(c, 1);
  endfunction

  function automatic bit slip_syncing(longint c);
    if (slip_slots == 0) return 1'b0;
    foreach (bit_cycle[j]) if (j > 0 && bit_value[j] && c == bit_cycle[j]) return 1'b1;
    return slip_span(c, 0);
  endfunction

  function automatic int frame_of(longint slot);
    foreach (frames[f]) begin
      if (slot >= frames[f].start && slot < frames[f].start + frames[f].length) return f;
    end
    $fatal(1, "slot %0d lies in no frame of the case", slot);
    return -1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Checking state
  // ---------------------------------------------------------------------------------------------

  int errors = 0;
  longint cycle = 0;
  int case_log;

  int tx_checked = 0;
  int pick_checked = 0;
  int obs_checked = 0;
  int req_checked = 0;
  int maximal_checked = 0;
  int state_exact = 0;
  int state_range = 0;
  int ev_checked = 0;
  int picks_granted = 0;
  int loose_checked = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $error("%s", msg);
    $fdisplay(case_log, "%s", msg);
  endfunction

  function automatic longint run_slot(longint slot);
    return slot - first_frame;
  endfunction

  // Events: per kind, the windows in file order, and the running sum the DUT reported
  typedef struct {
    int least;
    int most;
    longint earliest;
    longint latest;
  } event_t;

  event_t events[EV_KINDS][$];
  longint observed[EV_KINDS];
  int lo_ptr[EV_KINDS];
  int hi_ptr[EV_KINDS];
  longint lo_sum[EV_KINDS];
  longint hi_sum[EV_KINDS];
  string ev_names[EV_KINDS] = '{"", "missed", "vetoed", "out_of_step", "sig", "state"};

  task automatic load_events();
    int idx = 0;
    while (1) begin
      logic [71:0] word = ev_mem[idx];
      event_t e;
      int kind;
      if (`LBS_TB_ABSENT(word)) $fatal(1, "%s: event file not ended", case_name);
      kind = int'(word[71:68]);
      if (kind == REC_END) break;
      if (kind < 1 || kind >= EV_KINDS) $fatal(1, "%s: event kind %0d", case_name, kind);
      e.least = int'(word[67:60]);
      e.most = int'(word[59:52]);
      e.earliest = longint'(word[47:24]);
      e.latest = longint'(word[23:0]);
      events[kind].push_back(e);
      idx++;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Driving: the inputs of cycle c, set just after the edge that starts it
  // ---------------------------------------------------------------------------------------------

  int cells_ptr = 0;
  int down_ptr = 0;
  int bit_ptr = 0;
  bit bit_on = 1'b1;

  task automatic drive(longint c);
    longint slot = base_slot + c / 2;
    bit odd = c[0];
    int f;
    lbs_time_t st;

    rst_n <= !in_reset(c);

    f = frame_of(slot);
    st = '0;
    st.node_state = in_service(slot) ? LBS_NODE_IN_SERVICE : LBS_NODE_SYNCING;
    if (entry_jump_rounds != 0 && entry_cycle(c)) st.node_state = LBS_NODE_SYNCING;
    if (slip_syncing(c)) st.node_state = LBS_NODE_SYNCING;
    st.locked = !in_reset(c);
    st.tx_enable = !in_reset(c);
    st.input_enable = in_service(slot);
    st.odd = odd;
    st.frame_start = slot == frames[f].start;
    st.slot = LBS_SLOT_W'(slot);
    st.rx_slot = LBS_SLOT_W'(slot - lambda);
    if (entry_jump_rounds != 0 && before_entry(c)) begin
      st.slot = st.slot + LBS_SLOT_W'(longint'(entry_jump_rounds) * N);
      st.rx_slot = st.rx_slot + LBS_SLOT_W'(longint'(entry_jump_rounds) * N);
    end
    if (slipped(c)) begin
      st.slot = st.slot + LBS_SLOT_W'(slip_slots);
      st.rx_slot = st.rx_slot + LBS_SLOT_W'(slip_slots);
    end
    st.frame = LBS_FRAME_W'(frames[f].start / frames[f].length);
    st.pos = LBS_POS_W'(slot - frames[f].start);
    st.frame_len = LBS_FLEN_W'(frames[f].length);
    st.epoch = LBS_EPOCH_W'(1);
    st.prev_epoch = LBS_EPOCH_W'(1);
    slot_time <= st;
    node_id <= LBS_NODE_W'(dut_node);
    while (bit_ptr < bit_cycle.size() && bit_cycle[bit_ptr] <= c) begin
      bit_on = bit_value[bit_ptr] || slip_slots != 0;
      bit_ptr++;
    end
    cioq_on <= bit_on;

    // dst_cells changes and the held-down peers
    while (cells_ptr < MAX_CHANGES && cells_mem[cells_ptr] !== '1 &&
           longint'(cells_mem[cells_ptr][45:22]) <= c) begin
      if (`LBS_TB_ABSENT(cells_mem[cells_ptr])) $fatal(1, "%s: cell file not ended", case_name);
      dst_cells[cells_mem[cells_ptr][21:17]] <= cells_mem[cells_ptr][16:0];
      cells_ptr++;
    end
    while (down_ptr < down_cycle.size() && down_cycle[down_ptr] <= c) begin
      dst_down <= down_at[down_ptr];
      down_ptr++;
    end

    // the step of match slot t in the odd cycle of slot t - 3
    step_valid <= 1'b0;
    step <= '0;
    if (odd && slot + 3 >= first_mslot && slot + 3 <= last_mslot &&
        match_mem[slot+3-first_mslot][5]) begin
      longint t = slot + 3 + (slipped(c) ? longint'(slip_slots) : 0);
      int g = frame_of(t);
      lbs_cioq_step_t s;
      s.mslot = LBS_SLOT_W'(t);
      s.frame_start = t == frames[g].start;
      s.frame_end = t == frames[g].start + frames[g].length - 1;
      s.active = frames[g].active;
      s.excluded = frames[g].active ? frames[g].excluded : '0;
      step_valid <= 1'b1;
      step <= s;
    end

    // the block of receive slot s in the even cycle of transmit slot s + lambda + 1
    rx_valid <= 1'b0;
    rx <= '0;
    if (!odd) begin
      longint s = slot - lambda - 1;
      if (s >= run_start && s < last_slot - lambda) begin
        logic [95:0] word = rx_mem[s-run_start];
        if (word[95]) begin
          lbs_cioq_rx_t r;
          r.slot = LBS_SLOT_W'(s);
          // the receiver stamps a block with its own receive slot
          if (entry_jump_rounds != 0 && before_entry(c))
            r.slot = r.slot + LBS_SLOT_W'(longint'(entry_jump_rounds) * N);
          if (slipped(c)) r.slot = r.slot + LBS_SLOT_W'(slip_slots);
          r.src = word[92:88];
          r.block = word[87:0];
          rx_valid <= 1'b1;
          rx <= r;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Checks of the outputs of cycle c, sampled at the edge that ends it
  // ---------------------------------------------------------------------------------------------

  // The pick and the matching of match slot t are compared in the odd cycle of transmit slot
  // t - 2, tx_block in the two cycles that show each block made from the entry slot on. An ev count
  // may come from the cycle in which the last block that decides it arrives to one cycle after
  // the model's latest point (the list window's first build for a missed count, the odd cycle
  // of slot (r + A)N - 2 for a decision D(r) or the apply point of round r).
  //
  // The state changes at the apply point (r + A)N, and the pick of that match slot, made with
  // the new state, comes in the odd cycle of slot (r + A)N - 2. Voter and holding must show the
  // new state from that very cycle and the old one up to the cycle before. When the bit drops
  // they may still show the old state in that cycle and show waiting from the next.

  int req_ptr = 0;
  logic [LBS_MAX_NODES-1:0][LBS_MAX_NODES-1:0] want_req = '0;
  int state_lo = -1;  // decisions that must show, less one
  int state_hi = -1;  // decisions that may show, less one

  function automatic string block_text(lbs_cioq_block_t b);
    return $sformatf(
        "count %h sig %h missed %0d voter %0d present %0d", b.count, b.sig, b.missed, b.voter,
        b.present
    );
  endfunction

  // The block of slot s + 3 is made in the even cycle of slot s and shown from its odd cycle to
  // the end of the next even cycle
  function automatic longint made_slot(longint c);
    return base_slot + (c - 1) / 2;
  endfunction

  function automatic bit tx_due(longint c);
    longint made = made_slot(c);
    return c > 0 && made >= run_start && made < last_slot && tx_mem[made-run_start][91];
  endfunction

  // In a slip span the unit is syncing with the bit in effect, where the case has it out of
  // service with the bit off, so its blocks there are valid but never sent
  function automatic bit tx_slipped(longint c);
    longint made = made_slot(c);
    return tx_due(c) && !tx_mem[made-run_start][95] && slip_syncing(2 * (made - base_slot));
  endfunction

  function automatic void check_tx(longint c);
    longint made = made_slot(c);
    longint shown;
    logic [95:0] word;
    lbs_cioq_block_t want;
    lbs_cioq_block_t got;
    bit bad;
    if (!tx_due(c) || tx_slipped(c)) return;
    word = tx_mem[made-run_start];
    want = word[87:0];
    got = tx_block.block;
    if (!word[95]) begin
      tx_checked++;
      if (tx_block.valid !== 1'b0)
        fail($sformatf("%s cycle %0d: tx_block valid out of service", case_name, c));
      return;
    end
    // a block made while syncing before an entry carries the unit's time of then
    shown = made + 3;
    if (entry_jump_rounds != 0 && before_entry(2 * (made - base_slot)))
      shown += longint'(entry_jump_rounds) * N;
    bad = !tx_block.valid || tx_block.slot !== LBS_SLOT_W'(shown);
    if (tx_block.valid) begin
      if (word[94] && got.count !== want.count) bad = 1'b1;
      if (word[93] && got.sig !== want.sig) bad = 1'b1;
      if (word[92] && got.missed !== want.missed) bad = 1'b1;
      if (got.voter !== want.voter || got.present !== 1'b1) bad = 1'b1;
    end
    tx_checked++;
    if (bad) begin
      fail($sformatf(
           "%s cycle %0d: tx_block for slot %0d: model %s (checked: count %0d sig %0d list %0d), observed valid %0d slot %0d %s",
           case_name,
           c,
           run_slot(
               made + 3
           ),
           block_text(
               want
           ),
           word[94],
           word[93],
           word[92],
           tx_block.valid,
           run_slot(
               longint'(tx_block.slot)
           ),
           block_text(
               got
           )
           ));
    end
  endfunction

  function automatic void check_match(longint c);
    longint slot = base_slot + c / 2;
    longint t = slot + 2;
    logic [MATCH_W-1:0] word;
    bit empty;
    bit want_pick;
    logic [LBS_MAX_NODES-1:0][LBS_MAX_NODES-1:0] expect_req;
    logic [LBS_MAX_NODES-1:0] taken;

    if (!c[0] || t < first_mslot || t > last_mslot || !match_mem[t-first_mslot][5]) begin
      if (pick_valid) fail($sformatf("%s cycle %0d: pick_valid with no pick due", case_name, c));
      if (obs_valid) fail($sformatf("%s cycle %0d: obs_valid with no matching due", case_name, c));
      return;
    end
    word = match_mem[t-first_mslot];
    empty = word[6];
    want_pick = word[7];

    // while the bit is off, and after it is back until the next frame start, the counts are not
    // known, and a node that is waiting launches nothing
    // The picks of the first two slots of a slip span were made in service, before the unit
    // left it, and the slot timer stops their launch
    if (word[LOOSE_BIT]) begin
      loose_checked++;
      if (pick_valid && pick.valid && !(slip_span(c + 4, 0) && !slip_span(c, 0)))
        fail($sformatf("%s match slot %0d: pick valid for output %0d while waiting", case_name,
                       run_slot(t), pick.out));
      return;
    end

    // this node's pick
    pick_checked++;
    if (!pick_valid || pick.mslot !== LBS_SLOT_W'(t) || pick.valid !== want_pick ||
        (want_pick && pick.out !== word[4:0])) begin
      fail($sformatf(
           "%s match slot %0d: pick model valid %0d out %0d, observed pick_valid %0d slot %0d valid %0d out %0d",
           case_name,
           run_slot(
               t
           ),
           want_pick,
           word[4:0],
           pick_valid,
           run_slot(
               longint'(pick.mslot)
           ),
           pick.valid,
           pick.out
           ));
    end
    if (want_pick) picks_granted++;

    // requests: the model's changes up to this slot
    while (req_ptr < MAX_CHANGES && req_mem[req_ptr] !== '1 &&
           base_slot + longint'(req_mem[req_ptr][33:10]) <= t) begin
      if (`LBS_TB_ABSENT(req_mem[req_ptr])) $fatal(1, "%s: request file not ended", case_name);
      want_req[req_mem[req_ptr][9:5]][req_mem[req_ptr][4:0]] ^= 1'b1;
      req_ptr++;
    end
    expect_req = empty ? '0 : want_req;

    obs_checked++;
    if (!obs_valid || obs_mslot !== LBS_SLOT_W'(t)) begin
      fail($sformatf(
           "%s match slot %0d: obs_valid %0d obs_mslot %0d", case_name, run_slot(t), obs_valid,
           run_slot(
               longint'(obs_mslot)
           )));
      return;
    end
    req_checked++;
    if (obs_req !== expect_req) begin
      for (int i = 0; i < LBS_MAX_NODES; i++) begin
        if (obs_req[i] !== expect_req[i]) begin
          fail($sformatf(
               "%s match slot %0d: requests of input %0d: model %h, observed %h",
               case_name,
               run_slot(
                   t
               ),
               i,
               expect_req[i],
               obs_req[i]
               ));
          break;
        end
      end
    end
    for (int i = 0; i < LBS_MAX_NODES; i++) begin
      logic [5:0] g = i < N ? word[8+6*i+:6] : 6'd0;
      if (obs_grant_valid[i] !== g[5] || (g[5] && obs_grant_out[i] !== g[4:0])) begin
        fail($sformatf(
             "%s match slot %0d: grant of input %0d: model %s, observed %s",
             case_name,
             run_slot(
                 t
             ),
             i,
             g[5] ? $sformatf("output %0d", g[4:0]) : "none",
             obs_grant_valid[i] ? $sformatf("output %0d", obs_grant_out[i]) : "none"
             ));
      end
    end

    // independently of the model: a matching on the requests, maximal, and the pick within it
    taken = '0;
    for (int i = 0; i < LBS_MAX_NODES; i++) begin
      if (obs_grant_valid[i] === 1'b1) begin
        int k = int'(obs_grant_out[i]);
        if (i >= N || k >= N) fail($sformatf("%s match slot %0d: grant %0d -> %0d outside N",
                                             case_name, run_slot(t), i, k));
        else begin
          if (!obs_req[i][k])
            fail($sformatf("%s match slot %0d: grant %0d -> %0d without a request", case_name,
                           run_slot(t), i, k));
          if (taken[k])
            fail($sformatf("%s match slot %0d: output %0d granted twice", case_name, run_slot(t),
                           k));
          taken[k] = 1'b1;
        end
      end
    end
    for (int i = 0; i < N; i++) begin
      if (obs_grant_valid[i] === 1'b1) continue;
      for (int k = 0; k < N; k++) begin
        if (obs_req[i][k] === 1'b1 && !taken[k]) begin
          fail($sformatf("%s match slot %0d: not maximal, pair (%0d, %0d) left with both free",
                         case_name, run_slot(t), i, k));
          break;
        end
      end
    end
    maximal_checked++;
    if (pick_valid && pick.valid &&
        (obs_grant_valid[dut_node] !== 1'b1 || obs_grant_out[dut_node] !== pick.out)) begin
      fail($sformatf("%s match slot %0d: pick out %0d is not this node's grant", case_name,
                     run_slot(t), pick.out));
    end
  endfunction

  // Each event kind's running sum lies between the events whose window has closed and those
  // whose window has opened; the state shows a decision between the last that must have been
  // made and the last that may have been
  function automatic void check_events(longint c);
    int got[EV_KINDS];
    bit state_ok;
    bit state_one;
    if ($isunknown(ev)) fail($sformatf("%s cycle %0d: ev unknown", case_name, c));
    got[1] = int'(ev.missed);
    got[2] = int'(ev.vetoed);
    got[3] = int'(ev.out_of_step);
    got[4] = int'(ev.sig);
    for (int kind = 1; kind < EV_STATE; kind++) begin
      observed[kind] += got[kind];
      while (hi_ptr[kind] < events[kind].size() && events[kind][hi_ptr[kind]].earliest <= c) begin
        hi_sum[kind] += events[kind][hi_ptr[kind]].most;
        hi_ptr[kind]++;
      end
      while (lo_ptr[kind] < events[kind].size() && events[kind][lo_ptr[kind]].latest < c) begin
        lo_sum[kind] += events[kind][lo_ptr[kind]].least;
        lo_ptr[kind]++;
        ev_checked++;
      end
      if (observed[kind] < lo_sum[kind] || observed[kind] > hi_sum[kind]) begin
        fail($sformatf(
             "%s cycle %0d: ev.%s counted %0d so far, the model's decisions allow %0d to %0d",
             case_name,
             c,
             ev_names[kind],
             observed[kind],
             lo_sum[kind],
             hi_sum[kind]
             ));
        // resynchronise so that one wrong event reports once
        observed[kind] = observed[kind] < lo_sum[kind] ? lo_sum[kind] : hi_sum[kind];
      end
    end

    while (state_hi + 1 < events[EV_STATE].size() && events[EV_STATE][state_hi+1].earliest <= c)
      state_hi++;
    while (state_lo + 1 < events[EV_STATE].size() && events[EV_STATE][state_lo+1].latest <= c)
      state_lo++;
    state_ok = 1'b0;
    state_one = 1'b1;
    for (int j = state_lo; j <= state_hi; j++) begin
      int want = j < 0 ? 0 : events[EV_STATE][j].least;
      int first = state_lo < 0 ? 0 : events[EV_STATE][state_lo].least;
      if (voter === (want == 2) && holding === (want == 1)) state_ok = 1'b1;
      if (want != first) state_one = 1'b0;
    end
    if (state_one) state_exact++;
    else state_range++;
    if (!state_ok) begin
      fail($sformatf(
           "%s cycle %0d: voter %0d holding %0d, the model's decisions %0d to %0d give %s",
           case_name,
           c,
           voter,
           holding,
           state_lo,
           state_hi,
           state_text(
               state_lo, state_hi
           )
           ));
    end
  endfunction

  function automatic string state_text(int lo, int hi);
    string names[3] = '{"waiting", "holding", "voter"};
    string text = "";
    for (int j = lo; j <= hi; j++) begin
      int want = j < 0 ? 0 : events[EV_STATE][j].least;
      text = {text, j == lo ? "" : " or ", names[want]};
    end
    return text;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------------

  initial begin
    int pending_events;
    longint expected_matches;
    longint expected_tx;

    if (!$value$plusargs("case=%s", case_name)) $fatal(1, "give +case=<name>");
    case_log = $fopen("mismatches.txt", "w");
    load_case();
    load_events();
    dst_cells = '0;
    dst_down = '0;
    $display("%s: N = %0d, node %0d, lambda %0d, match slots %0d to %0d of the run", case_name, N,
             dut_node, lambda, run_slot(first_mslot), run_slot(last_mslot));

    drive(0);
    while (cycle < last_cycle) begin
      @(posedge clk);
      if (!in_reset(cycle)) begin
        check_tx(cycle);
        check_match(cycle);
        check_events(cycle);
      end
      cycle++;
      drive(cycle);
    end
    @(posedge clk);

    // every expected value was compared
    expected_matches = 0;
    for (longint t = first_mslot; t <= last_mslot; t++)
      expected_matches += match_mem[t-first_mslot][5] && !match_mem[t-first_mslot][LOOSE_BIT];
    expected_tx = 0;
    for (longint c = 0; c < last_cycle; c++)
      expected_tx += !in_reset(c) && tx_due(c) && !tx_slipped(c);
    if (expected_matches == 0 || expected_tx == 0) fail($sformatf("%s: nothing to compare", case_name));
    if (pick_checked != expected_matches || obs_checked != expected_matches ||
        req_checked != expected_matches || maximal_checked != expected_matches)
      fail($sformatf(
           "%s: %0d picks, %0d matchings, %0d request matrices checked of %0d",
           case_name,
           pick_checked,
           obs_checked,
           req_checked,
           expected_matches
           ));
    if (tx_checked != expected_tx)
      fail($sformatf("%s: %0d tx_block cycles checked of %0d", case_name, tx_checked, expected_tx));
    if (req_mem[req_ptr] !== '1)
      fail($sformatf("%s: request changes left unread at %0d", case_name, req_ptr));
    pending_events = 0;
    for (int kind = 1; kind < EV_STATE; kind++) pending_events += events[kind].size() - lo_ptr[kind];
    if (ev_checked == 0 || state_exact == 0) fail($sformatf("%s: no event windows checked", case_name));

    $display(
        "%s: %0d picks (%0d granted), %0d matchings with their requests, %0d steps with only no launch checked, %0d tx_block cycles, %0d event windows (%0d open at the end), state %0d cycles with one state allowed and %0d with two",
        case_name, pick_checked, picks_granted, obs_checked, loose_checked, tx_checked,
        ev_checked, pending_events, state_exact, state_range);
    $display("%s: totals missed %0d vetoed %0d out_of_step %0d sig %0d", case_name, observed[1],
             observed[2], observed[3], observed[4]);
    $fclose(case_log);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #1;
    wait (last_cycle > 0);
    repeat (int'(last_cycle) + 2 * WATCHDOG_SLACK) @(posedge clk);
    $fatal(1, "watchdog: %0d clock cycles without the end of the run", last_cycle + 2 * WATCHDOG_SLACK);
  end

endmodule

`undef LBS_TB_ABSENT
