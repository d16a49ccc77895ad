// Table-window writes that complete as a register reset begins

localparam int unsigned EDGE_BVN_FRAME = 64;

// Cycle, counted from the first cycle with preset_n low, in which the edge write's access ends
int unsigned edge_end = 2;

// preset_n low from a few cycles on, with a write of data to addr around its fall; returns
// once the isolation has lifted
task automatic edge_write(logic [15:0] addr, logic [31:0] data, int unsigned hold);
  longint fall_at;
  longint setup_at;
  fall_at  = cyc() + 8;
  setup_at = fall_at + edge_end - 2;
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
  wait_until(setup_at - 1);
  reg_write(addr, data);
  wait_until(fall_at + hold + LIFT_MAX + 1);
  $display("preset_n low in cycles %0d to %0d; write of %h to %h from cycle %0d to %0d", reg_fall,
           reg_rise - 1, data, addr, apb_setup_cycle, apb_done_cycle);

  // Up to c + 2 the port still completes transfers. From c + 3 the access may have to wait
  // for the lift, since the specification allows isolation from that cycle.
  if (apb_setup_cycle != setup_at) begin
    fail("tb", $sformatf("edge write set up in cycle %0d, not %0d", apb_setup_cycle, setup_at));
  end else if (edge_end <= 2 && apb_done_cycle != fall_at + edge_end) begin
    fail("edge_write", $sformatf(
         "write with its setup in cycle %0d ended in cycle %0d, preset_n first low in %0d",
         apb_setup_cycle,
         apb_done_cycle,
         fall_at
         ));
  end else if (edge_end == 3 && apb_done_cycle != fall_at + 3 &&
                 (apb_done_cycle < reg_rise + LIFT_MIN ||
                  apb_done_cycle > reg_rise + LIFT_MAX + FIRST_READY_SLACK)) begin
    fail("edge_write", $sformatf(
         "write ending in cycle %0d neither before isolation nor at the lift", apb_done_cycle));
  end
endtask

// Bank 1 as the register reset leaves it, and no table ready
task automatic edge_reset_values();
  logic [31:0] mask;
  mask = (32'h3 << LBS_TABLE_STATUS_READY_LSB) | (32'h3 << LBS_TABLE_STATUS_CHECKING_LSB);
  exp_table_ready = '{0, 0};
  bvn_mode = '{0, 0};
  reg_check(LBS_REG_TABLE_STATUS, 32'h0, mask);
  reg_check(LBS_REG_TABLE_CAUSE, 32'h0);
  reg_check(LBS_REG_TABLE1_CFG, 32'h0);
  reg_check(LBS_REG_TABLE1_BVN, 32'h0);
  reg_check(LBS_REG_TABLE1_EXCL, 32'h0);
  reg_check(LBS_REG_TABLE1_SIG, 32'h0);
endtask

// One-cell packets of class 0 to the node itself, with no gap. The queue stays at its
// threshold, so the drain at the end is short.
task automatic edge_backlog();
  traffic_classes = 0;
  traffic_fixed_class = 0;
  backlog(LBS_PAYLOAD_BYTES, LBS_PAYLOAD_BYTES);
  wait_cycles(32);
endtask

// BvN bank 1, idle and checked, has one entry's identifier rewritten at the edge. After the
// lift the bank is configured and checked again and must give the signature of the new word.
// The word is one that the selector picks at an own match slot, and its output changes too,
// so the node's service in the bank's epoch shows which word the table holds.
task automatic table_edge_bvn(int unsigned hold);
  int unsigned epoch;
  int unsigned x;
  int unsigned new_id;
  int picks[$];
  int candidates[$];
  logic [31:0] excluded;
  logic [31:0] old_word;
  logic [31:0] new_word;
  logic [31:0] old_sig;
  logic [31:0] sig;
  longint first_slot;
  bit own;
  bvn_examples();

  // The idle bank
  epoch = (cold_epoch + 1 + rng.below(15)) % 16;
  excluded = 32'h0;
  if (rng.percent(50)) excluded = 32'h1 << ((node_id + 1 + rng.below(N - 1)) % N);
  bvn_load(1, rng.range(4, 11), EDGE_BVN_FRAME, excluded, epoch);
  reg_write(LBS_REG_TABLE1_CFG, bvn_cfg_word(1));
  bvn_judge("bank 1 before the register reset", 1, 0, bvn_sig_of[1]);
  old_sig = bvn_sig_of[1];

  // The new word
  bvn_picks(bvn_weight_of[1], excluded, EDGE_BVN_FRAME, picks);
  foreach (picks[p]) begin
    if (picks[p] >= 0 && self_position(p) && !(picks[p] inside {candidates})) begin
      candidates.push_back(picks[p]);
    end
  end
  x = candidates[rng.below(candidates.size())];
  old_word = bvn_word_of[1][x];
  own = old_word[LBS_TABLE_BVN_VALID_LSB] && old_word[LBS_TABLE_BVN_OUT_LSB+:5] == node_id;
  new_id = (32'(old_word[LBS_TABLE_BVN_ID_LSB+:10]) + 1 + rng.below(1023)) % 1024;
  new_word = (32'(new_id) << LBS_TABLE_BVN_ID_LSB) | 32'(old_word[15:0]);
  if (own) begin
    new_word |= 32'((node_id + 1 + rng.below(N - 1)) % N) << LBS_TABLE_BVN_OUT_LSB;
    if (rng.percent(50)) new_word |= 32'h1 << LBS_TABLE_BVN_VALID_LSB;
  end else begin
    new_word |= (32'h1 << LBS_TABLE_BVN_VALID_LSB) | (32'(node_id) << LBS_TABLE_BVN_OUT_LSB);
  end
  bvn_word_of[1][x] = new_word;
  bvn_expect(1);
  $display("bank 1: %0d entries, X %h, epoch %0d; word %0d from %h to %h, signature %h to %h",
           bvn_word_of[1].size(), excluded, epoch, x, old_word, new_word, old_sig, bvn_sig_of[1]);
  if (bvn_sig_of[1] == old_sig) fail("tb", "the new word leaves the signature as it was");

  edge_write(LBS_TABLE1_BASE + 16'(4 * x), new_word, hold);
  edge_reset_values();
  reg_check(LBS_TABLE1_BASE + 16'(4 * x), 32'h0);

  // Checked afresh
  reg_write(LBS_REG_TABLE1_BVN, EDGE_BVN_FRAME);
  reg_write(LBS_REG_TABLE1_EXCL, excluded);
  reg_write(LBS_REG_TABLE1_CFG, bvn_cfg_word(1));
  bvn_judge("bank 1 after the register reset", 1, 0, bvn_sig_of[1]);
  reg_read(LBS_REG_TABLE1_SIG, sig);
  if (sig == old_sig) $display("TABLE1_SIG %h is the signature of the table before the write", sig);
  bvn_mode[1] = 1;

  // In service on the bank
  configure();
  reg_write(LBS_REG_COLD_FRAME, (epoch << LBS_COLD_FRAME_EPOCH_LSB) | EDGE_BVN_FRAME);
  exp_cold_len   = EDGE_BVN_FRAME;
  exp_cold_epoch = epoch;
  cold_start(0);
  wait_input_enable();
  wait_cycles(2 * EDGE_BVN_FRAME);
  sig_expect = bvn_sig_of[1];
  sig_check_from = cyc();
  sig_check_to = FOREVER;
  edge_backlog();
  first_slot = slot_of(cyc()) + 2;
  wait_cycles(2 * 3 * EDGE_BVN_FRAME);
  sig_check_to = cyc();
  void'(check_bvn_served(
      "bank 1 after the register reset", 1, tl_epoch_slot, first_slot, 0, cyc() - 2
  ));
  drain(1000, 20000);
endtask

// Frame bank 1, idle, has the word of one own position rewritten at the edge, so that the
// position gains or loses its entry. After the lift the bank is made ready in the epoch in
// force and serves a backlog, which must follow the new word.
task automatic table_edge_frame(int unsigned hold);
  int unsigned epoch;
  int unsigned x;
  int unsigned expected;
  int unsigned other;
  longint from;
  logic [31:0] old_word;
  logic [31:0] new_word;
  bit serve;

  // The idle bank
  epoch = (cold_epoch + 1 + rng.below(15)) % 16;
  load_table(1, frame_len, epoch, rng.percent(50));
  x = (N - node_id) % N + N * rng.below(frame_len / N);
  serve = rng.percent(50);
  void'($value$plusargs("edge_serve=%d", serve));
  other = (node_id + 1 + rng.below(N - 1)) % N;
  if (serve) begin
    old_word = rng.percent(50) ? 32'(rng.below(N)) : (32'h1 << LBS_TABLE_VALID_LSB) | other;
    new_word = (32'h1 << LBS_TABLE_VALID_LSB) | node_id;
  end else begin
    old_word = (32'h1 << LBS_TABLE_VALID_LSB) | node_id;
    new_word = rng.percent(50) ? 32'(node_id) : (32'h1 << LBS_TABLE_VALID_LSB) | other;
  end
  reg_write(LBS_TABLE1_BASE + 16'(4 * x), old_word);
  $display("bank 1: frame table of epoch %0d, word %0d from %h to %h", epoch, x, old_word,
           new_word);

  edge_write(LBS_TABLE1_BASE + 16'(4 * x), new_word, hold);
  edge_reset_values();

  // Ready in the epoch of the cold start
  configure();
  reg_write(LBS_REG_TABLE1_CFG, (32'h1 << LBS_TABLE0_CFG_READY_LSB) | cold_epoch);
  cold_start(0);
  wait_input_enable();
  expected = self_entries(1, frame_len);
  edge_backlog();
  from = slot_of(cyc()) + 2;
  while (slot_of(cyc()) < from + 4 * frame_len + L_SLOTS + N) @(posedge clk);
  check_service(cold_epoch, expected, from, from + 4 * frame_len, frame_len, tl_epoch_slot);
  drain(1000, 20000);
endtask

task automatic test_preg_table_edge();
  string kind;
  int unsigned hold;
  kind = "bvn";
  void'($value$plusargs("edge_kind=%s", kind));
  void'($value$plusargs("edge_end=%d", edge_end));
  if (edge_end > 3) $fatal(1, "+edge_end=%0d: the access must start before isolation", edge_end);
  bring_up(8);
  full_from = cyc() + 2;
  hold = rng.range(hold_min, hold_max);
  case (kind)
    "bvn":   table_edge_bvn(hold);
    "frame": table_edge_frame(hold);
    default: $fatal(1, "unknown +edge_kind=%s", kind);
  endcase
endtask
