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
