// The check of a BvN table bank that software has marked ready. One engine reads the bank's
// entries in order through the shared table read port and runs each word through a short pipeline
// that finds its stratum, keeps the weight sum, the order, the stratum runs and their first
// visits, and folds the word into the signature. At the end it tests the frame length with a
// sequential multiply and either hands the bank's plan over and marks it ready, or refuses it with
// a cause. The two banks are checked one after the other, taking turns when both wait.
module lbs_bvn_check
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter type plan_t = lbs_bvn_plan_t,
    parameter type ev_t = lbs_bvn_ev_t
) (
    input logic clk,
    // Power-on reset, for the results, and the register block's isolation, which holds them
    input logic por_n,
    input logic preset_n,
    input logic iso,

    // The epoch field is not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input lbs_tbl_cfg_t tbl_cfg[2],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] check_start,
    input logic [1:0] bank_clear,

    // Table read port
    output logic                      rd_req,
    output logic [  LBS_TBL_ADDR_W:0] rd_addr,
    input  logic                      rd_gnt,
    input  logic                      rd_valid,
    input  logic [LBS_TBL_WORD_W-1:0] rd_data,
    input  logic                      rd_sec,
    input  logic                      rd_ded,

    output logic           [1:0] bank_ready,
    output logic           [1:0] bank_checking,
    output lbs_bvn_cause_e       cause        [2],
    output plan_t                plan         [2],
    output ev_t                  ev
);

  localparam int unsigned N = CFG.nodes;
  localparam int unsigned NODE_BITS = node_bits(CFG);
  localparam int unsigned MAX_ENTRIES = CFG.bvn_entries;
  localparam int unsigned STRATA = LBS_BVN_STRATA;
  localparam int unsigned PRIME = LBS_BVN_PRIME;
  localparam int unsigned STRATUM_W = $clog2(STRATA);
  localparam int unsigned INDEX_W = LBS_TBL_ADDR_W;
  localparam int unsigned COUNT_W = LBS_BVN_CNT_W;
  localparam int unsigned USES_W = LBS_BVN_USES_W;
  localparam int unsigned WEIGHT_W = LBS_BVN_WCODE_W + 1;
  localparam int unsigned FRAC_W = LBS_BVN_WCODE_W;
  localparam int unsigned SUM_W = WEIGHT_W + INDEX_W;
  localparam int unsigned SCALED_W = SUM_W + $clog2(LBS_MAX_NODES);
  localparam int unsigned FACTOR_W = $clog2(LBS_MAX_NODES) + 1;
  localparam int unsigned PRODUCT_W = LBS_FLEN_W + FACTOR_W;
  localparam int unsigned STEP_W = $clog2(FACTOR_W + 1);
  localparam int unsigned RD_LAT = LBS_TBL_RD_LAT;
  localparam int unsigned SIG_W = LBS_BVN_SIG_W;
  localparam logic [LBS_MAX_NODES-1:0] NODE_MASK = LBS_MAX_NODES'((64'd1 << N) - 64'd1);
  localparam logic [SIG_W-1:0] CRC_POLYNOMIAL = 32'h04c1_1db7;
  localparam logic [SIG_W-1:0] CRC_START = 32'hffff_ffff;
  localparam logic [SIG_W-1:0] CRC_FINAL_XOR = 32'hffff_ffff;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_SETUP  = 3'd1,
    ST_READ   = 3'd2,
    ST_FINISH = 3'd3,
    ST_DONE   = 3'd4
  } check_state_e;

  // First entries of a stratum as they stream past, with the extra bit of rounds 0 to 3
  typedef struct packed {
    logic                  valid;
    logic [LBS_NODE_W-1:0] out;
    logic [PRIME-1:0]      extra;
  } seen_entry_t;

  typedef struct packed {
    logic [INDEX_W-1:0] start;
    logic [COUNT_W-1:0] count;
    logic [USES_W-1:0]  uses;
  } run_t;

  // The signature's CRC takes the word's bytes least significant first, each byte most
  // significant bit first, with the polynomial of the cell CRC (lbs_crc32).
  function automatic logic [SIG_W-1:0] crc_word(logic [SIG_W-1:0] crc_in, logic [31:0] word);
    logic [SIG_W-1:0] crc;
    logic [31:0] stream;
    crc = crc_in;
    stream = {word[7:0], word[15:8], word[23:16], word[31:24]};
    for (int i = 31; i >= 0; i--) begin
      crc = {crc[SIG_W-2:0], 1'b0} ^ ((crc[SIG_W-1] ^ stream[i]) ? CRC_POLYNOMIAL : '0);
    end
    return crc;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Bank requests
  // ---------------------------------------------------------------------------------------------

  check_state_e state_q;
  logic bank_q;
  logic last_bank_q;
  logic [1:0] pending_q;
  logic [1:0] bvn_ready;
  logic [1:0] drop;
  logic [1:0] active;
  logic [1:0] restart;
  logic [1:0] clear;
  logic [1:0] eligible;
  logic abort;
  logic start_engine;
  logic pick;
  logic finish_now;

  // A check needs software's READY with BvN mode. The start pulse may come a cycle before the
  // configuration shows them, so a bank is dropped only outside its start cycle. A write to the
  // bank also drops its check, and software must write READY again to start a new one.
  for (genvar b = 0; b < 2; b++) begin : gen_request
    assign bvn_ready[b] = tbl_cfg[b].ready && tbl_cfg[b].mode == LBS_TBL_BVN;
    assign drop[b] = !check_start[b] && (!bvn_ready[b] || bank_clear[b]);
    assign active[b] = state_q != ST_IDLE && bank_q == 1'(b);
    assign restart[b] = !drop[b] && check_start[b];
    assign clear[b] = check_start[b] || bank_clear[b] || drop[b];
    assign eligible[b] = pending_q[b] && !restart[b] && !drop[b];
  end

  assign abort = active[bank_q] && (restart[bank_q] || drop[bank_q]);
  assign start_engine = state_q == ST_IDLE && |eligible;
  assign pick = eligible[!last_bank_q] ? !last_bank_q : last_bank_q;
  assign finish_now = state_q == ST_DONE && !abort;
  assign bank_checking = pending_q | active;

  always_ff @(posedge clk or negedge preset_n) begin
    if (!preset_n) begin
      pending_q   <= '0;
      last_bank_q <= 1'b1;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (restart[b]) pending_q[b] <= 1'b1;
        else if (drop[b] || (start_engine && pick == 1'(b))) pending_q[b] <= 1'b0;
      end
      if (start_engine) last_bank_q <= pick;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Engine control
  // ---------------------------------------------------------------------------------------------

  logic [COUNT_W-1:0] entries_q;
  logic [INDEX_W-1:0] last_index_q;
  logic [LBS_FLEN_W-1:0] frame_q;
  logic [LBS_MAX_NODES-1:0] excluded_q;
  logic count_bad_q;
  logic [FACTOR_W-1:0] factor_q;
  logic req_q;
  logic [INDEX_W-1:0] issue_q;
  logic [RD_LAT-1:0] due_q;
  logic [INDEX_W-1:0] seen_q;
  logic [STEP_W-1:0] step_q;
  logic last_entry;
  logic pick_count_bad;
  logic [COUNT_W-1:0] pick_entries;

  assign pick_entries = tbl_cfg[pick].entries;
  assign pick_count_bad = pick_entries == '0 || pick_entries > COUNT_W'(MAX_ENTRIES);

  assign rd_req = req_q;
  assign rd_addr = {bank_q, issue_q};

  always_ff @(posedge clk or negedge preset_n) begin
    if (!preset_n) begin
      state_q <= ST_IDLE;
      bank_q  <= 1'b0;
      req_q   <= 1'b0;
      issue_q <= '0;
      due_q   <= '0;
      step_q  <= '0;
    end else if (abort) begin
      state_q <= ST_IDLE;
      req_q   <= 1'b0;
      due_q   <= '0;
    end else begin
      due_q <= RD_LAT'({due_q, rd_req && rd_gnt});
      unique case (state_q)
        ST_IDLE: begin
          if (start_engine) begin
            state_q <= ST_SETUP;
            bank_q  <= pick;
          end
        end
        ST_SETUP: begin
          state_q <= ST_READ;
          req_q   <= !count_bad_q;
          issue_q <= '0;
        end
        ST_READ: begin
          if (rd_req && rd_gnt) begin
            issue_q <= issue_q + 1'b1;
            if (issue_q == last_index_q) req_q <= 1'b0;
          end
          if (count_bad_q || last_entry) begin
            state_q <= ST_FINISH;
            step_q  <= '0;
          end
        end
        ST_FINISH: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(FACTOR_W)) state_q <= ST_DONE;
        end
        ST_DONE: state_q <= ST_IDLE;
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Configuration of the bank under check, held from its start. A write to it restarts the check.
  always_ff @(posedge clk) begin
    if (start_engine) begin
      entries_q    <= pick_entries;
      last_index_q <= INDEX_W'(pick_entries - 1'b1);
      frame_q      <= tbl_cfg[pick].bvn_len;
      excluded_q   <= tbl_cfg[pick].excluded & NODE_MASK;
      count_bad_q  <= pick_count_bad;
    end
    factor_q <= FACTOR_W'(N) - FACTOR_W'($countones(excluded_q));
  end

  // ---------------------------------------------------------------------------------------------
  // Entry pipeline
  // ---------------------------------------------------------------------------------------------

  logic                            word_valid_q;
  lbs_bvn_entry_t                  word_q;
  logic                            weight_valid_q;
  logic           [  WEIGHT_W-1:0] weight_q;
  logic                            weight_entry_valid_q;
  logic           [LBS_NODE_W-1:0] weight_out_q;
  logic                            norm_valid_q;
  logic           [  WEIGHT_W-1:0] norm_weight_q;
  logic           [ STRATUM_W-1:0] norm_stratum_q;
  logic           [    FRAC_W-1:0] norm_frac_q;
  logic                            norm_full_q;
  logic                            norm_entry_valid_q;
  logic           [LBS_NODE_W-1:0] norm_out_q;
  logic           [ STRATUM_W-1:0] stratum;
  logic           [    FRAC_W-1:0] frac;
  logic           [    FRAC_W-1:0] shifted;

  always_ff @(posedge clk or negedge preset_n) begin
    if (!preset_n) begin
      word_valid_q   <= 1'b0;
      weight_valid_q <= 1'b0;
      norm_valid_q   <= 1'b0;
    end else if (abort || state_q == ST_IDLE) begin
      word_valid_q   <= 1'b0;
      weight_valid_q <= 1'b0;
      norm_valid_q   <= 1'b0;
    end else begin
      word_valid_q   <= due_q[RD_LAT-1];
      weight_valid_q <= word_valid_q;
      norm_valid_q   <= weight_valid_q;
    end
  end

  // Stratum and weight fraction. We normalize the weight so that its leading one falls off the
  // top: what is left is e / 2^s as a 16-bit fraction, and the leading zeros give the stratum.
  always_comb begin
    shifted = weight_q[FRAC_W-1:0];
    stratum = STRATUM_W'(STRATA - 1);
    if (shifted[15:8] == '0) begin
      shifted = {shifted[7:0], 8'd0};
      stratum = stratum - STRATUM_W'(8);
    end
    if (shifted[15:12] == '0) begin
      shifted = {shifted[11:0], 4'd0};
      stratum = stratum - STRATUM_W'(4);
    end
    if (shifted[15:14] == '0) begin
      shifted = {shifted[13:0], 2'd0};
      stratum = stratum - STRATUM_W'(2);
    end
    if (!shifted[15]) begin
      shifted = {shifted[14:0], 1'b0};
      stratum = stratum - STRATUM_W'(1);
    end
    frac = {shifted[14:0], 1'b0};

    // Weight 65,536 is stratum 15 with e = 2^15
    if (weight_q[WEIGHT_W-1]) begin
      stratum = STRATUM_W'(STRATA - 1);
      frac = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (due_q[RD_LAT-1]) word_q <= rd_data;

    weight_q             <= WEIGHT_W'(word_q.wcode) + 1'b1;
    weight_entry_valid_q <= word_q.valid;
    weight_out_q         <= word_q.out;

    norm_weight_q        <= weight_q;
    norm_stratum_q       <= stratum;
    norm_frac_q          <= frac;
    norm_full_q          <= weight_q[WEIGHT_W-1];
    norm_entry_valid_q   <= weight_entry_valid_q;
    norm_out_q           <= weight_out_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Runs, order and first visits
  // ---------------------------------------------------------------------------------------------

  // Extra use of round r when floor((r+1)e / 2^s) > floor(r e / 2^s), from the fraction. Only
  // the integer part of three times the fraction is needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FRAC_W+1:0] triple;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ PRIME-1:0] extra;

  assign triple = {2'b0, norm_frac_q} + {1'b0, norm_frac_q, 1'b0};

  always_comb begin
    extra[0] = 1'b0;
    extra[1] = norm_frac_q[FRAC_W-1];
    extra[2] = triple[FRAC_W+1:FRAC_W] != {1'b0, norm_frac_q[FRAC_W-1]};
    extra[3] = triple[FRAC_W+1:FRAC_W] != norm_frac_q[FRAC_W-1:FRAC_W-2];
    if (norm_full_q) extra = '1;
  end

  logic [STRATUM_W-1:0] prev_stratum_q;
  run_t run_q;
  run_t run_next;
  logic [SUM_W-1:0] wsum_q;
  logic order_bad_q;
  logic ecc_bad_q;
  run_t [STRATA-1:0] runs_q;
  seen_entry_t [STRATA-1:0][PRIME-1:0] firsts_q;
  logic new_run;
  logic [SIG_W-1:0] crc_q;
  logic feed_word_valid_q;
  logic [31:0] feed_word_q;
  logic feed_valid_q;
  logic [SIG_W-1:0] feed_q;

  // The CRC is linear, so each word's share is computed in a stage of its own and the loop
  // through the running value only shifts it. The words are the entries, then the excluded mask,
  // then the frame length.
  always_ff @(posedge clk or negedge preset_n) begin
    if (!preset_n) begin
      feed_word_valid_q <= 1'b0;
      feed_valid_q      <= 1'b0;
    end else if (abort) begin
      feed_word_valid_q <= 1'b0;
      feed_valid_q      <= 1'b0;
    end else begin
      feed_word_valid_q <= word_valid_q || (state_q == ST_FINISH && step_q < STEP_W'(2));
      feed_valid_q      <= feed_word_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid_q) feed_word_q <= {6'd0, word_q.id, word_q.wcode};
    else if (step_q == '0) feed_word_q <= 32'(excluded_q);
    else feed_word_q <= 32'(frame_q);
    feed_q <= crc_word('0, feed_word_q);
  end

  assign new_run = seen_q == '0 || norm_stratum_q != prev_stratum_q;
  assign last_entry = norm_valid_q && seen_q == last_index_q;

  always_comb begin
    if (new_run) begin
      run_next.start = seen_q;
      run_next.count = COUNT_W'(1);
      run_next.uses  = USES_W'(norm_weight_q);
    end else begin
      run_next.start = run_q.start;
      run_next.count = run_q.count + 1'b1;
      run_next.uses  = run_q.uses + USES_W'(norm_weight_q);
    end
  end

  // The working state is cleared in the setup cycle rather than at the start, which keeps the
  // late start decision off its wide enable.
  always_ff @(posedge clk) begin
    if (state_q == ST_SETUP) begin
      seen_q      <= '0;
      wsum_q      <= '0;
      order_bad_q <= 1'b0;
      ecc_bad_q   <= 1'b0;
      runs_q      <= '0;
      crc_q       <= CRC_START;
    end else begin
      if (due_q[RD_LAT-1] && rd_ded) ecc_bad_q <= 1'b1;

      if (feed_valid_q) crc_q <= crc_word(crc_q, '0) ^ feed_q;

      if (norm_valid_q) begin
        seen_q <= seen_q + 1'b1;
        wsum_q <= wsum_q + SUM_W'(norm_weight_q);
        if (seen_q != '0 && norm_stratum_q > prev_stratum_q) order_bad_q <= 1'b1;
        prev_stratum_q <= norm_stratum_q;
        run_q <= run_next;
        runs_q[norm_stratum_q] <= run_next;
        for (int i = 0; i < PRIME; i++) begin
          if (new_run ? i == 0 : 32'(run_q.count) == i) begin
            firsts_q[norm_stratum_q][i] <= '{
                valid: norm_entry_valid_q,
                out: norm_out_q,
                extra: extra
            };
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Frame length
  // ---------------------------------------------------------------------------------------------

  // T_b * (N - d) by shift and add, one multiplier bit per cycle
  logic [PRODUCT_W-1:0] product_q;
  logic [PRODUCT_W-1:0] multiplicand_q;
  logic [FACTOR_W-1:0] multiplier_q;
  logic length_bad;
  logic [SCALED_W-1:0] scaled_sum;

  always_ff @(posedge clk) begin
    if (state_q == ST_READ) begin
      product_q      <= '0;
      multiplicand_q <= PRODUCT_W'(frame_q);
      multiplier_q   <= factor_q;
    end else if (state_q == ST_FINISH) begin
      if (multiplier_q[0]) product_q <= product_q + multiplicand_q;
      multiplicand_q <= multiplicand_q << 1;
      multiplier_q   <= multiplier_q >> 1;
    end
  end

  assign scaled_sum = SCALED_W'(wsum_q) << NODE_BITS;

  // Every node excluded needs no test of its own. The product is then 0, and W is at least 1.
  assign length_bad = frame_q == '0 || frame_q > LBS_FLEN_W'(LBS_BVN_MAX_FRAME) ||
      (frame_q & LBS_FLEN_W'(N - 1)) != '0 || scaled_sum != SCALED_W'(product_q);

  // ---------------------------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------------------------

  lbs_bvn_cause_e result;
  lbs_bvn_cause_e result_q;
  plan_t found;

  always_comb begin
    // An uncorrectable word makes the sum and order meaningless, so it ranks above them
    if (count_bad_q) result = LBS_BVN_COUNT;
    else if (ecc_bad_q) result = LBS_BVN_ECC;
    else if (length_bad) result = LBS_BVN_LENGTH;
    else if (order_bad_q) result = LBS_BVN_ORDER;
    else result = LBS_BVN_OK;
  end

  // The cause is registered in the last step, after the product is complete
  always_ff @(posedge clk) begin
    if (state_q == ST_FINISH) result_q <= result;
  end

  // Plan of the checked bank. Visit k of a stratum of n entries is entry k mod n in round
  // k div n. For k up to 4 that is a table by n = 1, 2, 3 and 4 or more, except that visit 4 of
  // a stratum of more than four entries is entry 4 in round 0.
  localparam int unsigned SIZES = 4;
  localparam logic [1:0] VISIT_SLOT[SIZES][PRIME+1] = '{
      '{0, 0, 0, 0, 0},
      '{0, 1, 0, 1, 0},
      '{0, 1, 2, 0, 1},
      '{0, 1, 2, 3, 0}
  };
  localparam logic [2:0] VISIT_ROUND[SIZES][PRIME+1] = '{
      '{0, 1, 2, 3, 4},
      '{0, 0, 1, 1, 2},
      '{0, 0, 0, 1, 1},
      '{0, 0, 0, 0, 1}
  };

  logic [STRATA-1:0][1:0] size;

  always_comb begin
    for (int s = 0; s < STRATA; s++) begin
      size[s] = runs_q[s].count >= COUNT_W'(SIZES) ? 2'(SIZES - 1) : 2'(runs_q[s].count - 1'b1);
    end
  end

  always_comb begin
    found = '0;
    found.ok = 1'b1;
    found.tb = frame_q;
    found.wsum = USES_W'(wsum_q);
    found.excluded = excluded_q;
    found.sig = crc_q ^ CRC_FINAL_XOR;
    for (int s = 0; s < STRATA; s++) begin
      found.stratum[s].start = runs_q[s].start;
      found.stratum[s].count = runs_q[s].count;
      found.stratum[s].uses  = runs_q[s].uses;
      if (runs_q[s].count != '0) begin
        for (int k = 0; k < PRIME; k++) begin
          found.prime[s][k].valid = firsts_q[s][VISIT_SLOT[size[s]][k]].valid;
          found.prime[s][k].out = firsts_q[s][VISIT_SLOT[size[s]][k]].out;
          found.prime[s][k].extra =
              firsts_q[s][VISIT_SLOT[size[s]][k]].extra[VISIT_ROUND[size[s]][k][1:0]];
        end

        // Rounds count modulo 2^s in the selector
        if (runs_q[s].count > COUNT_W'(PRIME)) begin
          found.stratum[s].fetch_ptr = INDEX_W'(PRIME);
        end else begin
          found.stratum[s].fetch_ptr = INDEX_W'(VISIT_SLOT[size[s]][PRIME]);
          found.stratum[s].fetch_round =
              LBS_BVN_ROUND_W'(VISIT_ROUND[size[s]][PRIME]) & LBS_BVN_ROUND_W'((32'd1 << s) - 1);
        end
      end
    end
  end

  // The datapath reads the results, and a register reset must reach it as one change at the
  // edge where isolation lifts. So they keep their values while isolated and are reset only at
  // power-on. In the first cycle after the lift the configuration reads its reset value, which
  // drops both banks. Isolation also holds them while power-on reset ends, so its release needs
  // no synchronizer.
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      bank_ready <= '0;
      for (int b = 0; b < 2; b++) begin
        cause[b] <= LBS_BVN_OK;
        plan[b]  <= '0;
      end
    end else if (!iso) begin
      for (int b = 0; b < 2; b++) begin
        if (clear[b]) begin
          bank_ready[b] <= 1'b0;
          cause[b]      <= LBS_BVN_OK;
          plan[b]       <= '0;
        end else if (finish_now && bank_q == 1'(b)) begin
          bank_ready[b] <= result_q == LBS_BVN_OK;
          cause[b]      <= result_q;
          plan[b]       <= result_q == LBS_BVN_OK ? found : '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge preset_n) begin
    if (!preset_n) begin
      ev <= '0;
    end else begin
      ev.check_done <= finish_now;
      ev.refused    <= finish_now && result_q != LBS_BVN_OK;
      ev.sec        <= due_q[RD_LAT-1] && !abort && rd_sec;
      ev.ded        <= due_q[RD_LAT-1] && !abort && rd_ded;
    end
  end

`ifndef SYNTHESIS
  // Read handshake
  a_read_held :
  assert property (@(posedge clk) disable iff (!preset_n)
      rd_req && !rd_gnt && !abort |=> rd_req && $stable(
      rd_addr
  ))
  else $error("table read dropped or moved before its grant");
  a_read_in_table :
  assert property (@(posedge clk) disable iff (!preset_n)
      rd_req |-> !count_bad_q && COUNT_W'(issue_q) < entries_q && state_q == ST_READ)
  else $error("table read outside the entries under check");
  a_read_data :
  assert property (@(posedge clk) disable iff (!preset_n) due_q[RD_LAT-1] |-> rd_valid)
  else $error("no table data for a granted read");
  a_read_known :
  assert property (@(posedge clk) disable iff (!preset_n) due_q[RD_LAT-1] && !abort |-> !$isunknown(
      {rd_data, rd_sec, rd_ded}
  ))
  else $error("table read data unknown");

  // One check per bank, and a result only at the end of one
  a_one_check :
  assert property (@(posedge clk) disable iff (!preset_n) (pending_q & active) == '0)
  else $error("bank both waiting and under check");
  a_entries_in_order :
  assert property (@(posedge clk) disable iff (!preset_n)
      norm_valid_q |-> COUNT_W'(seen_q) < entries_q)
  else $error("more entries checked than the table holds");

  // Bank results
  for (genvar b = 0; b < 2; b++) begin : gen_bank_checks
    a_ready_ok :
    assert property (@(posedge clk) disable iff (!por_n)
        bank_ready[b] |-> cause[b] == LBS_BVN_OK && plan[b].ok)
    else $error("ready bank %0d without an accepted plan", b);
    a_plan_cleared :
    assert property (@(posedge clk) disable iff (!por_n) !bank_ready[b] |-> plan[b] == '0)
    else $error("plan of bank %0d kept while not ready", b);
    a_ready_not_checking :
    assert property (@(posedge clk) disable iff (!preset_n || iso)
        !(bank_ready[b] && bank_checking[b]))
    else $error("bank %0d ready while under check", b);
    a_ready_software :
    assert property (@(posedge clk) disable iff (!preset_n || iso)
        bank_ready[b] && !clear[b] |-> bvn_ready[b])
    else $error("bank %0d ready without software's READY in BvN mode", b);
  end

  // Results through a register reset
  logic reset_seen_q;
  logic [$bits({bank_ready, cause[0], cause[1], plan[0], plan[1]})-1:0] results;

  assign results = {bank_ready, cause[0], cause[1], plan[0], plan[1]};

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) reset_seen_q <= 1'b0;
    else if (!preset_n) reset_seen_q <= 1'b1;
    else if (!iso) reset_seen_q <= 1'b0;
  end

  a_held_isolated :
  assert property (@(posedge clk) disable iff (!por_n) iso |=> $stable(results))
  else $error("check results changed while isolated");
  a_lift_clears :
  assert property (@(posedge clk) disable iff (!por_n) reset_seen_q && !iso |-> clear == 2'b11)
  else $error("register reset not cleared at the lift");

  // A check takes at most H + 64 cycles, plus those its reads wait for a grant
  int unsigned check_cycles;
  int unsigned denied_cycles;

  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE) begin
      check_cycles  <= 0;
      denied_cycles <= 0;
    end else begin
      check_cycles <= check_cycles + 1;
      if (rd_req && !rd_gnt) denied_cycles <= denied_cycles + 1;
    end
  end

  a_check_time :
  assert property (@(posedge clk) disable iff (!preset_n)
      state_q != ST_IDLE |-> check_cycles <= 32'(entries_q) + 64 + denied_cycles)
  else $error("check longer than its bound");
`endif

endmodule
