// Register resets of the lbs_top node, a long one and a short one, while it serves a full table

// The node keeps matching from its tables until isolation lifts, so every match slot must serve
// its own entry or nothing. Only outputs at positions 12 and 13 modulo 16 have cells. At N = 32
// node 0 launches those match slots 8 and 6 slots later, so when the node leaves service in a
// slot at position 5 to 12 modulo 16 no cell of a rightful match waits for its launch, and
// nothing may be dropped at launch.
localparam int unsigned TBL_CELLS_PER_OUTPUT = 8;
localparam int unsigned TBL_LEAVE_FIRST = 5;
localparam int unsigned TBL_LEAVE_LAST = 12;

// Sending stops 5 to 10 cycles after preset_n rises, so we aim the middle of that range at
// position 7 modulo 16
localparam int unsigned TBL_LEAVE_AIM = 7;
localparam int unsigned TBL_LEAVE_CYCLES = 7;

// A permutation in every position, each output once per frame in every row
function automatic lbs_tb_schedule shift_schedule(int unsigned frame_len);
  lbs_tb_schedule made;
  made = new(N, frame_len);
  for (int i = 0; i < N; i++) begin
    for (int k = 0; k < N; k++) made.psi[i][k] = frame_len / N;
    for (int p = 0; p < frame_len; p++) made.entry[i][p] = {1'b1, 5'((i + 5 * p + 3) % N)};
  end
  made.check_against_psi();
  return made;
endfunction

function automatic bit tbl_queued_position(int unsigned pos);
  return pos % 16 == 12 || pos % 16 == 13;
endfunction

// Bank 1 gets the next epoch's table, the same matchings rotated by 14 positions. Its last word
// names the output of position 13, so a lookup that returned a stale window word would find
// cells to serve.
task automatic tbl_load_next();
  for (int p = 0; p < schedule.frame_len; p++) begin
    bit [5:0] entry;
    entry = schedule.entry[0][(p+14)%schedule.frame_len];
    apb[0].write(lbs_reg_pkg::LBS_TABLE1_BASE + 16'(4 * p),
                 (32'(entry[5]) << lbs_reg_pkg::LBS_TABLE_VALID_LSB) |
                     (32'(entry[4:0]) << lbs_reg_pkg::LBS_TABLE_OUT_LSB));
  end
endtask

// Cells of 240 bytes for the outputs of the queued positions, none for the others
task automatic tbl_queue_cells(ref int unsigned outputs[$]);
  lbs_tb_rand fill;
  fill = new(longint'(cycle_count));
  outputs.delete();
  for (int p = 0; p < schedule.frame_len; p++) begin
    if (tbl_queued_position(p)) outputs.push_back(schedule.out(0, p));
  end
  for (int n = 0; n < TBL_CELLS_PER_OUTPUT; n++) begin
    foreach (outputs[m]) begin
      lbs_tb_packet packet;
      packet = new();
      packet.src = 0;
      packet.dst = outputs[m];
      packet.cls = 0;
      packet.fill_random(fill, LBS_PAYLOAD_BYTES);
      driver[0].send(packet);
    end
  end
  driver[0].idle();
endtask

task automatic tbl_reset_case(int unsigned hold);
  int unsigned outputs[$];
  longint entries;
  longint fall;
  longint leave;
  longint leave_slot;
  int unsigned leave_pos;
  longint aim_slot;
  longint took;
  longint unsigned fenced;
  longint unsigned conflicts;
  string what;
  what = $sformatf("register reset of %0d cycles", hold);
  enter_fault_phase();
  entries = fabmon.service_entries[0];
  tbl_load_next();
  tbl_queue_cells(outputs);
  $display("%s: %0d cells queued for each of outputs %p", what, TBL_CELLS_PER_OUTPUT, outputs);

  // preset_n is first low in the cycle after the one in which it is set
  aim_slot = timebase.slot_of_cycle(longint'(cycle_count) + 2 + hold + TBL_LEAVE_CYCLES);
  while (lbs_tb_mod(
      aim_slot, 16
  ) != TBL_LEAVE_AIM) begin
    @(posedge clk);
    aim_slot = timebase.slot_of_cycle(longint'(cycle_count) + 2 + hold + TBL_LEAVE_CYCLES);
  end
  between_edges();
  preset_hold[0] = 1;
  fall = longint'(cycle_count) + 1;
  wait_cycles(hold);
  #1 preset_hold[0] = 0;
  $display("%s: preset_n low from cycle %0d (slot %0d, position %0d), released in cycle %0d", what,
           fall, timebase.slot_of_cycle(fall), timebase.pos_of(timebase.slot_of_cycle(fall)),
           cycle_count + 1);

  // In service the node sends a word in every cycle, so the first empty even cycle is the
  // slot in which it has left
  leave = -1;
  while (leave < 0 && longint'(cycle_count) < fall + hold + 200) begin
    @(posedge clk);
    if (cycle_count % 2 == 0 && tx_valid[0] !== 1'b1) leave = longint'(cycle_count);
  end
  if (leave < 0) begin
    lbs_tb_log::fail("reg_reset", $sformatf("%s: node 0 still sends in cycle %0d", what, cycle_count
                     ));
    return;
  end
  leave_slot = timebase.slot_of_cycle(leave);
  leave_pos  = timebase.pos_of(leave_slot);
  $display("%s: node 0 sends nothing from slot %0d (position %0d), cycle %0d", what, leave_slot,
           leave_pos, leave);
  if (leave_pos % 16 < TBL_LEAVE_FIRST || leave_pos % 16 > TBL_LEAVE_LAST) begin
    lbs_tb_log::fail("stimulus", $sformatf(
                     "%s: node 0 left service at position %0d, outside %0d to %0d modulo 16",
                     what,
                     leave_pos,
                     TBL_LEAVE_FIRST,
                     TBL_LEAVE_LAST
                     ));
  end

  // Every launch slot of the cells matched before leaving has passed
  wait_cycles(2 * (LBS_L_SLOTS + N + 8));
  read_counter(0, lbs_reg_pkg::LBS_CNT_TX_FENCED_DROP, fenced);
  read_counter(0, lbs_reg_pkg::LBS_CNT_CONFLICT, conflicts);
  $display("%s: TX_FENCED_DROP %0d, CONFLICT %0d after leaving", what, fenced, conflicts);
  if (fenced != 0) begin
    lbs_tb_log::fail(
        "fenced_drop", $sformatf(
        "%s: TX_FENCED_DROP %0d, but no rightful match waited for its launch", what, fenced));
  end
  if (conflicts != 0) begin
    lbs_tb_log::fail("conflict", $sformatf("%s: CONFLICT %0d at node 0", what, conflicts));
  end

  // Programmed again, it rejoins and its queues drain by the table
  configure_node(0);
  wait_rejoin(0, entries, 40_000 + CFG.voq_cells, took);
  $display("%s: node 0 back in service %0d cycles after it was programmed again", what, took);
  quiesce(40_000);

  // The conservation account of node 0's cells
  foreach (outputs[m]) begin
    longint lost;
    longint waiting;
    lost = scoreboard.get(scoreboard.lost_pair, outputs[m]);
    waiting = scoreboard.outstanding_of(0, outputs[m]);
    if (lost != 0 || waiting != 0) begin
      lbs_tb_log::fail("conservation", $sformatf(
                       "%s: of the packets from node 0 to %0d, %0d lost and %0d never delivered",
                       what,
                       outputs[m],
                       lost,
                       waiting
                       ));
    end
  end
  begin
    longint lost;
    longint waiting;
    lost = scoreboard.get(scoreboard.lost_from, 0);
    waiting = scoreboard.outstanding_of(0, -1);
    if (lost != 0 || waiting != 0) begin
      lbs_tb_log::fail("conservation", $sformatf(
                       "%s: %0d packets from node 0 lost, %0d outstanding", what, lost, waiting));
    end
  end
  new_account();
endtask

task automatic table_reg_reset();
  int unsigned long_hold;
  int unsigned short_hold;
  long_hold  = 200;
  short_hold = 8;
  void'($value$plusargs("long_hold=%d", long_hold));
  void'($value$plusargs("short_hold=%d", short_hold));
  if (N != 32 || schedule.frame_len != 32) $fatal(1, "table_reg_reset needs N = 32 and T = 32");

  // Only the cells queued here move, so the stand-ins see an idle fabric apart from them
  foreach (traffic[i]) traffic[i].enabled = 0;
  reasm_checked[0] = 0;
  cell_counts_checked = 0;
  tbl_reset_case(long_hold);
  tbl_reset_case(short_hold);

  fabmon.allow_loss = 0;
  scoreboard.allow_loss = 0;
  lossy = 0;
  cell_counts_checked = 1;
  reasm_checked[0] = 1;
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
  resume_exact();
  traffic_for(traffic_cycles);
endtask

// ---------------------------------------------------------------------------------------------
// Register reset of the full-size node eight slots into its first frame of a BvN table. The
// datapath keeps the table until isolation lifts, so up to then every status cell carries the
// table's signature and every match slot launches a cell of the output that the selector's
// sequence gives. The queues toward every output of the node's row are kept backlogged, so that
// every match slot has a cell to serve.

localparam int unsigned BVN_RESET_SLOT = 8;

// The internal reset is released 2 to 3 cycles after preset_n rises and isolation lifts 3 cycles
// later, so the node keeps sending for at least 5 cycles after the rise. The cleared CTRL.ENABLE
// then stops it within 10.
localparam int unsigned BVN_LIFT_EARLIEST = 5;
localparam int unsigned BVN_LEAVE_LATEST = 10;

// Launch slot of node 0's cell of match slot t: the first from t + L that leads to j(t)
function automatic longint launch_slot_of(longint t);
  longint launch;
  launch = t + LBS_L_SLOTS;
  while (lbs_tb_mod(launch + t, N) != 0) launch++;
  return launch;
endfunction

// The arm is written two frames ahead of the frame that FRAME shows. The frame is read early in a
// frame, so that the count cannot move on before the arm.
task automatic arm_two_ahead(lbs_tb_schedule next, int unsigned epoch, int unsigned length,
                             output longint switch_frame);
  logic [31:0] frame_now;
  logic [31:0] armed;
  while (timebase.pos_of(timebase.slot_of_cycle(longint'(cycle_count))) != 2) @(posedge clk);
  apb[0].read(lbs_reg_pkg::LBS_REG_FRAME, frame_now);
  switch_frame = longint'(frame_now) + 2;
  apb[0].write(lbs_reg_pkg::LBS_REG_SWITCH_FRAME, 32'(switch_frame));
  apb[0].write(lbs_reg_pkg::LBS_REG_SWITCH_CFG,
               (1 << lbs_reg_pkg::LBS_SWITCH_CFG_ARMED_LSB) |
                   (epoch << lbs_reg_pkg::LBS_SWITCH_CFG_EPOCH_LSB) |
                   (length << lbs_reg_pkg::LBS_SWITCH_CFG_LEN_LSB));
  wait_cycles(4);
  apb[0].read(lbs_reg_pkg::LBS_REG_SWITCH_CFG, armed);
  if (!armed[lbs_reg_pkg::LBS_SWITCH_CFG_ARMED_LSB]) begin
    lbs_tb_log::fail("switch_arm", $sformatf(
                     "node 0 refused the arm of epoch %0d with T = %0d for frame %0d",
                     epoch,
                     length,
                     switch_frame
                     ));
    switch_frame = -1;
    return;
  end
  timebase.add_switch(switch_frame, length, epoch, next);
  $display("switch to epoch %0d (BvN, T = %0d) armed for frame %0d, slot %0d", epoch, length,
           switch_frame, timebase.frame_start(switch_frame));
  fork
    begin
      wait_slot(timebase.frame_start(switch_frame));
      foreach (traffic[i]) traffic[i].use_schedule(next);
    end
  join_none
endtask

task automatic bvn_reg_reset();
  lbs_tb_bvn_table bvn_table;
  lbs_tb_schedule expanded;
  string kind;
  int unsigned length;
  int unsigned hold;
  bit named[N];
  int unsigned outputs[$];
  longint switch_frame;
  longint switch_slot;
  longint fall;
  longint rise;
  longint leave;
  longint first_access;
  logic [31:0] first_status;
  longint entries;
  longint took;
  int unsigned status_cells;
  int unsigned status_in_reset;
  int unsigned sig_missing;
  longint unsigned fenced;
  longint unsigned stale;
  longint unsigned conflicts;

  if (!$value$plusargs("bvn_table=%s", kind)) $fatal(1, "bvn_reg_reset needs +bvn_table");
  length = 256;
  hold   = 200;
  void'($value$plusargs("bvn_frame=%d", length));
  void'($value$plusargs("long_hold=%d", hold));
  if (N != 32 || schedule.frame_len != 32) $fatal(1, "bvn_reg_reset needs N = 32 and T = 32");
  bvn_table = read_bvn(kind, length);
  expanded  = bvn_table.expanded;
  if (bvn_signature(bvn_table, 0) != bvn_table.signature) begin
    lbs_tb_log::fail("bvn_signature", $sformatf(
                     "%s: the schedule tool gives signature %h, the testbench's CRC %h",
                     bvn_table.name,
                     bvn_table.signature,
                     bvn_signature(
                         bvn_table, 0
                     )
                     ));
  end

  // Cells of 240 bytes toward every output of node 0's row, and no other traffic
  for (int p = 0; p < int'(length); p++) if (expanded.valid(0, p)) named[expanded.out(0, p)] = 1;
  foreach (named[k]) if (named[k]) outputs.push_back(k);
  foreach (traffic[i]) traffic[i].enabled = i == 0;
  traffic[0].min_length = LBS_PAYLOAD_BYTES;
  traffic[0].max_length = LBS_PAYLOAD_BYTES;
  foreach (named[k]) begin
    traffic[0].dst_enabled[k] = named[k];
    if (named[k]) backlog_one(0, k);
  end
  reasm_checked[0] = 0;
  cell_counts_checked = 0;
  fabmon.record_launches = 1;
  expected_sig[sig_key(0, timebase.epoch)] = 0;
  $display("BvN table %s: node 0 serves outputs %p", bvn_table.name, outputs);
  begin
    int unsigned waited;
    bit full;
    waited = 0;
    do begin
      wait_cycles(16);
      waited += 16;
      full = 1;
      foreach (outputs[m]) if (traffic[0].backlog_of(outputs[m]) < bvn_backlog_limit) full = 0;
      if (waited > 20_000) $fatal(1, "the queues of node 0 did not fill in %0d cycles", waited);
    end while (!full);
  end

  // Bank 1, checked, and the switch two frames ahead
  bvn_write_bank(0, 1, bvn_table, bvn_table.entries, bvn_table.frame_len);
  bvn_write_cfg(0, 1, 1, bvn_table.entries, 1);
  bvn_expect_ready(0, 1, bvn_table);
  arm_two_ahead(expanded, 1, length, switch_frame);
  if (switch_frame < 0) return;
  switch_slot = timebase.frame_start(switch_frame);

  // Every status cell of the node from the third slot of the epoch on, until it sends nothing
  leave = -1;
  fall = -1;
  status_cells = 0;
  status_in_reset = 0;
  sig_missing = 0;
  wait_slot(switch_slot);
  fork
    begin
      longint limit;
      limit = timebase.cycle_of_slot(switch_slot + BVN_RESET_SLOT) + hold + 400;
      while (leave < 0 && longint'(cycle_count) < limit) begin
        longint cycle;
        @(posedge clk);
        cycle = longint'(cycle_count);
        if (tx_valid[0] !== 1'b1) begin
          // Every later match slot may be lost, so the model stops predicting at once
          leave = cycle;
          enter_fault_phase();
        end else if (!tx_data[0][0]) begin
          lbs_tb_status_t status;
          status = lbs_tb_status(tx_data[0]);
          if (status.node_state != LBS_TB_IN_SERVICE) begin
            lbs_tb_log::fail("bvn_reg_reset", $sformatf(
                             "node 0 reports state %0d in cycle %0d, before it left service",
                             status.node_state,
                             cycle
                             ));
          end else if (longint'(status.slot) >= switch_slot + 3) begin
            status_cells++;
            if (fall >= 0 && cycle >= fall) status_in_reset++;
            if (!status.bvn_valid || status.bvn_sig != bvn_table.signature) begin
              sig_missing++;
              if (sig_missing <= 4) begin
                lbs_tb_log::fail("bvn_status_sig", $sformatf(
                                 "node 0: status cell of slot %0d (BvN position %0d), %0s, carries bvn_valid %0d and signature %h, the table's is %h",
                                 status.slot,
                                 timebase.pos_of(
                                     status.slot
                                 ),
                                 fall < 0 ? "before the reset" : $sformatf(
                                     "%0d cycles after preset_n fell", cycle - fall
                                 ),
                                 status.bvn_valid,
                                 status.bvn_sig,
                                 bvn_table.signature
                                 ));
              end
            end
          end
        end
      end
    end
    begin
      wait_slot(switch_slot + 4);
      check_table_status(1, 1, 1, length);

      // The reset eight slots into the first BvN frame
      wait_slot(switch_slot + BVN_RESET_SLOT);
      fabmon.links_full = 0;
      between_edges();
      preset_hold[0] = 1;
      fall = longint'(cycle_count) + 1;
      fork
        begin
          // Issued while the register port is isolated, so its access is the first after the reset
          wait_cycles(hold - 16);
          apb[0].read(lbs_reg_pkg::LBS_REG_TABLE_STATUS, first_status);
          first_access = longint'(cycle_count);
        end
        begin
          wait_cycles(hold);
          #1 preset_hold[0] = 0;
          rise = longint'(cycle_count) + 1;
        end
      join
    end
  join
  if (leave < 0) $fatal(1, "node 0 still sends in cycle %0d", cycle_count);
  $display(
      "BvN epoch from slot %0d: preset_n low from cycle %0d (slot %0d, position %0d) to cycle %0d, node 0 sends nothing from cycle %0d (slot %0d)",
      switch_slot, fall, timebase.slot_of_cycle(fall), timebase.pos_of(timebase.slot_of_cycle(fall)
      ), rise, leave, timebase.slot_of_cycle(leave));

  // Until the lift the node stays in service, and it leaves soon after
  if (leave < rise + BVN_LIFT_EARLIEST || leave > rise + BVN_LEAVE_LATEST) begin
    lbs_tb_log::fail("bvn_reg_reset", $sformatf(
                     "node 0 sends nothing from cycle %0d, %0d cycles after preset_n rose; expected %0d to %0d",
                     leave,
                     leave - rise,
                     BVN_LIFT_EARLIEST,
                     BVN_LEAVE_LATEST
                     ));
  end
  $display(
      "node 0: %0d in-service status cells of the BvN epoch checked, %0d of them during the reset, %0d without the signature",
      status_cells, status_in_reset, sig_missing);
  if (status_in_reset < hold / 4) begin
    lbs_tb_log::fail("stimulus", $sformatf(
                     "only %0d status cells of node 0 during the reset", status_in_reset));
  end

  // Every match slot whose launch came before the node went quiet launched the output of the
  // selector's sequence
  begin
    int launched[longint];
    int unsigned required;
    int unsigned missed;
    int unsigned in_reset;
    foreach (fabmon.launches[n]) begin
      if ((fabmon.launches[n].flow >> 8) == 0) begin
        launched[fabmon.launches[n].match_slot] = (fabmon.launches[n].flow >> 3) & 31;
      end
    end
    required = 0;
    missed   = 0;
    in_reset = 0;
    for (longint t = switch_slot; timebase.cycle_of_slot(launch_slot_of(t)) < leave; t++) begin
      int unsigned pos;
      int expected;
      int seen;
      pos = timebase.pos_of(t);
      expected = expanded.valid(0, pos) ? int'(expanded.out(0, pos)) : -1;
      seen = launched.exists(t) ? launched[t] : -1;
      if (expected >= 0) begin
        required++;
        if (t >= timebase.slot_of_cycle(fall)) in_reset++;
      end
      if (seen != expected) begin
        missed++;
        if (missed <= 4) begin
          lbs_tb_log::fail("bvn_reg_reset", $sformatf(
                           "match slot %0d (BvN position %0d, %0d slots after preset_n fell): the selector gives %0s, node 0 launched %0s",
                           t,
                           pos,
                           t - timebase.slot_of_cycle(
                               fall
                           ),
                           expected < 0 ? "no match" : $sformatf(
                               "output %0d", expected
                           ),
                           seen < 0 ? "nothing" : $sformatf(
                               "a cell for output %0d", seen
                           )
                           ));
        end
      end
    end
    $display(
        "node 0: %0d match slots of the BvN epoch with an entry, %0d of them from the reset on, %0d served otherwise than the selector gives",
        required, in_reset, missed);
    if (in_reset == 0) lbs_tb_log::fail("stimulus", "no match slot checked during the reset");
    // An output without a match slot in the window has no depth recorded
    foreach (outputs[m]) begin
      if (model.fewest_waiting(0, outputs[m], switch_frame) == 0) begin
        lbs_tb_log::fail(
            "backlog_stimulus", $sformatf(
            "the model's queue 0->%0d held no eligible cell at one of its match slots", outputs[m]
            ));
      end
    end
  end

  // The first access after the reset waited for it, and shows both tables not ready; the table
  // registers then read their reset values
  $display("node 0: first access after the reset in cycle %0d, TABLE_STATUS %h", first_access,
           first_status);
  if (first_access <= rise) begin
    lbs_tb_log::fail("bvn_reg_reset", $sformatf(
                     "a read issued during the reset completed in cycle %0d, preset_n rose in cycle %0d",
                     first_access,
                     rise
                     ));
  end
  if (first_status[lbs_reg_pkg::LBS_TABLE_STATUS_READY_LSB+:2] != 0 ||
      first_status[lbs_reg_pkg::LBS_TABLE_STATUS_CHECKING_LSB+:2] != 0) begin
    lbs_tb_log::fail("bvn_reg_reset", $sformatf(
                     "TABLE_STATUS %h in the first access after the reset, a table ready or checking",
                     first_status
                     ));
  end
  apb[0].read_check(lbs_reg_pkg::LBS_REG_TABLE1_CFG, 0);
  apb[0].read_check(lbs_reg_pkg::LBS_REG_TABLE1_BVN, 0);
  apb[0].read_check(lbs_reg_pkg::LBS_REG_TABLE1_EXCL, 0);
  apb[0].read_check(lbs_reg_pkg::LBS_REG_TABLE1_SIG, 0);
  apb[0].read_check(lbs_reg_pkg::LBS_REG_TABLE_CAUSE, 0);
  apb[0].read_check(lbs_reg_pkg::LBS_REG_CTRL, 0);

  // With CTRL.ENABLE clear the node stays silent, and drops the cells it still held
  while (longint'(cycle_count) < leave + 2 * (LBS_L_SLOTS + 4 * N)) begin
    @(posedge clk);
    if (tx_valid[0] === 1'b1) begin
      lbs_tb_log::fail("bvn_reg_reset", $sformatf(
                       "node 0 sends in cycle %0d with CTRL.ENABLE clear", cycle_count));
    end
  end
  read_counter(0, lbs_reg_pkg::LBS_CNT_TX_FENCED_DROP, fenced);
  read_counter(0, lbs_reg_pkg::LBS_CNT_STALE_DROP, stale);
  read_counter(0, lbs_reg_pkg::LBS_CNT_CONFLICT, conflicts);
  $display("node 0 after leaving: TX_FENCED_DROP %0d, STALE_DROP %0d, CONFLICT %0d", fenced, stale,
           conflicts);
  if (conflicts != 0) lbs_tb_log::fail("conflict", $sformatf("CONFLICT %0d at node 0", conflicts));

  // Only a table error or a differing signature stops the input stage, and the reset is neither
  begin
    logic [31:0] causes;
    longint unsigned sig_stops;
    longint unsigned table_ded;
    apb[0].read(lbs_reg_pkg::LBS_REG_IRQ_STATUS, causes);
    read_counter(0, lbs_reg_pkg::LBS_CNT_SIG_STOP, sig_stops);
    read_counter(0, lbs_reg_pkg::LBS_CNT_TABLE_DED, table_ded);
    if (causes[lbs_reg_pkg::LBS_IRQ_BVN_STOP] || sig_stops != 0 || table_ded != 0) begin
      lbs_tb_log::fail("bvn_reg_reset", $sformatf(
                       "after the reset IRQ_STATUS is %h (BVN_STOP %0d), SIG_STOP %0d and TABLE_DED %0d, with no table error and no signature compared",
                       causes,
                       causes[lbs_reg_pkg::LBS_IRQ_BVN_STOP],
                       sig_stops,
                       table_ded
                       ));
    end
  end

  // Programmed again with the table in bank 0, it rejoins the BvN epoch
  entries = fabmon.service_entries[0];
  configure_node(0, bvn_table, 1);
  wait_rejoin(0, entries, 40_000 + CFG.voq_cells, took);
  check_rejoin_frame(0);
  check_table_status(0, 1, 1, length);
  $display("node 0 back in service %0d cycles after it was programmed again", took);

  // From its rejoin frame on the node serves the cells it kept
  begin
    int unsigned served;
    served = 0;
    foreach (fabmon.launches[n]) begin
      if ((fabmon.launches[n].flow >> 8) == 0 &&
          fabmon.launches[n].match_slot >= fabmon.rejoin_start[0])
        served++;
    end
    $display("node 0: %0d cells launched from its rejoin frame in slot %0d to slot %0d", served,
             fabmon.rejoin_start[0], timebase.slot_of_cycle(longint'(cycle_count)));
    if (served == 0) begin
      lbs_tb_log::fail("bvn_reg_reset", $sformatf(
                       "node 0 launched no cell from its rejoin frame in slot %0d to slot %0d, with the table active and ready in bank 0 and %0d cells queued",
                       fabmon.rejoin_start[0],
                       timebase.slot_of_cycle(
                           longint'(cycle_count)
                       ),
                       model.cells_waiting()
                       ));
      $fatal(1, "node 0 serves nothing after it rejoined, so its packets cannot drain");
    end
  end
  quiesce(40_000);

  // Each cell dropped at launch or in the node's own intermediate store is one packet of node 0
  // lost, and every other packet arrived
  begin
    longint lost;
    longint waiting;
    lost = scoreboard.get(scoreboard.lost_from, 0);
    waiting = scoreboard.outstanding_of(0, -1);
    $display("node 0: %0d packets lost, %0d outstanding", lost, waiting);
    if (waiting != 0 || lost != longint'(fenced + stale)) begin
      lbs_tb_log::fail("conservation", $sformatf(
                       "of the packets from node 0, %0d lost and %0d never delivered; TX_FENCED_DROP and STALE_DROP count %0d",
                       lost,
                       waiting,
                       fenced + stale
                       ));
    end
  end

  // Clean traffic in the BvN epoch, every match predicted
  new_account();
  fabmon.allow_loss = 0;
  scoreboard.allow_loss = 0;
  lossy = 0;
  cell_counts_checked = 1;
  reasm_checked[0] = 1;
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
  resume_exact();
  foreach (traffic[i]) traffic[i].enabled = i == 0;
  traffic_for(traffic_cycles);
endtask
