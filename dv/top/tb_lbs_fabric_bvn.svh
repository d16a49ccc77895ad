// BvN schedules at the top level: tables loaded over APB, switches between the two modes, and
// faults in BvN epochs, all against the model's selector sequence

int unsigned bvn_frame = 256;
string bvn_pattern = "";
int unsigned bvn_frames = 12;
int unsigned bvn_backlog_limit = 32;
int bvn_backlog_src = 0;
int bvn_backlog_dst = 1;

// Register addresses of one table
function automatic logic [15:0] table_base(int unsigned bank);
  return bank ? lbs_reg_pkg::LBS_TABLE1_BASE : lbs_reg_pkg::LBS_TABLE0_BASE;
endfunction

function automatic logic [15:0] table_cfg(int unsigned bank);
  return bank ? lbs_reg_pkg::LBS_REG_TABLE1_CFG : lbs_reg_pkg::LBS_REG_TABLE0_CFG;
endfunction

function automatic logic [31:0] table_cfg_word(bit ready, bit bvn, int unsigned entries,
                                               int unsigned epoch);
  return (32'(ready) << lbs_reg_pkg::LBS_TABLE0_CFG_READY_LSB) |
      (32'(bvn) << lbs_reg_pkg::LBS_TABLE0_CFG_MODE_LSB) |
      (32'(entries) << lbs_reg_pkg::LBS_TABLE0_CFG_ENTRIES_LSB) |
      (32'(epoch) << lbs_reg_pkg::LBS_TABLE0_CFG_EPOCH_LSB);
endfunction

// Writes a BvN table into one bank of one node and sets READY, which starts the check
task automatic write_bvn_table(int unsigned node, int unsigned bank, lbs_tb_bvn_table bvn_table,
                               int unsigned epoch);
  for (int h = 0; h < bvn_table.entries; h++) begin
    apb[node].write(table_base(bank) + 16'(4 * h), bvn_table.word[node][h]);
  end
  apb[node].write(bank ? lbs_reg_pkg::LBS_REG_TABLE1_BVN : lbs_reg_pkg::LBS_REG_TABLE0_BVN,
                  bvn_table.frame_len << lbs_reg_pkg::LBS_TABLE0_BVN_FRAME_LSB);
  apb[node].write(bank ? lbs_reg_pkg::LBS_REG_TABLE1_EXCL : lbs_reg_pkg::LBS_REG_TABLE0_EXCL,
                  32'(bvn_table.excluded));
  apb[node].write(table_cfg(bank), table_cfg_word(1, 1, bvn_table.entries, epoch));
endtask

// The check ends within H + 64 cycles plus those it loses to the lookups of a frame table, at
// most one in every slot
task automatic wait_bvn_check(int unsigned node, int unsigned bank, int unsigned entries,
                              int unsigned expected_cause);
  logic [31:0] status;
  logic [31:0] causes;
  longint start;
  int unsigned cause;
  start = longint'(cycle_count);
  do begin
    apb[node].read(lbs_reg_pkg::LBS_REG_TABLE_STATUS, status);
    if (longint'(cycle_count) - start > 2 * (entries + 64) + 16) begin
      lbs_tb_log::fail("bvn_check_time", $sformatf(
                       "node %0d: table %0d still checking %0d cycles after READY, H = %0d",
                       node,
                       bank,
                       longint'(cycle_count) - start,
                       entries
                       ));
      return;
    end
  end while (status[lbs_reg_pkg::LBS_TABLE_STATUS_CHECKING_LSB+bank]);
  apb[node].read(lbs_reg_pkg::LBS_REG_TABLE_CAUSE, causes);
  cause = bank ? causes[lbs_reg_pkg::LBS_TABLE_CAUSE_CAUSE1_LSB+:3] :
      causes[lbs_reg_pkg::LBS_TABLE_CAUSE_CAUSE0_LSB+:3];
  if (cause != expected_cause ||
      status[lbs_reg_pkg::LBS_TABLE_STATUS_READY_LSB+bank] != (expected_cause == 0)) begin
    lbs_tb_log::fail("bvn_check", $sformatf(
                     "node %0d: table %0d checked with cause %0d and ready %0b, expected cause %0d",
                     node,
                     bank,
                     cause,
                     status[lbs_reg_pkg::LBS_TABLE_STATUS_READY_LSB+bank],
                     expected_cause
                     ));
  end
endtask

task automatic check_signature(int unsigned node, int unsigned bank, lbs_tb_bvn_table bvn_table);
  logic [31:0] signature;
  apb[node].read(bank ? lbs_reg_pkg::LBS_REG_TABLE1_SIG : lbs_reg_pkg::LBS_REG_TABLE0_SIG,
                 signature);
  if (signature != bvn_table.signature) begin
    lbs_tb_log::fail("bvn_signature", $sformatf(
                     "node %0d: table %0d signature %h, the model's is %h",
                     node,
                     bank,
                     signature,
                     bvn_table.signature
                     ));
  end
endtask

// Loads the table at every live node at once and waits for every check
task automatic load_bvn(int unsigned bank, lbs_tb_bvn_table bvn_table, int unsigned epoch,
                        int unsigned expected_cause = 0);
  fork
    begin
      for (int i = 0; i < REAL_NODES; i++) begin
        automatic int unsigned node = i;
        if (live[node]) begin
          fork
            begin
              write_bvn_table(node, bank, bvn_table, epoch);
              wait_bvn_check(node, bank, bvn_table.entries, expected_cause);
              if (expected_cause == 0) check_signature(node, bank, bvn_table);
            end
          join_none
        end
      end
      wait fork;
    end
  join
  $display("table %0d holds BvN table %s with epoch %0d at every node, cycle %0d", bank,
           bvn_table.name, epoch, cycle_count);
endtask

// A frame table into one bank at every live node
task automatic load_frame(int unsigned bank, lbs_tb_schedule next, int unsigned epoch);
  for (int i = 0; i < REAL_NODES; i++) begin
    if (!live[i]) continue;
    for (int p = 0; p < next.frame_len; p++) begin
      logic [31:0] entry;
      entry = (32'(next.entry[i][p][5]) << lbs_reg_pkg::LBS_TABLE_VALID_LSB) |
              (32'(next.entry[i][p][4:0]) << lbs_reg_pkg::LBS_TABLE_OUT_LSB);
      apb[i].write(table_base(bank) + 16'(4 * p), entry);
    end
    apb[i].write(table_cfg(bank), table_cfg_word(1, 0, 0, epoch));
  end
endtask

// Arms the switch at every live node a few frames ahead and tells the model and the traffic
task automatic arm_at(lbs_tb_schedule next, int unsigned epoch, int unsigned length,
                      output longint switch_frame);
  logic [31:0] frame_now;
  int unsigned ahead;
  bit refused;

  // Long frames need fewer of them, but one more than the least, because the frame count may
  // move on between the read and the arm
  ahead = timebase.frame_len_at(timebase.slot_of_cycle(longint'(cycle_count))) >= 128 ? 3 : 6;
  apb[first_live()].read(lbs_reg_pkg::LBS_REG_FRAME, frame_now);
  switch_frame = longint'(frame_now) + ahead;
  write_all(lbs_reg_pkg::LBS_REG_SWITCH_FRAME, 32'(switch_frame));
  write_all(lbs_reg_pkg::LBS_REG_SWITCH_CFG,
            (1 << lbs_reg_pkg::LBS_SWITCH_CFG_ARMED_LSB) |
                (epoch << lbs_reg_pkg::LBS_SWITCH_CFG_EPOCH_LSB) |
                (length << lbs_reg_pkg::LBS_SWITCH_CFG_LEN_LSB));
  wait_cycles(4);

  // A refused arm leaves the model and the traffic in the epoch in force
  refused = 0;
  for (int i = 0; i < REAL_NODES; i++) begin
    logic [31:0] armed;
    if (!live[i]) continue;
    apb[i].read(lbs_reg_pkg::LBS_REG_SWITCH_CFG, armed);
    if (!armed[lbs_reg_pkg::LBS_SWITCH_CFG_ARMED_LSB]) begin
      lbs_tb_log::fail("switch_arm", $sformatf(
                       "node %0d refused the arm of epoch %0d with T = %0d for frame %0d",
                       i,
                       epoch,
                       length,
                       switch_frame
                       ));
      refused = 1;
    end
  end
  if (refused) begin
    switch_frame = -1;
    return;
  end
  timebase.add_switch(switch_frame, length, epoch, next);
  $display("switch to epoch %0d (%s, T = %0d) armed for frame %0d, slot %0d", epoch,
           next.cioq ? "CIOQ" : next.bvn ? "BvN" : "frame", length, switch_frame,
           timebase.frame_start(switch_frame));
  fork
    begin
      wait_slot(timebase.frame_start(switch_frame));
      foreach (traffic[i]) traffic[i].use_schedule(next);
    end
  join_none
endtask

// Both halves of a switch at once; returns the first slot of the new epoch
task automatic switch_to_bvn(int unsigned bank, lbs_tb_bvn_table bvn_table, int unsigned epoch,
                             output longint switch_slot);
  longint switch_frame;
  load_bvn(bank, bvn_table, epoch);
  arm_at(bvn_table.expanded, epoch, bvn_table.frame_len, switch_frame);
  switch_slot = switch_frame < 0 ? -1 : timebase.frame_start(switch_frame);
endtask

task automatic switch_to_frame(int unsigned bank, lbs_tb_schedule next, int unsigned epoch,
                               output longint switch_slot);
  longint switch_frame;
  load_frame(bank, next, epoch);
  arm_at(next, epoch, next.frame_len, switch_frame);
  switch_slot = switch_frame < 0 ? -1 : timebase.frame_start(switch_frame);
endtask

// TABLE_STATUS once an epoch is in force
task automatic check_table_status(int unsigned bank, bit bvn, int unsigned epoch,
                                  int unsigned length);
  for (int i = 0; i < REAL_NODES; i++) begin
    logic [31:0] status;
    if (!live[i]) continue;
    apb[i].read(lbs_reg_pkg::LBS_REG_TABLE_STATUS, status);
    if (status[lbs_reg_pkg::LBS_TABLE_STATUS_ACTIVE_LSB] != bank ||
        !status[lbs_reg_pkg::LBS_TABLE_STATUS_ACTIVE_VALID_LSB] ||
        status[lbs_reg_pkg::LBS_TABLE_STATUS_MODE_LSB] != bvn ||
        status[lbs_reg_pkg::LBS_TABLE_STATUS_EPOCH_LSB+:4] != epoch ||
        status[lbs_reg_pkg::LBS_TABLE_STATUS_FRAME_LEN_LSB+:17] != length) begin
      lbs_tb_log::fail("table_status", $sformatf(
                       "node %0d: TABLE_STATUS %h, expected table %0d, mode %0b, epoch %0d, T = %0d",
                       i,
                       status,
                       bank,
                       bvn,
                       epoch,
                       length
                       ));
    end
  end
endtask

// Every pair of live nodes with a rate keeps a queue of cells waiting, so that every position of
// the expanded launches a cell that the monitors check. With ahead, the queues of a schedule not
// yet in force are filled before its switch.
function automatic void backlog_all(lbs_tb_schedule rates, bit ahead = 0);
  for (int i = 0; i < N; i++) begin
    if (!live[i]) continue;
    traffic[i].backlog_first = 1;
    traffic[i].backlog_limit = bvn_backlog_limit;
    for (int k = 0; k < N; k++) begin
      if (!live[k] || rates.psi[i][k] == 0) continue;
      traffic[i].backlogged[k] = 1;
      if (ahead) traffic[i].fill_ahead[k] = 1;
      model.backlogged_pair[i*32+k] = 1;
    end
  end
endfunction

function automatic void backlog_one(int unsigned src, int unsigned dst);
  traffic[src].backlog_first = 1;
  traffic[src].backlog_limit = bvn_backlog_limit;
  traffic[src].backlogged[dst] = 1;
  model.backlogged_pair[src*32+dst] = 1;
endfunction

// Every backlogged pair is served exactly psi times in each frame from first to last. The model
// must have held an eligible cell of the pair at each of its match slots, or the stimulus failed.
function automatic void check_service(lbs_tb_schedule rates, longint first, longint last);
  int checked;
  int fewest;
  checked = 0;
  fewest  = -1;
  if (last - first < 2) begin
    lbs_tb_log::fail("bvn_service", $sformatf(
                     "only frames %0d to %0d to check the service of", first, last));
  end
  foreach (model.backlogged_pair[key]) begin
    int unsigned i;
    int unsigned k;
    i = key / 32;
    k = key % 32;
    if (!live[i] || !live[k]) continue;
    for (longint frame = first; frame <= last; frame++) begin
      int depth;
      longint served;
      depth  = model.fewest_waiting(i, k, frame);
      served = fabmon.served_in_frame(i, k, frame);
      if (rates.psi[i][k] != 0 && (fewest < 0 || depth < fewest)) fewest = depth;
      if (rates.psi[i][k] != 0 && depth <= 0) begin
        lbs_tb_log::fail("backlog_stimulus", $sformatf(
                         "frame %0d: the model's queue %0d->%0d held no eligible cell at one of its match slots",
                         frame,
                         i,
                         k
                         ));
      end
      if (served != rates.psi[i][k]) begin
        lbs_tb_log::fail("bvn_service", $sformatf(
                         "frame %0d (slot %0d): %0d->%0d served %0d times, psi is %0d",
                         frame,
                         timebase.frame_start(
                             frame
                         ),
                         i,
                         k,
                         served,
                         rates.psi[i][k]
                         ));
      end
      checked++;
    end
  end
  $display(
      "service: %0d pair frames from frame %0d to %0d held to psi, at least %0d eligible cells at each match slot",
      checked, first, last, fewest);
endfunction

// The last frame whose first-stage cells have all been launched
function automatic longint last_whole_frame();
  return timebase.frame_of(timebase.slot_of_cycle(longint'(cycle_count)) - LBS_L_SLOTS - 2 * N) - 1;
endfunction

// A packet straddles the switch when one flow has consecutive cells matched on either side of it
function automatic int straddles(longint switch_slot);
  longint last_before[int];
  int count;
  count = 0;
  foreach (fabmon.launches[n]) begin
    lbs_tb_launch_t launch;
    launch = fabmon.launches[n];
    if (launch.match_slot < switch_slot) begin
      if (!last_before.exists(launch.flow) || launch.seq > last_before[launch.flow])
        last_before[launch.flow] = launch.seq;
    end
  end
  foreach (fabmon.launches[n]) begin
    lbs_tb_launch_t launch;
    launch = fabmon.launches[n];
    if (launch.match_slot >= switch_slot && last_before.exists(
            launch.flow
        ) && launch.seq == last_before[launch.flow] + 1) begin
      count++;
    end
  end
  return count;
endfunction

function automatic void check_straddle(longint switch_slot, string what);
  int count;
  count = straddles(switch_slot);
  if (count == 0) begin
    lbs_tb_log::fail("straddle", $sformatf("no flow had cells on both sides of the %s", what));
  end
  $display("%s at slot %0d: %0d flows with cells on both sides", what, switch_slot, count);
endfunction

// Waits until the slot and then for whole frames of the epoch in force there
task automatic run_frames(longint from_slot, int unsigned frames);
  wait_slot(from_slot + longint'(frames) * timebase.frame_len_at(from_slot));
endtask

function automatic lbs_tb_bvn_table other_bvn(int unsigned length);
  return read_bvn(bvn_pattern == "uniform" ? "diagonal" : "uniform", length);
endfunction

// ---------------------------------------------------------------------------------------------
// Exact emulation in a BvN epoch: shaped arrivals held to each pair's bound, and one backlogged
// pair served exactly psi times in every frame after the first

task automatic bvn_exact();
  lbs_tb_bvn_table bvn_table;
  longint switch_slot;
  longint first;
  bvn_table = read_bvn(bvn_pattern, bvn_frame);
  traffic_for(2000);
  backlog_one(bvn_backlog_src, bvn_backlog_dst);
  switch_to_bvn(1, bvn_table, 1, switch_slot);
  if (switch_slot < 0) return;
  first = timebase.frame_of(switch_slot) + 1;
  run_frames(switch_slot, bvn_frames);
  check_table_status(1, 1, 1, bvn_table.frame_len);
  check_service(bvn_table.expanded, first, last_whole_frame());
  if (fabmon.bvn_delay_count == 0) begin
    lbs_tb_log::fail("bvn_delay", "no cell matched in the BvN epoch was held to its bound");
  end
  report_lags(bvn_table.expanded);
endtask

function automatic void report_lags(lbs_tb_schedule expanded);
  int unsigned worst;
  worst = 0;
  foreach (expanded.lag[i, k]) if (expanded.lag[i][k] > worst) worst = expanded.lag[i][k];
  $display("BvN service lag: at most %0d slots over the pairs, a bound of %0d cycles", worst,
           2 * (worst + 2 * N - 1) + fabmon.pipeline_cycles);
endfunction

// ---------------------------------------------------------------------------------------------
// Frame to BvN, BvN to BvN in the other table, BvN to frame, with packets across each switch

task automatic bvn_modes();
  lbs_tb_bvn_table first_table;
  lbs_tb_bvn_table second_table;
  lbs_tb_schedule frames;
  longint slots[3];
  first_table = read_bvn(bvn_pattern, bvn_frame);
  second_table = other_bvn(bvn_frame);
  frames = read_schedule(pattern, frame_len);
  fabmon.record_launches = 1;
  traffic_for(2000);

  switch_to_bvn(1, first_table, 1, slots[0]);
  if (slots[0] < 0) return;
  run_frames(slots[0], 3);
  check_table_status(1, 1, 1, first_table.frame_len);

  switch_to_bvn(0, second_table, 2, slots[1]);
  if (slots[1] < 0) return;
  run_frames(slots[1], 3);
  check_table_status(0, 1, 2, second_table.frame_len);

  switch_to_frame(1, frames, 3, slots[2]);
  if (slots[2] < 0) return;
  run_frames(slots[2], 64);
  check_table_status(1, 0, 3, frames.frame_len);

  check_straddle(slots[0], "switch from frame to BvN");
  check_straddle(slots[1], "switch from BvN to BvN");
  check_straddle(slots[2], "switch from BvN to frame");
  for (int i = 0; i < REAL_NODES; i++) begin
    expected_node_counts[i*1024+lbs_reg_pkg::LBS_CNT_EPOCH_SWITCH] = 3;
  end
endtask

// ---------------------------------------------------------------------------------------------
// Frame to BvN to frame and back to the same BvN table, which is not written again, so its
// selector must start clean. Every pair is backlogged, so every position is checked.

task automatic bvn_rebank();
  lbs_tb_bvn_table bvn_table;
  lbs_tb_schedule frames;
  longint slot;
  bvn_table = read_bvn(bvn_pattern, bvn_frame);
  frames = read_schedule(pattern, frame_len);
  backlog_all(bvn_table.expanded);
  traffic_for(2000);

  switch_to_bvn(1, bvn_table, 1, slot);
  if (slot < 0) return;
  run_frames(slot, 8);
  check_service(bvn_table.expanded, timebase.frame_of(slot) + 1, last_whole_frame());

  switch_to_frame(0, frames, 2, slot);
  if (slot < 0) return;
  run_frames(slot, 40);

  // Table 1 still holds epoch 1 and stays checked
  begin
    longint switch_frame;
    arm_at(bvn_table.expanded, 1, bvn_table.frame_len, switch_frame);
    if (switch_frame < 0) return;
    slot = timebase.frame_start(switch_frame);
  end
  run_frames(slot, 8);
  check_table_status(1, 1, 1, bvn_table.frame_len);
  check_service(bvn_table.expanded, timebase.frame_of(slot) + 1, last_whole_frame());
endtask

// ---------------------------------------------------------------------------------------------
// A table refused by its check: the arm at its BvN frame is refused, an arm at a frame length
// leaves every input without a table, and a switch to another table loaded into the bank that
// ran the first one then runs exactly

task automatic bvn_refused();
  lbs_tb_bvn_table bvn_table;
  lbs_tb_bvn_table other;
  lbs_tb_bvn_table bad;
  lbs_tb_schedule empty;
  longint slot;
  longint switch_frame;
  longint miss_from;
  logic [31:0] frame_now;
  bvn_table = read_bvn(bvn_pattern, bvn_frame);
  other = other_bvn(bvn_frame);
  backlog_all(bvn_table.expanded);
  traffic_for(2000);
  switch_to_bvn(1, bvn_table, 1, slot);
  if (slot < 0) return;
  run_frames(slot, 3);

  // The same entries from the lightest on break the stratum order
  bad = new({bvn_table.name, " reversed"}, N, bvn_table.entries);
  bad.frame_len = bvn_table.frame_len;
  bad.excluded = bvn_table.excluded;
  foreach (bad.word[i, h]) bad.word[i][h] = bvn_table.word[i][bvn_table.entries-1-h];
  load_bvn(0, bad, 2, LBS_BVN_ORDER);

  // Its own frame length is no allowed length without a ready table
  apb[first_live()].read(lbs_reg_pkg::LBS_REG_FRAME, frame_now);
  write_all(lbs_reg_pkg::LBS_REG_SWITCH_FRAME, frame_now + 2);
  write_all(lbs_reg_pkg::LBS_REG_SWITCH_CFG,
            (1 << lbs_reg_pkg::LBS_SWITCH_CFG_ARMED_LSB) |
                (2 << lbs_reg_pkg::LBS_SWITCH_CFG_EPOCH_LSB) |
                (bad.frame_len << lbs_reg_pkg::LBS_SWITCH_CFG_LEN_LSB),
            1);

  // A frame length is allowed, and the epoch then finds no table
  empty = new(N, CFG.max_frame);
  foreach (empty.entry[i, p]) empty.entry[i][p] = '0;
  foreach (empty.psi[i, k]) empty.psi[i][k] = 0;
  arm_at(empty, 2, CFG.max_frame, switch_frame);
  if (switch_frame < 0) return;
  miss_from = switch_frame;
  slot = timebase.frame_start(switch_frame);
  run_frames(slot, 6);

  // The other table goes into table 1, which ran the first
  load_bvn(1, other, 3);
  arm_at(other.expanded, 3, other.frame_len, switch_frame);
  if (switch_frame < 0) return;
  slot = timebase.frame_start(switch_frame);
  for (int i = 0; i < REAL_NODES; i++) begin
    expected_node_counts[i*1024+lbs_reg_pkg::LBS_CNT_TABLE_MISS] = switch_frame - miss_from;
  end
  expected_totals[lbs_reg_pkg::LBS_CNT_TABLE_MISS] = (switch_frame - miss_from) * live_real_nodes();
  expected_totals[lbs_reg_pkg::LBS_CNT_WRITE_REFUSED] = live_real_nodes();
  expected_totals[lbs_reg_pkg::LBS_CNT_TABLE_REFUSED] = live_real_nodes();

  // Pairs without a rate in the first table start from empty queues, so every pair is backlogged
  // from the arm on and is full when the service check begins a frame after the switch
  backlog_all(other.expanded, 1);
  run_frames(slot, 8);
  check_table_status(1, 1, 3, other.frame_len);
  check_service(other.expanded, timebase.frame_of(slot) + 1, last_whole_frame());
  for (int i = 0; i < REAL_NODES; i++) begin
    logic [31:0] irq_status;
    apb[i].read(lbs_reg_pkg::LBS_REG_IRQ_STATUS, irq_status);
    if (!irq_status[lbs_reg_pkg::LBS_IRQ_TABLE_REFUSED] ||
        !irq_status[lbs_reg_pkg::LBS_IRQ_TABLE_MISS]) begin
      lbs_tb_log::fail(
          "bvn_irq", $sformatf(
          "node %0d: IRQ_STATUS %h, TABLE_REFUSED and TABLE_MISS pending expected", i, irq_status));
    end
  end
endtask

// ---------------------------------------------------------------------------------------------
// Faults in a BvN epoch. The existing scenarios run on from the switch, with every pair
// backlogged in their last clean phase so that each position after the rejoin is checked.

task automatic bvn_fault(string fault);
  lbs_tb_bvn_table bvn_table;
  longint slot;
  longint clean_from;
  bvn_table = read_bvn(bvn_pattern, bvn_frame);
  traffic_for(2000);
  switch_to_bvn(1, bvn_table, 1, slot);
  if (slot < 0) return;
  wait_slot(slot);

  // The fault falls in the middle of a frame
  begin
    longint middle;
    middle = timebase.frame_start(timebase.frame_of(slot) + 2) + bvn_table.frame_len / 2;
    traffic_cycles = 2 * int'(timebase.cycle_of_slot(middle) - longint'(cycle_count));
  end
  backlog_all(bvn_table.expanded);
  if (fault == "reset") begin
    fork
      ready_kept(victim, fabmon.service_entries[victim]);
    join_none
  end
  case (fault)
    "reset": reset_alone(victim, 0);
    "lock":  lock_loss(0);
    default: $fatal(1, "unknown BvN fault %s", fault);
  endcase
  clean_from = timebase.frame_of(timebase.slot_of_cycle(longint'(cycle_count))) + 1;
  traffic_for(2 * bvn_table.frame_len * 8);
  check_service(bvn_table.expanded, clean_from, last_whole_frame());
endtask

// A datapath reset keeps the ready state of both tables, so once the node is back in service it
// shows the same ready tables as a node that ran on. Every node holds the same table, so no
// signature differs anywhere up to a frame after the rejoin, before the account is cleared.
task automatic ready_kept(int unsigned node, longint entries);
  logic [31:0] own;
  logic [31:0] other;
  while (fabmon.service_entries[node] <= entries) @(posedge clk);
  apb[node].read(lbs_reg_pkg::LBS_REG_TABLE_STATUS, own);
  apb[(node+1)%N].read(lbs_reg_pkg::LBS_REG_TABLE_STATUS, other);
  if (own[lbs_reg_pkg::LBS_TABLE_STATUS_READY_LSB+:2] !=
      other[lbs_reg_pkg::LBS_TABLE_STATUS_READY_LSB+:2]) begin
    lbs_tb_log::fail("bvn_ready_kept", $sformatf(
                     "node %0d back in service in slot %0d: TABLE_STATUS %h, node %0d shows %h",
                     node,
                     timebase.slot_of_cycle(
                         longint'(cycle_count)
                     ),
                     own,
                     (node + 1) % N,
                     other
                     ));
  end
  while (fabmon.rejoin_pending[node]) @(posedge clk);
  wait_cycles(2 * timebase.frame_len_at(timebase.slot_of_cycle(longint'(cycle_count))));
  for (int i = 0; i < REAL_NODES; i++) begin
    longint unsigned differs;
    read_counter(i, lbs_reg_pkg::LBS_CNT_SIG_PEER, differs);
    check_count($sformatf("node %0d a frame after node %0d rejoined", i, node), "SIG_PEER", differs,
                0);
  end
endtask

// ---------------------------------------------------------------------------------------------
// A peer dies in a BvN epoch; once it is fenced, software loads a degraded BvN table that leaves
// it out as intermediate, and every surviving pair gets exactly its psi in every frame

task automatic bvn_peer_dies();
  lbs_tb_bvn_table bvn_table;
  lbs_tb_bvn_table degraded;
  int unsigned peers[$];
  longint deadline[int];
  longint slot;
  longint switch_frame;
  bvn_table = read_bvn(bvn_pattern, bvn_frame);
  degraded  = read_bvn(bvn_pattern, bvn_frame, victim);
  others_than(victim, peers);
  traffic_for(2000);
  switch_to_bvn(1, bvn_table, 1, slot);
  if (slot < 0) return;
  run_frames(slot, 2);

  // The victim's own packets reach their outputs first, so that the account of the others closes
  traffic[victim].enabled = 0;
  while (driver[victim].busy) @(posedge clk);
  apb[victim].write(lbs_reg_pkg::LBS_REG_FLUSH_TIMEOUT, 16);
  model.close_open_cells_of(victim);
  begin
    int unsigned waited;
    waited = 0;
    while (scoreboard.outstanding_of(
        victim, -1
    ) != 0) begin
      wait_cycles(16);
      waited += 16;
      if (waited > 20_000) $fatal(1, "packets of node %0d not delivered", victim);
    end
  end

  // It dies while it holds cells for other outputs
  while (held_at_node(victim) < 2) @(posedge clk);
  between_edges();
  fabric.hold_node_reset(victim, 1);
  enter_fault_phase();
  live[victim] = 0;
  reasm_checked[victim] = 0;
  for (int i = 0; i < N; i++) begin
    fabmon.link_quiet[lbs_tb_fabric_monitor::link_key(i, victim)] = 1;
    fabmon.link_quiet[lbs_tb_fabric_monitor::link_key(victim, i)] = 1;
  end
  $display("node %0d held in reset from cycle %0d at BvN position %0d", victim, cycle_count,
           timebase.pos_of(timebase.slot_of_cycle(longint'(cycle_count))));
  wait_cycles(6);
  expect_declared_down(victim, peers, deadline);
  report_declared_down(victim, peers, deadline);
  foreach (traffic[i]) traffic[i].dst_enabled[victim] = 0;
  wait_peer_down(victim, peers, 4000);

  // The degraded table, with the queues toward the dead node dropped
  load_bvn(0, degraded, 2);
  arm_at(degraded.expanded, 2, degraded.frame_len, switch_frame);
  if (switch_frame < 0) return;
  write_all(lbs_reg_pkg::LBS_REG_VOQ_FLUSH, victim);
  slot = timebase.frame_start(switch_frame);
  wait_slot(slot + degraded.frame_len);
  quiesce(40_000, victim);
  check_fault_account();
  foreach (peers[n]) begin
    longint unsigned down;
    read_counter(peers[n], lbs_reg_pkg::LBS_CNT_PEER_DOWN, down);
    check_count($sformatf("node %0d", peers[n]), "PEER_DOWN", down, 1);
  end
  $display("%0d packets toward the dead node written off", scoreboard.forget(-1, int'(victim)));

  // Clean traffic on the degraded table, every surviving pair backlogged
  new_account();
  foreach (peers[n]) fabmon.expected_fence[peers[n]] = longint'(1) << victim;
  fabmon.expected_fence[victim] = -1;
  fabmon.allow_loss = 0;
  scoreboard.allow_loss = 0;
  lossy = 0;
  backlog_all(degraded.expanded);
  resume_exact();
  slot = timebase.frame_start(timebase.frame_of(timebase.slot_of_cycle(longint'(cycle_count))) + 1);
  run_frames(slot, 8);
  check_table_status(0, 1, 2, degraded.frame_len);
  check_service(degraded.expanded, timebase.frame_of(slot) + 1, last_whole_frame());
endtask

task automatic bvn_scenario();
  void'($value$plusargs("bvn_frame=%d", bvn_frame));
  void'($value$plusargs("bvn_frames=%d", bvn_frames));
  void'($value$plusargs("bvn_backlog=%d", bvn_backlog_limit));
  void'($value$plusargs("bvn_src=%d", bvn_backlog_src));
  void'($value$plusargs("bvn_dst=%d", bvn_backlog_dst));
  bvn_pattern = pattern;
  case (test_name)
    "bvn_exact": bvn_exact();
    "bvn_modes": bvn_modes();
    "bvn_rebank": bvn_rebank();
    "bvn_refused": bvn_refused();
    "bvn_reset": bvn_fault("reset");
    "bvn_lock": bvn_fault("lock");
    "bvn_peer_dies": bvn_peer_dies();
    default: $fatal(1, "unknown BvN test %s", test_name);
  endcase
endtask
