// Egress of node 0 stalled at full load until its buffer overflows, with cells from every source
// and class: drops only at the bound in free chunks, and every lost packet counted

task automatic egress_bound();
  int unsigned bound;
  int unsigned stall;
  longint first_drop_read;
  longint lowest;
  longint unsigned dropped;
  longint unsigned counted;
  longint missing;
  longint reads[$];
  longint frees[$];

  // Drops may happen only with at most 3B + 4 chunks free, B being the chunks of one bank
  bound = 3 * (CFG.egress_chunks / 6) + 4;
  stall = 12_000;
  void'($value$plusargs("stall_cycles=%d", stall));
  traffic_for(traffic_cycles / 4);
  scoreboard.allow_loss = 1;
  lossy = 1;
  expected_totals[lbs_reg_pkg::LBS_CNT_OVERFLOW_DROP] = -1;

  // Only the reader frees chunks, so the free count cannot rise while the port is stalled
  sink[0].stall(stall);
  $display(
      "egress of node 0 stalled from cycle %0d for %0d cycles, drops allowed at %0d free or fewer",
      cycle_count, stall, bound);
  first_drop_read = -1;
  lowest = CFG.egress_chunks;
  for (int unsigned waited = 0; waited + 64 < stall; waited += 16) begin
    logic [31:0] free;
    read_counter(0, lbs_reg_pkg::LBS_CNT_OVERFLOW_DROP, dropped);
    if (dropped != 0 && first_drop_read < 0) first_drop_read = longint'(cycle_count);
    apb[0].read(lbs_reg_pkg::LBS_REG_EGRESS_FREE, free);
    reads.push_back(longint'(cycle_count));
    frees.push_back(free);
    if (free < lowest) lowest = free;
    wait_cycles(8);
  end
  foreach (reads[n]) begin
    if (n > 0 && frees[n] > frees[n-1]) begin
      lbs_tb_log::fail("egress_free", $sformatf(
                       "EGRESS_FREE rose from %0d to %0d by cycle %0d with the port stalled",
                       frees[n-1],
                       frees[n],
                       reads[n]
                       ));
    end
    if (first_drop_read >= 0 && reads[n] > first_drop_read + 8 && frees[n] > bound) begin
      lbs_tb_log::fail("egress_drop_with_room", $sformatf(
                       "EGRESS_FREE %0d by cycle %0d, after a drop counted by cycle %0d",
                       frees[n],
                       reads[n],
                       first_drop_read
                       ));
    end
  end
  $display("node 0: %0d chunks free at the lowest, first drop counted by cycle %0d, %0d dropped",
           lowest, first_drop_read, dropped);
  if (first_drop_read < 0) lbs_tb_log::fail("egress_bound", "the stall dropped nothing");

  // Traffic again, so that every flow toward node 0 shows its losses, then the count of them
  traffic_for(recovery_cycles);
  quiesce(40_000);
  read_counter(0, lbs_reg_pkg::LBS_CNT_OVERFLOW_DROP, counted);
  missing = scoreboard.get(scoreboard.lost_to, 0) + scoreboard.outstanding_of(-1, 0);
  check_count("node 0", "OVERFLOW_DROP against the packets missing at its egress", counted,
              missing);
  $display("node 0: OVERFLOW_DROP %0d, %0d packets missing at its egress", counted, missing);
  for (int i = 1; i < N; i++) begin
    check_count($sformatf("node %0d", i), "packets missing at its egress", scoreboard.get(
                scoreboard.lost_to, i) + scoreboard.outstanding_of(-1, i), 0);
  end

  // A clean account from here
  new_account();
  scoreboard.allow_loss = 0;
  lossy = 0;
  resume_exact();
  traffic_for(traffic_cycles / 4);
endtask
