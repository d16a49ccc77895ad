// BvN tables under faults: a joining peer that falls silent, table RAM errors, a node with a
// different sequence, refused tables and the arm rule for long frames

// ---------------------------------------------------------------------------------------------
// Tables and their registers

function automatic int unsigned bvn_weight(lbs_tb_bvn_table source, int unsigned h,
                                           int unsigned node = 0);
  return int'(source.word[node][h][15:0]) + 1;
endfunction

function automatic int unsigned bvn_stratum(lbs_tb_bvn_table source, int unsigned h,
                                            int unsigned node = 0);
  int unsigned s;
  s = $clog2(bvn_weight(source, h, node) + 1) - 1;
  return s > 15 ? 15 : s;
endfunction

function automatic lbs_tb_bvn_table bvn_copy(lbs_tb_bvn_table source, string name);
  lbs_tb_bvn_table other;
  other = new(name, source.nodes, source.entries);
  other.frame_len = source.frame_len;
  other.excluded = source.excluded;
  other.signature = source.signature;
  other.expanded = source.expanded;
  foreach (source.word[i, h]) other.word[i][h] = source.word[i][h];
  return other;
endfunction

// CRC-32 of {6'b0, ID, WCODE} of every entry of one node's words, then X and T_b, each four bytes
// least significant first, with the cell CRC's polynomial, start value and final inversion
function automatic logic [31:0] bvn_signature(lbs_tb_bvn_table source, int unsigned node);
  logic [31:0] values[$];
  bit   [31:0] crc;
  if (!lbs_tb_crc::ready) lbs_tb_crc::build();
  for (int h = 0; h < int'(source.entries); h++) begin
    values.push_back({6'b0, source.word[node][h][31:22], source.word[node][h][15:0]});
  end
  values.push_back(N == 32 ? 32'(source.excluded) : 32'(source.excluded) & ((32'd1 << N) - 1));
  values.push_back(32'(source.frame_len));
  crc = '1;
  foreach (values[n]) begin
    for (int b = 0; b < 4; b++) begin
      crc = (crc << 8) ^ lbs_tb_crc::table_msb[crc[31:24]^values[n][8*b+:8]];
    end
  end
  return ~crc;
endfunction

function automatic logic [15:0] bank_reg(int unsigned bank, logic [15:0] reg0, logic [15:0] reg1);
  return bank == 0 ? reg0 : reg1;
endfunction

// Window words, T_b and the excluded set of one node's table; entries and frame may differ from
// the table's own to build a table that the check must refuse
task automatic bvn_write_bank(int unsigned node, int unsigned bank, lbs_tb_bvn_table source,
                              int unsigned entries, int unsigned frame);
  for (int h = 0; h < int'(source.entries); h++) begin
    apb[node].write(table_base(bank) + 16'(4 * h), source.word[node][h]);
  end
  apb[node].write(bank_reg(bank, lbs_reg_pkg::LBS_REG_TABLE0_BVN, lbs_reg_pkg::LBS_REG_TABLE1_BVN),
                  frame << lbs_reg_pkg::LBS_TABLE0_BVN_FRAME_LSB);
  apb[node].write(bank_reg(bank, lbs_reg_pkg::LBS_REG_TABLE0_EXCL, lbs_reg_pkg::LBS_REG_TABLE1_EXCL
                  ), source.excluded);
endtask

// In BvN mode a write of READY = 1 starts the check
task automatic bvn_write_cfg(int unsigned node, int unsigned bank, int unsigned epoch,
                             int unsigned entries, bit ready);
  apb[node].write(table_cfg(bank), table_cfg_word(ready, 1, entries, epoch));
endtask

// Waits for the end of a bank's check and returns its outcome. The check takes at most H + 64
// cycles plus those it loses to frame lookups of the other bank, at most one per slot.
task automatic bvn_check_result(int unsigned node, int unsigned bank, int unsigned entries,
                                output bit ready, output int unsigned cause);
  logic [31:0] status;
  logic [31:0] causes;
  longint start;
  longint limit;
  start = longint'(cycle_count);
  limit = 2 * (longint'(entries) + 64) + 32;
  do begin
    apb[node].read(lbs_reg_pkg::LBS_REG_TABLE_STATUS, status);
    if (longint'(cycle_count) - start > limit) begin
      lbs_tb_log::fail("bvn_check_time", $sformatf(
                       "node %0d: table %0d still checking %0d cycles after READY, H = %0d",
                       node,
                       bank,
                       longint'(cycle_count) - start,
                       entries
                       ));
      break;
    end
  end while (status[lbs_reg_pkg::LBS_TABLE_STATUS_CHECKING_LSB+bank]);
  apb[node].read(lbs_reg_pkg::LBS_REG_TABLE_CAUSE, causes);
  ready = status[lbs_reg_pkg::LBS_TABLE_STATUS_READY_LSB+bank];
  cause = bank == 0 ? causes[lbs_reg_pkg::LBS_TABLE_CAUSE_CAUSE0_LSB+:3] :
      causes[lbs_reg_pkg::LBS_TABLE_CAUSE_CAUSE1_LSB+:3];
endtask

// A checked table is ready, with no cause and the signature of the schedule tool
task automatic bvn_expect_ready(int unsigned node, int unsigned bank, lbs_tb_bvn_table source);
  bit ready;
  int unsigned cause;
  logic [31:0] sig;
  bvn_check_result(node, bank, source.entries, ready, cause);
  apb[node].read(bank_reg(bank, lbs_reg_pkg::LBS_REG_TABLE0_SIG, lbs_reg_pkg::LBS_REG_TABLE1_SIG),
                 sig);
  if (!ready || cause != 0 || sig != bvn_signature(source, node)) begin
    lbs_tb_log::fail("bvn_check", $sformatf(
                     "node %0d: table %0d ready %0d, cause %0d, signature %h; expected ready, cause 0, signature %h",
                     node,
                     bank,
                     ready,
                     cause,
                     sig,
                     bvn_signature(
                         source, node
                     )
                     ));
  end
endtask

// ---------------------------------------------------------------------------------------------
// The table RAM of one node, found by its shape among the RAMs the probes report: both banks of
// max_frame words, 32 data bits and the check bits of the build

// The open simulator writes one class for every bound copy of the probe, whatever the width of
// its RAM, and the C++ of that class does not compile. There the probe is left out, and the tests
// that flip table bits find no RAM. The build with the RAM macro models has no flop array to
// probe, so it leaves the probe out too.
`ifndef VERILATOR
`ifndef LBS_RAM_MACROS
bind lbs_ram_1r1w lbs_tb_ram_probe ram_probe ();
`endif
`endif

function automatic lbs_tb_ram_pkg::lbs_tb_ram_handle table_ram(int unsigned node);
  lbs_tb_ram_pkg::lbs_tb_ram_handle found[$];
  int unsigned width;
  width = LBS_TBL_WORD_W + (CFG.secded ? secded_check_bits(LBS_TBL_WORD_W) : 0);
  lbs_tb_ram_pkg::lbs_tb_ram_registry::find(node, 2 * CFG.max_frame, width, found);
  if (found.size() != 1) begin
    foreach (lbs_tb_ram_pkg::lbs_tb_ram_registry::rams[n]) begin
      $display("RAM %s: %0d words of %0d bits", lbs_tb_ram_pkg::lbs_tb_ram_registry::rams[n].path,
               lbs_tb_ram_pkg::lbs_tb_ram_registry::rams[n].depth(),
               lbs_tb_ram_pkg::lbs_tb_ram_registry::rams[n].width());
    end
    $fatal(1, "node %0d: %0d RAMs of %0d words of %0d bits, expected one table RAM", node,
           found.size(), 2 * CFG.max_frame, width);
  end
  return found[0];
endfunction

// Flips the given data bits of entry h of a bank. The RAM keeps the window word in its low 32
// bits, which is checked first, so a flip lands on the named field bit.
function automatic void flip_table_entry(int unsigned node, int unsigned bank, int unsigned h,
                                         logic [31:0] expected, int unsigned bits[$]);
  lbs_tb_ram_pkg::lbs_tb_ram_handle ram;
  int unsigned index;
  ram   = table_ram(node);
  index = bank * CFG.max_frame + h;
  if (ram.peek(index) [31:0] !== expected) begin
    $fatal(1, "node %0d: table RAM word %0d holds %h, the window word written was %h", node, index,
           ram.peek(index) [31:0], expected);
  end
  foreach (bits[n]) ram.flip(index, bits[n]);
  $display("node %0d: %0d bit(s) flipped in entry %0d of table %0d in cycle %0d", node,
           bits.size(), h, bank, cycle_count);
endfunction

// ---------------------------------------------------------------------------------------------
// Switches into a BvN table

// Signature each node must send in its status cells, by epoch: 0 for an epoch with no ready BvN
// table at the node, bit 32 set with the signature otherwise; nodes and epochs missing from the
// map are not checked
longint expected_sig[int];

function automatic int sig_key(int unsigned node, int unsigned epoch);
  return int'(node * 16 + epoch);
endfunction

// Slot of each node's first in-service status cell since it last sent another state, and the
// first and last slot of its current run of status cells without a signature in a BvN epoch
longint sig_service_entry[int];
longint sig_absent_from[int];
longint sig_absent_to[int];

function automatic longint epoch_first_slot(longint slot);
  int n;
  n = timebase.epoch_index(slot);
  return n < 0 ? timebase.epoch_slot : timebase.switches[n].start_slot;
endfunction

// The table is picked at frame starts, so bvn_valid may be 0 in the first three slots of a BvN
// epoch, and after entering service in mid-frame up to three slots past the next frame start
function automatic bit sig_may_be_absent(int unsigned node, longint slot);
  longint entry;
  if (slot - epoch_first_slot(slot) < 3) return 1;
  if (!sig_service_entry.exists(node)) return 0;
  entry = sig_service_entry[node];
  if (timebase.pos_of(entry) == 0) return 0;
  return timebase.frame_of(slot) == timebase.frame_of(entry) ||
      (timebase.frame_of(slot) == timebase.frame_of(entry) + 1 && timebase.pos_of(slot) < 3);
endfunction

always @(posedge clk) begin
  if (objects_ready) begin
    for (int i = 0; i < REAL_NODES; i++) begin
      lbs_tb_status_t status;
      longint slot;
      longint seen;
      longint expected;
      int key;
      if (tx_valid[i] !== 1'b1 || tx_data[i][0]) continue;
      status = lbs_tb_status(tx_data[i]);
      slot   = longint'(status.slot);

      // Service entries
      if (status.node_state != LBS_TB_IN_SERVICE) begin
        sig_service_entry.delete(i);
        sig_absent_from.delete(i);
        continue;
      end
      if (!sig_service_entry.exists(i)) sig_service_entry[i] = slot;

      // Signature against the epoch of the slot
      if (!timebase.known || fabmon.unchecked[i]) continue;
      key = sig_key(i, timebase.epoch_at(slot));
      if (!expected_sig.exists(key)) continue;
      expected = expected_sig[key];
      seen = status.bvn_valid ? (longint'(1) << 32) | longint'(status.bvn_sig) : 0;
      if (expected[32] && !status.bvn_valid && sig_may_be_absent(i, slot)) begin
        if (!sig_absent_from.exists(i)) sig_absent_from[i] = slot;
        sig_absent_to[i] = slot;
        continue;
      end
      if (sig_absent_from.exists(i)) begin
        $display("node %0d: no signature in its status cells of slots %0d to %0d", i,
                 sig_absent_from[i], sig_absent_to[i]);
        sig_absent_from.delete(i);
      end
      if (seen != expected) begin
        lbs_tb_log::fail("bvn_status_sig", $sformatf(
                         "node %0d: status cell of slot %0d (epoch %0d from slot %0d, in service from slot %0d) carries bvn_valid %0d and signature %h, expected %h",
                         i,
                         slot,
                         timebase.epoch_at(slot),
                         epoch_first_slot(slot),
                         sig_service_entry[i],
                         status.bvn_valid,
                         status.bvn_sig,
                         expected
                         ));
      end
    end
  end
end

// The expanded schedule of a BvN table with some nodes' inputs left empty, for the model and
// the traffic
function automatic lbs_tb_schedule without_inputs(lbs_tb_schedule full, int unsigned nodes[$]);
  lbs_tb_schedule reduced;
  reduced = new(N, full.frame_len);
  foreach (full.entry[i, p]) reduced.entry[i][p] = full.entry[i][p];
  foreach (full.psi[i, k]) reduced.psi[i][k] = full.psi[i][k];
  foreach (nodes[n]) begin
    for (int p = 0; p < int'(full.frame_len); p++) reduced.entry[nodes[n]][p] = '0;
    for (int k = 0; k < N; k++) reduced.psi[nodes[n]][k] = 0;
  end
  return reduced;
endfunction

// Arms a switch of every node that takes part to the given epoch and frame length a few frames
// ahead, or expects the arm to be refused; the model and the traffic follow the new schedule
task automatic arm_epoch(lbs_tb_schedule next, int unsigned next_epoch, int unsigned next_len,
                         bit expect_armed, output longint switch_frame);
  logic [31:0] frame_now;
  int unsigned ahead;
  ahead = (96 + timebase.frame_len_at(timebase.slot_of_cycle(longint'(cycle_count))) - 1) /
      timebase.frame_len_at(timebase.slot_of_cycle(longint'(cycle_count)));
  if (ahead < 2) ahead = 2;
  apb[first_live()].read(lbs_reg_pkg::LBS_REG_FRAME, frame_now);
  switch_frame = longint'(frame_now) + ahead;
  write_all(lbs_reg_pkg::LBS_REG_SWITCH_FRAME, 32'(switch_frame));
  write_all(lbs_reg_pkg::LBS_REG_SWITCH_CFG,
            (1 << lbs_reg_pkg::LBS_SWITCH_CFG_ARMED_LSB) |
                (next_epoch << lbs_reg_pkg::LBS_SWITCH_CFG_EPOCH_LSB) |
                (next_len << lbs_reg_pkg::LBS_SWITCH_CFG_LEN_LSB),
            !expect_armed);
  wait_cycles(4);
  for (int i = 0; i < REAL_NODES; i++) begin
    logic [31:0] value;
    if (!live[i]) continue;
    apb[i].read(lbs_reg_pkg::LBS_REG_SWITCH_CFG, value);
    if (value[lbs_reg_pkg::LBS_SWITCH_CFG_ARMED_LSB] != expect_armed) begin
      lbs_tb_log::fail("bvn_arm", $sformatf(
                       "node %0d: SWITCH_CFG %h after an arm to epoch %0d with LEN %0d, armed expected %0d",
                       i,
                       value,
                       next_epoch,
                       next_len,
                       expect_armed
                       ));
    end
  end
  if (!expect_armed) return;
  timebase.add_switch(switch_frame, next_len, next_epoch, next);
  $display("switch to epoch %0d with T = %0d armed for frame %0d (slot %0d)", next_epoch, next_len,
           switch_frame, timebase.frame_start(switch_frame));
  fork
    begin
      wait_slot(timebase.frame_start(switch_frame));
      foreach (traffic[i]) traffic[i].use_schedule(next);
    end
  join_none
endtask

// Loads a BvN table into one bank of every node that takes part, expects every check to accept
// it, and switches to it
task automatic bvn_switch_all(lbs_tb_bvn_table source, lbs_tb_schedule expanded, int unsigned bank,
                              int unsigned epoch, output longint switch_frame);
  for (int i = 0; i < REAL_NODES; i++) begin
    if (!live[i]) continue;
    bvn_write_bank(i, bank, source, source.entries, source.frame_len);
    bvn_write_cfg(i, bank, epoch, source.entries, 1);
  end
  for (int i = 0; i < REAL_NODES; i++) if (live[i]) bvn_expect_ready(i, bank, source);
  for (int i = 0; i < REAL_NODES; i++)
    expected_sig[sig_key(i, epoch)] = (longint'(1) << 32) | longint'(source.signature);
  arm_epoch(expanded, epoch, source.frame_len, 1, switch_frame);
endtask

// Every pair's wait in the model's sequence stays within the specification's bound B
function automatic void check_lag_bounds(lbs_tb_schedule expanded);
  int unsigned worst_lag;
  int unsigned worst_bound;
  worst_lag   = 0;
  worst_bound = 0;
  foreach (expanded.lag[i, k]) begin
    if (expanded.lag[i][k] > expanded.bound[i][k]) begin
      lbs_tb_log::fail("bvn_lag", $sformatf(
                       "pair %0d->%0d waits up to %0d slots in the sequence, the bound is %0d",
                       i,
                       k,
                       expanded.lag[i][k],
                       expanded.bound[i][k]
                       ));
    end
    if (expanded.lag[i][k] > worst_lag) worst_lag = expanded.lag[i][k];
    if (expanded.bound[i][k] > worst_bound) worst_bound = expanded.bound[i][k];
  end
  $display("BvN pairs: longest wait in the sequence %0d slots, largest bound B %0d slots",
           worst_lag, worst_bound);
endfunction

// A BvN table into bank 0, checked before the node is enabled: the table of +bvn_sequence at
// bring-up, or the one a node is programmed with again after a register reset
task automatic load_bank0_bvn(int unsigned node, lbs_tb_bvn_table source, int unsigned epoch);
  if (node == 0) check_lag_bounds(source.expanded);
  bvn_write_bank(node, 0, source, source.entries, source.frame_len);
  bvn_write_cfg(node, 0, epoch, source.entries, 1);
  bvn_expect_ready(node, 0, source);
  expected_sig[sig_key(node, epoch)] = (longint'(1) << 32) | longint'(source.signature);
endtask

// Back to the frame schedule of the test in bank 0, under a new epoch
task automatic back_to_frame(int unsigned epoch, output longint switch_frame);
  write_all(lbs_reg_pkg::LBS_REG_TABLE0_CFG,
            (1 << lbs_reg_pkg::LBS_TABLE0_CFG_READY_LSB) |
            (epoch << lbs_reg_pkg::LBS_TABLE0_CFG_EPOCH_LSB));
  for (int i = 0; i < REAL_NODES; i++) expected_sig[sig_key(i, epoch)] = 0;
  arm_epoch(schedule, epoch, schedule.frame_len, 1, switch_frame);
endtask

// First-stage data cells each node launched, as the fabric monitor counts them
function automatic void launches_now(ref longint counts[]);
  counts = new[N];
  foreach (counts[i]) counts[i] = fabmon.launched_by[i];
endfunction

task automatic read_irq(int unsigned node, output logic [31:0] causes);
  apb[node].read(lbs_reg_pkg::LBS_REG_IRQ_STATUS, causes);
endtask

// ---------------------------------------------------------------------------------------------
// Design review B2: a peer relocks, enters service with its rejoin frame far ahead, and falls
// silent toward everyone before that frame. Each peer must hold it down within 2N + 2 slots of
// its last good cell and send it nothing after, also once the rejoin frame has passed.

task automatic joining_silent();
  int unsigned peers[$];
  longint deadline[int];
  longint entries;
  longint start;
  longint rejoin;
  longint unsigned downs[int];
  int unsigned table_len;
  string table_kind;
  others_than(victim, peers);
  foreach (peers[n]) begin
    fabmon.watch_liveness(victim, peers[n]);
    fabmon.watch_liveness(peers[n], victim);
  end
  table_len = 0;
  void'($value$plusargs("bvn_frame=%d", table_len));
  if (!$value$plusargs("bvn_kind=%s", table_kind)) table_kind = "uniform";
  traffic_for(traffic_cycles / 4);
  if (table_len != 0) begin
    lbs_tb_bvn_table source;
    lbs_tb_schedule expanded;
    longint switch_frame;
    source   = read_bvn(table_kind, table_len);
    expanded = source.expanded;
    bvn_switch_all(source, expanded, 1, 1, switch_frame);
    wait_slot(timebase.frame_start(switch_frame) + 64);
    traffic_for(traffic_cycles / 4);
  end

  // A short loss of lock: the victim syncs, its peers take it as joining, and it enters service
  // with a rejoin frame several frames ahead
  entries = fabmon.service_entries[victim];
  while (cycle_count % 2 != 1) @(posedge clk);
  between_edges();
  start = longint'(cycle_count) + 1;
  fabric.drop_marker(victim, 2);
  enter_fault_phase();
  reasm_checked[victim] = 0;
  fabmon.syncing_since[victim] = start;
  fabmon.first_syncing[victim] = -1;
  while (fabmon.service_entries[victim] <= entries || !fabmon.rejoin_pending[victim] ||
         fabmon.rejoin_start[victim] < 0) begin
    @(posedge clk);
    if (longint'(cycle_count) > start + 20_000)
      $fatal(1, "node %0d does not enter service again after its loss of lock", victim);
  end
  rejoin = fabmon.rejoin_start[victim];
  wait_cycles(2 * N + 4);
  if (timebase.slot_of_cycle(longint'(cycle_count)) + 4 * N >= rejoin) begin
    $fatal(1, "node %0d: rejoin frame in slot %0d is too close to fall silent before it", victim,
           rejoin);
  end

  // Silent toward everyone, its receive side untouched. The traffic stops while it is away,
  // because the inputs lose every slot through it, and a BvN frame of queued arrivals would fill
  // the buffers.
  foreach (traffic[i]) traffic[i].enabled = 0;
  between_edges();
  for (int q = 0; q < N; q++) if (q != victim) fabric.cut_link(victim, q, 1);
  for (int i = 0; i < REAL_NODES; i++) read_counter(i, lbs_reg_pkg::LBS_CNT_PEER_DOWN, downs[i]);
  $display("node %0d silent from cycle %0d (slot %0d), its rejoin frame starts in slot %0d",
           victim, cycle_count, timebase.slot_of_cycle(longint'(cycle_count)), rejoin);
  expect_down_after_good(victim, peers, deadline);
  report_declared_down(victim, peers, deadline);
  wait_peer_down(victim, peers, 4000);

  // Past the rejoin frame the peers still hold it down, and nothing goes toward it
  wait_slot(rejoin + 2 * N);
  foreach (peers[n]) begin
    logic [31:0] down;
    logic [31:0] up;
    longint unsigned count;
    int unsigned q;
    q = peers[n];
    apb[q].read(lbs_reg_pkg::LBS_REG_PEER_DOWN, down);
    apb[q].read(lbs_reg_pkg::LBS_REG_PEER_UP, up);
    read_counter(q, lbs_reg_pkg::LBS_CNT_PEER_DOWN, count);
    if (!down[victim] || up[victim]) begin
      lbs_tb_log::fail("joining_up", $sformatf(
                       "node %0d: PEER_DOWN %h, PEER_UP %h past the rejoin frame of node %0d",
                       q,
                       down,
                       up,
                       victim
                       ));
    end
    check_count($sformatf("node %0d", q), "PEER_DOWN", count - downs[q], 1);
    check_irq_cause(q, lbs_reg_pkg::LBS_IRQ_PEER_DOWN, "PEER_DOWN");
  end
  $display("node %0d still down everywhere in slot %0d, past its rejoin frame", victim,
           timebase.slot_of_cycle(longint'(cycle_count)));

  // Repair: the links come back and software clears the fences at both ends
  between_edges();
  for (int q = 0; q < N; q++) if (q != victim) fabric.cut_link(victim, q, 0);
  foreach (peers[n]) begin
    clear_fence(peers[n], victim);
    clear_fence(victim, peers[n]);
  end
  foreach (peers[n]) begin
    wait_peer_up(peers[n], victim, 4 * timebase.frame_len_at(
                 timebase.slot_of_cycle(longint'(cycle_count))) + 4000);
    wait_peer_up(victim, peers[n], 4000);
  end
  foreach (traffic[i]) traffic[i].enabled = 1;
  traffic_for(recovery_cycles);
  quiesce(40_000);
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
  fabmon.quiet_from.delete();
  new_account();
  fabmon.allow_loss = 0;
  scoreboard.allow_loss = 0;
  lossy = 0;
  reasm_checked[victim] = 1;
  resume_exact();
  traffic_for(traffic_cycles / 2);
endtask

// ---------------------------------------------------------------------------------------------
// Design review B3: one node's table RAM takes a single or double error in a weight, or the node
// is loaded with two equal-weight entries swapped with their IDs

// Entry whose weight takes the error: the first of the heaviest stratum with more than one use
function automatic int unsigned weighted_entry(lbs_tb_bvn_table source);
  for (int h = 0; h < int'(source.entries); h++) if (bvn_weight(source, h) > 1) return h;
  return 0;
endfunction

task automatic table_ram_error(int unsigned flips);
  lbs_tb_bvn_table source;
  lbs_tb_schedule expanded;
  longint switch_frame;
  longint frame_now;
  int unsigned h;
  int unsigned bits[$];
  longint unsigned sec;
  longint unsigned ded;
  longint unsigned stops;
  logic [31:0] causes;
  longint launched[];
  int unsigned table_len;
  if (!$value$plusargs("bvn_frame=%d", table_len)) table_len = 64;
  source   = read_bvn("uniform", table_len);
  expanded = source.expanded;
  traffic_for(traffic_cycles / 4);
  bvn_switch_all(source, expanded, 1, 1, switch_frame);
  wait_slot(timebase.frame_start(switch_frame) + 2 * table_len);
  traffic_for(traffic_cycles / 4);

  // The error goes into the weight of an entry of the table in force, at a frame start
  h = weighted_entry(source);
  bits.push_back(0);
  if (flips == 2) bits.push_back(1);
  frame_now = timebase.frame_of(timebase.slot_of_cycle(longint'(cycle_count)));
  wait_slot(timebase.frame_start(frame_now + 1));
  between_edges();
  if (flips == 2) enter_fault_phase();
  flip_table_entry(victim, 1, h, source.word[victim][h], bits);

  if (flips == 1) begin
    // Corrected on every read, so the sequence and the run stay exact
    traffic_for(4 * 2 * table_len);
    read_counter(victim, lbs_reg_pkg::LBS_CNT_TABLE_SEC, sec);
    read_counter(victim, lbs_reg_pkg::LBS_CNT_TABLE_DED, ded);
    if (sec == 0 || ded != 0) begin
      lbs_tb_log::fail("bvn_sec", $sformatf(
                       "node %0d: BVN_SEC %0d and BVN_DED %0d after a single error in entry %0d read over four frames",
                       victim,
                       sec,
                       ded,
                       h
                       ));
    end
    check_irq_cause(victim, lbs_reg_pkg::LBS_IRQ_ECC_CORRECTED, "ECC_CORRECTED");
    expected_totals[lbs_reg_pkg::LBS_CNT_TABLE_SEC] = -1;
    $display("node %0d: %0d corrected reads of entry %0d over four frames", victim, sec, h);
    traffic_for(traffic_cycles / 4);
    return;
  end

  // Uncorrectable: the victim's input stops for the rest of the epoch, as without a table
  for (int waited = 0; waited < 8 * table_len && ded == 0; waited += 32) begin
    wait_cycles(32);
    read_counter(victim, lbs_reg_pkg::LBS_CNT_TABLE_DED, ded);
  end
  check_count($sformatf("node %0d", victim), "TABLE_DED", ded, 1);
  check_irq_cause(victim, lbs_reg_pkg::LBS_IRQ_BVN_STOP, "BVN_STOP");
  wait_cycles(2 * (LBS_L_SLOTS + N + 4));
  launches_now(launched);
  traffic_for(6 * 2 * table_len);
  if (fabmon.launched_by[victim] != launched[victim]) begin
    lbs_tb_log::fail("bvn_ded", $sformatf(
                     "node %0d launched %0d first-stage cells after its input stage stopped",
                     victim,
                     fabmon.launched_by[victim] - launched[victim]
                     ));
  end
  foreach (launched[i]) begin
    if (i != victim && fabmon.launched_by[i] == launched[i]) begin
      lbs_tb_log::fail("bvn_ded", $sformatf(
                       "node %0d stopped launching after node %0d's table error", i, victim));
    end
  end
  for (int i = 0; i < REAL_NODES; i++) begin
    longint unsigned conflicts;
    read_counter(i, lbs_reg_pkg::LBS_CNT_CONFLICT, conflicts);
    check_count($sformatf("node %0d", i), "CONFLICT", conflicts, 0);
  end

  // A new epoch with the table rewritten gives the victim its input back, and the cells it held
  // leave
  stops = ded;
  begin
    longint back_frame;
    back_to_frame(2, back_frame);
    wait_slot(timebase.frame_start(back_frame) + 2 * frame_len);
  end
  traffic_for(recovery_cycles);
  quiesce(40_000);

  // The stop loses nothing: every packet of the fault phase arrived
  check_fault_account();
  if (scoreboard.lost_packets != 0) begin
    lbs_tb_log::fail(
        "bvn_ded", $sformatf(
        "%0d packets lost around node %0d's input stop", scoreboard.lost_packets, victim));
  end
  new_account();
  fabmon.allow_loss = 0;
  scoreboard.allow_loss = 0;
  lossy = 0;
  resume_exact();
  traffic_for(traffic_cycles / 4);
  $display("node %0d: %0d input stop after the double error", victim, stops);
endtask

// Two entries of equal weight swapped with their IDs at the victim: its signature differs from
// every peer's, so it stops its input stage, while each peer counts the difference and goes on
task automatic swapped_entries();
  lbs_tb_bvn_table source;
  lbs_tb_bvn_table swapped;
  lbs_tb_schedule expanded;
  longint switch_frame;
  int first;
  int second;
  longint unsigned counts[int];
  longint unsigned conflicts[int];
  longint launched[];
  logic [31:0] word;
  int unsigned table_len;
  if (!$value$plusargs("bvn_frame=%d", table_len)) table_len = 64;
  source = read_bvn("uniform", table_len);
  expanded = source.expanded;
  first = -1;
  second = -1;
  for (int a = 0; a < int'(source.entries) && second < 0; a++) begin
    for (int b = a + 1; b < int'(source.entries) && second < 0; b++) begin
      if (bvn_weight(
              source, a
          ) == bvn_weight(
              source, b
          ) && source.word[victim][a] != source.word[victim][b]) begin
        first  = a;
        second = b;
      end
    end
  end
  if (second < 0) $fatal(1, "no two entries of equal weight in the BvN table");
  swapped = bvn_copy(source, "swapped");
  word = swapped.word[victim][first];
  swapped.word[victim][first] = swapped.word[victim][second];
  swapped.word[victim][second] = word;
  $display("node %0d: entries %0d and %0d of weight %0d swapped, signature %h against %h", victim,
           first, second, bvn_weight(source, first), bvn_signature(swapped, victim),
           source.signature);

  traffic_for(traffic_cycles / 4);
  for (int i = 0; i < REAL_NODES; i++) begin
    lbs_tb_bvn_table mine;
    mine = i == int'(victim) ? swapped : source;
    bvn_write_bank(i, 1, mine, mine.entries, mine.frame_len);
    bvn_write_cfg(i, 1, 1, mine.entries, 1);
  end
  for (int i = 0; i < REAL_NODES; i++) begin
    bit ready;
    int unsigned cause;
    logic [31:0] sig;
    bvn_check_result(i, 1, source.entries, ready, cause);
    apb[i].read(lbs_reg_pkg::LBS_REG_TABLE1_SIG, sig);
    if (!ready || cause != 0 || sig != (i == int'(victim) ? bvn_signature(
            swapped, i
        ) : source.signature)) begin
      lbs_tb_log::fail("bvn_check", $sformatf(
                       "node %0d: table 1 ready %0d, cause %0d, signature %h", i, ready, cause, sig
                       ));
    end
    expected_sig[sig_key(i, 1)] = (longint'(1) << 32) |
        longint'(i == int'(victim) ? bvn_signature(swapped, i) : source.signature);
  end

  // The victim picks differently from the first slot of the epoch until the peers' status cells
  // stop it, so its cells are not held to the model's sequence then and may meet others' cells
  // at the intermediates
  enter_fault_phase();
  fabmon.unchecked[victim] = 1;
  arm_epoch(expanded, 1, table_len, 1, switch_frame);
  wait_slot(timebase.frame_start(switch_frame) + 4 * N);
  for (int waited = 0; waited < 4 * table_len; waited += 32) begin
    longint unsigned stops;
    read_counter(victim, lbs_reg_pkg::LBS_CNT_SIG_STOP, stops);
    if (stops != 0) break;
    wait_cycles(32);
  end
  $display("node %0d: input stage stopped by slot %0d, %0d slots into the epoch", victim,
           timebase.slot_of_cycle(longint'(cycle_count)), timebase.slot_of_cycle(
           longint'(cycle_count)) - timebase.frame_start(switch_frame));
  wait_cycles(2 * (LBS_L_SLOTS + N + 4));
  fabmon.unchecked[victim] = 0;
  launches_now(launched);
  for (int i = 0; i < REAL_NODES; i++) read_counter(i, lbs_reg_pkg::LBS_CNT_CONFLICT, conflicts[i]);
  traffic_for(6 * 2 * table_len);
  for (int i = 0; i < REAL_NODES; i++) begin
    longint unsigned now;
    read_counter(i, lbs_reg_pkg::LBS_CNT_CONFLICT, now);
    check_count($sformatf("node %0d", i), "CONFLICT after the stop", now - conflicts[i], 0);
    $display("node %0d: %0d conflicts before the stop", i, conflicts[i]);
  end
  for (int i = 0; i < REAL_NODES; i++) begin
    longint unsigned stops;
    longint unsigned differ;
    read_counter(i, lbs_reg_pkg::LBS_CNT_SIG_STOP, stops);
    read_counter(i, lbs_reg_pkg::LBS_CNT_SIG_PEER, differ);
    if (i == int'(victim)) begin
      check_count($sformatf("node %0d", i), "SIG_STOP", stops, 1);
      check_irq_cause(i, lbs_reg_pkg::LBS_IRQ_BVN_STOP, "BVN_STOP");
      if (fabmon.launched_by[i] != launched[i]) begin
        lbs_tb_log::fail("bvn_swap", $sformatf(
                         "node %0d launched %0d first-stage cells after its input stage stopped",
                         i,
                         fabmon.launched_by[i] - launched[i]
                         ));
      end
      if (differ == 0) begin
        lbs_tb_log::fail("bvn_swap", $sformatf("node %0d counted no signature difference", i));
      end
    end else begin
      check_count($sformatf("node %0d", i), "SIG_STOP", stops, 0);
      if (differ == 0) begin
        lbs_tb_log::fail("bvn_swap", $sformatf(
                         "node %0d counted no difference against node %0d", i, victim));
      end
      if (fabmon.launched_by[i] == launched[i]) begin
        lbs_tb_log::fail("bvn_swap", $sformatf(
                         "node %0d stopped launching after node %0d's signature differed", i, victim
                         ));
      end
    end
    counts[i] = differ;
  end
  $display("signature differences counted: %p", counts);

  // Recovery under a new epoch; the cells lost to the conflicts are counted where they went
  begin
    longint back_frame;
    back_to_frame(2, back_frame);
    wait_slot(timebase.frame_start(back_frame) + 2 * frame_len);
  end
  traffic_for(recovery_cycles);
  quiesce(40_000);
  check_fault_account();
  new_account();
  fabmon.allow_loss = 0;
  scoreboard.allow_loss = 0;
  lossy = 0;
  resume_exact();
  traffic_for(traffic_cycles / 4);
endtask

// ---------------------------------------------------------------------------------------------
// Refused tables, one per cause, at the victim; the switch to it then behaves as a switch to a
// missing table there while every other node runs the table

task automatic refused_table();
  lbs_tb_bvn_table source;
  lbs_tb_bvn_table bad;
  lbs_tb_schedule expanded;
  lbs_tb_schedule reduced;
  string cause_name;
  int unsigned cause_code;
  int unsigned entries;
  int unsigned frame;
  bit ready;
  int unsigned cause;
  logic [31:0] status;
  longint unsigned refused;
  longint switch_frame;
  longint back_frame;
  longint switch_slot;
  longint unsigned miss;
  longint unsigned mid_before;
  longint unsigned mid_after;
  int unsigned victims[$];
  int unsigned table_len;
  if (!$value$plusargs("bvn_frame=%d", table_len)) table_len = 64;
  if (!$value$plusargs("cause=%s", cause_name)) cause_name = "count";
  source = read_bvn("uniform", table_len);
  expanded = source.expanded;
  bad = bvn_copy(source, "refused");
  entries = source.entries;
  frame = source.frame_len;
  case (cause_name)
    "count": begin
      cause_code = LBS_BVN_COUNT;
      entries = 0;
    end
    "count_over": begin
      cause_code = LBS_BVN_COUNT;
      entries = CFG.bvn_entries + 1;
    end
    "length": begin
      cause_code = LBS_BVN_LENGTH;
      frame = source.frame_len - N;
    end
    "order": begin
      // The lightest entry first puts a lower stratum ahead of a higher one
      logic [31:0] lightest;
      cause_code = LBS_BVN_ORDER;
      lightest   = bad.word[victim][source.entries-1];
      for (int h = int'(source.entries) - 1; h > 0; h--)
      bad.word[victim][h] = bad.word[victim][h-1];
      bad.word[victim][0] = lightest;
      if (bvn_stratum(bad, 0, victim) >= bvn_stratum(source, 0, victim))
        $fatal(1, "the table has a single stratum");
    end
    "ecc":   cause_code = LBS_BVN_ECC;
    default: $fatal(1, "unknown refusal cause %s", cause_name);
  endcase
  victims.push_back(victim);
  reduced = without_inputs(expanded, victims);
  traffic_for(traffic_cycles / 4);

  // The good table everywhere but at the victim
  for (int i = 0; i < REAL_NODES; i++) begin
    if (i == int'(victim)) begin
      bvn_write_bank(i, 1, bad, entries, frame);
      if (cause_name == "ecc") begin
        // Two bits of the ID, so that the weights stay right and no earlier cause applies
        int unsigned bits[$] = '{23, 29};
        flip_table_entry(i, 1, source.entries / 2, bad.word[i][source.entries/2], bits);
      end
      bvn_write_cfg(i, 1, 1, entries, 1);
    end else begin
      bvn_write_bank(i, 1, source, source.entries, source.frame_len);
      bvn_write_cfg(i, 1, 1, source.entries, 1);
    end
  end
  for (int i = 0; i < REAL_NODES; i++) begin
    if (i == int'(victim)) continue;
    bvn_expect_ready(i, 1, source);
    expected_sig[sig_key(i, 1)] = (longint'(1) << 32) | longint'(source.signature);
  end
  expected_sig[sig_key(victim, 1)] = 0;

  // Ready stays clear, with the cause, the counter and the interrupt
  bvn_check_result(victim, 1, entries, ready, cause);
  read_counter(victim, lbs_reg_pkg::LBS_CNT_TABLE_REFUSED, refused);
  apb[victim].read(lbs_reg_pkg::LBS_REG_TABLE1_SIG, status);
  if (ready || cause != cause_code) begin
    lbs_tb_log::fail("bvn_refused", $sformatf(
                     "node %0d: table with %s fault reads ready %0d, cause %0d, expected cause %0d",
                     victim,
                     cause_name,
                     ready,
                     cause,
                     cause_code
                     ));
  end
  check_count($sformatf("node %0d", victim), "TABLE_REFUSED", refused, 1);
  check_count($sformatf("node %0d", victim), "TABLE1_SIG of a refused table", status, 0);
  check_irq_cause(victim, lbs_reg_pkg::LBS_IRQ_TABLE_REFUSED, "TABLE_REFUSED");
  expected_totals[lbs_reg_pkg::LBS_CNT_TABLE_REFUSED] = 1;
  $display("node %0d refused its table with cause %0d (%s)", victim, cause, cause_name);

  // The switch is armed everywhere, since LEN is within the frame-table maximum; the victim's
  // input matches nothing for the epoch, while it still forwards and receives
  arm_epoch(reduced, 1, table_len, 1, switch_frame);
  switch_slot = timebase.frame_start(switch_frame);
  read_counter(victim, lbs_reg_pkg::LBS_CNT_MID_SENT, mid_before);
  wait_slot(switch_slot);
  traffic_for(6 * 2 * table_len);
  read_counter(victim, lbs_reg_pkg::LBS_CNT_MID_SENT, mid_after);
  apb[victim].read(lbs_reg_pkg::LBS_REG_TABLE_STATUS, status);
  if (status[lbs_reg_pkg::LBS_TABLE_STATUS_ACTIVE_VALID_LSB] ||
      status[lbs_reg_pkg::LBS_TABLE_STATUS_EPOCH_LSB+:4] != 1) begin
    lbs_tb_log::fail("bvn_refused", $sformatf(
                     "node %0d: TABLE_STATUS %h in the epoch of its refused table", victim, status
                     ));
  end
  if (mid_after == mid_before) begin
    lbs_tb_log::fail(
        "bvn_refused", $sformatf(
        "node %0d forwarded no second-stage cell in the epoch of its refused table", victim));
  end
  check_irq_cause(victim, lbs_reg_pkg::LBS_IRQ_TABLE_MISS, "TABLE_MISS");

  // Back to the frame table, after which the victim's input runs again
  back_to_frame(2, back_frame);
  miss = back_frame - switch_frame;
  expected_node_counts[victim*1024+lbs_reg_pkg::LBS_CNT_TABLE_MISS] = miss;
  expected_totals[lbs_reg_pkg::LBS_CNT_TABLE_MISS] = miss;
  wait_slot(timebase.frame_start(back_frame) + 2 * frame_len);
  traffic_for(traffic_cycles / 4);
endtask

// ---------------------------------------------------------------------------------------------
// An arm with LEN above the frame-table maximum needs a checked BvN table of that epoch and T_b

task automatic arm_rule();
  lbs_tb_bvn_table source;
  lbs_tb_schedule expanded;
  longint switch_frame;
  longint unsigned refused[int];
  int unsigned table_len;
  int unsigned arms_refused;
  if (!$value$plusargs("bvn_frame=%d", table_len)) table_len = 256;
  if (table_len <= CFG.max_frame)
    $fatal(1, "T_b = %0d is not above the frame-table maximum", table_len);
  source   = read_bvn("uniform", table_len);
  expanded = source.expanded;
  traffic_for(traffic_cycles / 4);
  for (int i = 0; i < REAL_NODES; i++) begin
    read_counter(i, lbs_reg_pkg::LBS_CNT_WRITE_REFUSED, refused[i]);
  end
  arms_refused = 0;

  // No table of the epoch at all
  arm_epoch(expanded, 1, table_len, 0, switch_frame);
  arms_refused++;

  // A table of the epoch that is not marked ready
  for (int i = 0; i < REAL_NODES; i++) begin
    bvn_write_bank(i, 1, source, source.entries, source.frame_len);
    bvn_write_cfg(i, 1, 1, source.entries, 0);
  end
  arm_epoch(expanded, 1, table_len, 0, switch_frame);
  arms_refused++;

  // A checked table of the epoch whose T_b is not LEN
  for (int i = 0; i < REAL_NODES; i++) bvn_write_cfg(i, 1, 1, source.entries, 1);
  for (int i = 0; i < REAL_NODES; i++) bvn_expect_ready(i, 1, source);
  arm_epoch(expanded, 1, table_len + N, 0, switch_frame);
  arms_refused++;

  // A checked table with that T_b under another epoch
  arm_epoch(expanded, 3, table_len, 0, switch_frame);
  arms_refused++;

  // A table refused by its check
  for (int i = 0; i < REAL_NODES; i++) bvn_write_cfg(i, 1, 1, 0, 1);
  for (int i = 0; i < REAL_NODES; i++) begin
    bit ready;
    int unsigned cause;
    bvn_check_result(i, 1, 0, ready, cause);
    if (ready || cause != LBS_BVN_COUNT) begin
      lbs_tb_log::fail("bvn_refused", $sformatf(
                       "node %0d: table of no entries reads ready %0d, cause %0d", i, ready, cause
                       ));
    end
  end
  arm_epoch(expanded, 1, table_len, 0, switch_frame);
  arms_refused++;
  expected_totals[lbs_reg_pkg::LBS_CNT_TABLE_REFUSED] = REAL_NODES;

  // The good table accepted, so the arm is taken and the fabric runs it
  for (int i = 0; i < REAL_NODES; i++) bvn_write_cfg(i, 1, 1, source.entries, 1);
  for (int i = 0; i < REAL_NODES; i++) begin
    bvn_expect_ready(i, 1, source);
    expected_sig[sig_key(i, 1)] = (longint'(1) << 32) | longint'(source.signature);
  end
  for (int i = 0; i < REAL_NODES; i++) begin
    longint unsigned now;
    read_counter(i, lbs_reg_pkg::LBS_CNT_WRITE_REFUSED, now);
    check_count($sformatf("node %0d", i), "WRITE_REFUSED after the refused arms", now - refused[i],
                arms_refused);
    check_irq_cause(i, lbs_reg_pkg::LBS_IRQ_WRITE_REFUSED, "WRITE_REFUSED");
  end
  expected_totals[lbs_reg_pkg::LBS_CNT_WRITE_REFUSED] = REAL_NODES * arms_refused;
  arm_epoch(expanded, 1, table_len, 1, switch_frame);
  wait_slot(timebase.frame_start(switch_frame) + 2 * table_len);
  traffic_for(traffic_cycles / 2);
  for (int i = 0; i < REAL_NODES; i++) begin
    logic [31:0] status;
    apb[i].read(lbs_reg_pkg::LBS_REG_TABLE_STATUS, status);
    if (!status[lbs_reg_pkg::LBS_TABLE_STATUS_ACTIVE_VALID_LSB] ||
        !status[lbs_reg_pkg::LBS_TABLE_STATUS_ACTIVE_LSB] ||
        !status[lbs_reg_pkg::LBS_TABLE_STATUS_MODE_LSB] ||
        status[lbs_reg_pkg::LBS_TABLE_STATUS_FRAME_LEN_LSB+:17] != table_len) begin
      lbs_tb_log::fail("table_status", $sformatf(
                       "node %0d: TABLE_STATUS %h in the BvN epoch", i, status));
    end
  end
endtask

// ---------------------------------------------------------------------------------------------
// One stand-in among 31 sends another signature: the lbs_top node counts the difference at the
// stand-in's status cells and keeps running, since one peer is no majority

task automatic odd_signature();
  int odd_one;
  longint launched[];
  longint unsigned differ;
  longint unsigned stops;
  if (!$value$plusargs("odd_signature=%d", odd_one) || odd_one < int'(REAL_NODES)) begin
    $fatal(1, "+odd_signature must name a stand-in");
  end
  launches_now(launched);
  traffic_for(traffic_cycles);
  read_counter(0, lbs_reg_pkg::LBS_CNT_SIG_PEER, differ);
  read_counter(0, lbs_reg_pkg::LBS_CNT_SIG_STOP, stops);
  if (differ == 0) begin
    lbs_tb_log::fail("bvn_sig_peer", $sformatf(
                     "node 0 counted no difference against stand-in %0d", odd_one));
  end
  check_count("node 0", "SIG_STOP", stops, 0);
  if (fabmon.launched_by[0] == launched[0]) begin
    lbs_tb_log::fail("bvn_sig_peer", "node 0 stopped launching");
  end
  expected_totals[lbs_reg_pkg::LBS_CNT_SIG_PEER] = -1;
  $display("node 0: %0d status cells of stand-in %0d with another signature, no stop", differ,
           odd_one);
endtask

// ---------------------------------------------------------------------------------------------

task automatic bvn_fault_run();
  // The frame epoch the fabric came up in sends no signature
  if (bvn_cold == null) begin
    for (int i = 0; i < REAL_NODES; i++) expected_sig[sig_key(i, timebase.epoch)] = 0;
  end
  case (test_name)
    "bvn_joining": joining_silent();
    "bvn_sec": table_ram_error(1);
    "bvn_ded": table_ram_error(2);
    "bvn_swap": swapped_entries();
    "bvn_bad_table": refused_table();
    "bvn_arm": arm_rule();
    "bvn_odd_sig": odd_signature();
    default: $fatal(1, "unknown BvN fault test %s", test_name);
  endcase
endtask
