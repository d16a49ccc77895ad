// Fetch engine of the BvN selector. It keeps every stratum's visit queue topped up from the table
// RAM with at most one read every other cycle, always for the stratum with the fewest visits queued
// or on their way (the higher stratum on a tie), and works out each visit's second use from the
// returned weight and the visit's round. A restart reloads every stratum's fetch position from the
// plan and drops the reads in flight.
module lbs_bvn_sel_fetch
  import lbs_pkg::*;
#(
    parameter int unsigned DEPTH = LBS_BVN_PRIME,
    localparam int unsigned STRATA = LBS_BVN_STRATA,
    localparam int unsigned STRATUM_W = $clog2(STRATA),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // New fetches only while the run is good
    input logic enable,

    // A restart step drops the reads in flight, and the next cycle reloads the fetch positions
    // from the bank's plan
    input logic                       restart,
    input logic                       reload,
    input logic                       reload_bank,
    input logic [ LBS_TBL_ADDR_W-1:0] reload_start      [STRATA],
    input logic [  LBS_BVN_CNT_W-1:0] reload_count      [STRATA],
    input logic [ LBS_TBL_ADDR_W-1:0] reload_fetch_ptr  [STRATA],
    input logic [LBS_BVN_ROUND_W-1:0] reload_fetch_round[STRATA],

    // A visit leaves its queue
    input logic [STRATA-1:0] pop,

    // Table RAM read port
    output logic                      rd_req,
    output logic [  LBS_TBL_ADDR_W:0] rd_addr,
    input  logic                      rd_gnt,
    input  logic                      rd_valid,
    input  logic [LBS_TBL_WORD_W-1:0] rd_data,
    input  logic                      rd_sec,
    input  logic                      rd_ded,

    // Fetched visit into its stratum's queue
    output logic                                push,
    output logic           [     STRATUM_W-1:0] push_stratum,
    output logic           [LBS_TBL_ADDR_W-1:0] push_offset,
    output lbs_bvn_visit_t                      push_visit,
    output logic                                push_bad,

    output logic sec,
    output logic denied
);

  localparam int unsigned ROUND_W = LBS_BVN_ROUND_W;
  localparam int unsigned LOW_W = ROUND_W / 2;
  localparam int unsigned HIGH_W = ROUND_W - LOW_W;
  localparam int unsigned THRESHOLD_W = LBS_BVN_WCODE_W + 2;
  localparam logic [LEVEL_W-1:0] Full = LEVEL_W'(DEPTH);

  // Per-stratum fetch position. The level counts the visits queued and those on their way.
  logic                      active_q       [STRATA];
  logic [       LEVEL_W-1:0] level_q        [STRATA];
  logic [LBS_TBL_ADDR_W-1:0] start_q        [STRATA];
  logic [ LBS_BVN_CNT_W-1:0] count_q        [STRATA];
  logic [LBS_TBL_ADDR_W-1:0] ptr_q          [STRATA];
  logic [LBS_TBL_ADDR_W-1:0] addr_q         [STRATA];
  logic [       ROUND_W-1:0] round_q        [STRATA];
  logic                      bank_q;

  // Stratum to fetch for: the lowest level below full, ties to the higher stratum
  logic [        STRATA-1:0] want;
  logic [        STRATA-1:0] choose;
  logic                      choose_any;
  logic [     STRATUM_W-1:0] choose_stratum;
  logic [LBS_TBL_ADDR_W-1:0] choose_addr;
  logic [LBS_TBL_ADDR_W-1:0] choose_offset;
  logic [       ROUND_W-1:0] choose_round;

  // Request held until granted
  logic                      req_q;
  logic [     STRATUM_W-1:0] req_stratum_q;
  logic [LBS_TBL_ADDR_W-1:0] req_entry_q;
  logic [LBS_TBL_ADDR_W-1:0] req_offset_q;
  logic [       ROUND_W-1:0] req_round_q;
  logic                      granted;

  always_comb begin
    for (int s = 0; s < STRATA; s++) begin
      want[s] = enable && !req_q && active_q[s] && (level_q[s] < Full);
    end

    for (int s = 0; s < STRATA; s++) begin
      choose[s] = want[s];
      for (int t = 0; t < STRATA; t++) begin
        if (t < s && want[t] && (level_q[t] < level_q[s])) choose[s] = 1'b0;
        if (t > s && want[t] && (level_q[t] <= level_q[s])) choose[s] = 1'b0;
      end
    end

    choose_any     = |choose;
    choose_stratum = '0;
    choose_addr    = '0;
    choose_offset  = '0;
    choose_round   = '0;
    for (int s = 0; s < STRATA; s++) begin
      if (choose[s]) begin
        choose_stratum = choose_stratum | STRATUM_W'(s);
        choose_addr    = choose_addr | addr_q[s];
        choose_offset  = choose_offset | ptr_q[s];
        choose_round   = choose_round | round_q[s];
      end
    end
  end

  assign granted = req_q && rd_gnt;
  assign rd_req  = req_q;
  assign rd_addr = {bank_q, req_entry_q};
  assign denied  = req_q && !rd_gnt;

  // Levels. The reload finds every queue full of the plan's prime visits, less the one that the
  // restart step's own use may take in that cycle. Choices made before the reload are dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STRATA; s++) begin
        level_q[s] <= '0;
      end
    end else if (reload) begin
      for (int s = 0; s < STRATA; s++) begin
        level_q[s] <= Full - LEVEL_W'(pop[s]);
      end
    end else begin
      for (int s = 0; s < STRATA; s++) begin
        if (choose[s] && !pop[s]) begin
          level_q[s] <= level_q[s] + 1'b1;
        end else if (!choose[s] && pop[s]) begin
          level_q[s] <= level_q[s] - 1'b1;
        end
      end
    end
  end

  // Fetch positions. Round s counts modulo 2^s.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= 1'b0;
      for (int s = 0; s < STRATA; s++) begin
        active_q[s] <= 1'b0;
        start_q[s]  <= '0;
        count_q[s]  <= '0;
        ptr_q[s]    <= '0;
        addr_q[s]   <= '0;
        round_q[s]  <= '0;
      end
    end else if (reload) begin
      bank_q <= reload_bank;
      for (int s = 0; s < STRATA; s++) begin
        active_q[s] <= reload_count[s] != '0;
        start_q[s]  <= reload_start[s];
        count_q[s]  <= reload_count[s];
        ptr_q[s]    <= reload_fetch_ptr[s];
        addr_q[s]   <= reload_start[s] + reload_fetch_ptr[s];
        round_q[s]  <= reload_fetch_round[s];
      end
    end else begin
      for (int s = 0; s < STRATA; s++) begin
        if (choose[s]) begin
          if (LBS_BVN_CNT_W'(ptr_q[s]) + 1'b1 == count_q[s]) begin
            ptr_q[s]   <= '0;
            addr_q[s]  <= start_q[s];
            round_q[s] <= (round_q[s] + 1'b1) & ROUND_W'((32'd1 << s) - 1);
          end else begin
            ptr_q[s]  <= ptr_q[s] + 1'b1;
            addr_q[s] <= addr_q[s] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= 1'b0;
    end else if (restart || reload || !enable) begin
      req_q <= 1'b0;
    end else if (choose_any) begin
      req_q <= 1'b1;
    end else if (granted) begin
      req_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_stratum_q <= '0;
      req_entry_q   <= '0;
      req_offset_q  <= '0;
      req_round_q   <= '0;
    end else if (choose_any) begin
      req_stratum_q <= choose_stratum;
      req_entry_q   <= choose_addr;
      req_offset_q  <= choose_offset;
      req_round_q   <= choose_round;
    end
  end

  // Read pipeline: issued, read and returned. The data comes LBS_TBL_RD_LAT cycles after the
  // grant, in the last issued stage.
  logic [LBS_TBL_RD_LAT-1:0] issue_live_q;
  logic [     STRATUM_W-1:0] issue_stratum_q[LBS_TBL_RD_LAT];
  logic [LBS_TBL_ADDR_W-1:0] issue_offset_q [LBS_TBL_RD_LAT];
  logic [       ROUND_W-1:0] issue_round_q  [LBS_TBL_RD_LAT];
  logic                      data_live;

  assign data_live = issue_live_q[LBS_TBL_RD_LAT-1] && rd_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_live_q <= '0;
      for (int i = 0; i < LBS_TBL_RD_LAT; i++) begin
        issue_stratum_q[i] <= '0;
        issue_offset_q[i]  <= '0;
        issue_round_q[i]   <= '0;
      end
    end else begin
      issue_live_q       <= restart ? '0 : {issue_live_q[LBS_TBL_RD_LAT-2:0], granted};
      issue_stratum_q[0] <= req_stratum_q;
      issue_offset_q[0]  <= req_offset_q;
      issue_round_q[0]   <= req_round_q;
      for (int i = 1; i < LBS_TBL_RD_LAT; i++) begin
        issue_stratum_q[i] <= issue_stratum_q[i-1];
        issue_offset_q[i]  <= issue_offset_q[i-1];
        issue_round_q[i]   <= issue_round_q[i-1];
      end
    end
  end

  // Returned word, registered before any arithmetic because the corrected data comes late

  // The permutation number only feeds the signature
  /* verilator lint_off UNUSEDSIGNAL */
  lbs_bvn_entry_t                       word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 word_live_q;
  logic           [      STRATUM_W-1:0] word_stratum_q;
  logic           [ LBS_TBL_ADDR_W-1:0] word_offset_q;
  logic           [        ROUND_W-1:0] word_round_q;
  logic                                 word_valid_q;
  logic           [     LBS_NODE_W-1:0] word_out_q;
  logic           [LBS_BVN_WCODE_W-1:0] word_wcode_q;
  logic                                 word_ded_q;
  logic                                 sec_q;

  assign word = lbs_bvn_entry_t'(rd_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_live_q    <= 1'b0;
      word_stratum_q <= '0;
      word_offset_q  <= '0;
      word_round_q   <= '0;
      word_valid_q   <= 1'b0;
      word_out_q     <= '0;
      word_wcode_q   <= '0;
      word_ded_q     <= 1'b0;
      sec_q          <= 1'b0;
    end else begin
      word_live_q <= data_live && !restart;
      sec_q       <= data_live && !restart && rd_sec;
      if (data_live) begin
        word_stratum_q <= issue_stratum_q[LBS_TBL_RD_LAT-1];
        word_offset_q  <= issue_offset_q[LBS_TBL_RD_LAT-1];
        word_round_q   <= issue_round_q[LBS_TBL_RD_LAT-1];
        word_valid_q   <= word.valid;
        word_out_q     <= word.out;
        word_wcode_q   <= word.wcode;
        word_ded_q     <= rd_ded;
      end
    end
  end

  assign sec = sec_q;

  // Second use, first half. With w = wcode + 1 in stratum s and e = w - 2^s, the test
  // ((r*e) mod 2^s) + e >= 2^s is the same as ((r*w) mod 2^s) >= 2^(s+1) - w, and r*w = r*wcode + r.
  // We take the low half of r*wcode in two products and the threshold here, and add up next cycle.
  logic        [    ROUND_W-1:0] round_low;
  logic        [     HIGH_W-1:0] round_high;
  logic        [    ROUND_W-1:0] wcode_low;
  logic signed [THRESHOLD_W-1:0] threshold;

  always_comb begin
    round_low  = ROUND_W'(word_round_q[LOW_W-1:0]);
    round_high = word_round_q[ROUND_W-1:LOW_W];
    wcode_low  = word_wcode_q[ROUND_W-1:0];
    threshold  = $signed((THRESHOLD_W'(2) << word_stratum_q) - 1'b1);
    threshold  = threshold - $signed(THRESHOLD_W'(word_wcode_q));
  end

  logic                             product_live_q;
  logic        [     STRATUM_W-1:0] product_stratum_q;
  logic        [LBS_TBL_ADDR_W-1:0] product_offset_q;
  logic                             product_valid_q;
  logic        [    LBS_NODE_W-1:0] product_out_q;
  logic                             product_bad_q;
  logic        [       ROUND_W-1:0] product_low_q;
  logic        [        HIGH_W-1:0] product_high_q;
  logic signed [   THRESHOLD_W-1:0] product_threshold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_live_q      <= 1'b0;
      product_stratum_q   <= '0;
      product_offset_q    <= '0;
      product_valid_q     <= 1'b0;
      product_out_q       <= '0;
      product_bad_q       <= 1'b0;
      product_low_q       <= '0;
      product_high_q      <= '0;
      product_threshold_q <= '0;
    end else begin
      product_live_q <= word_live_q && !restart;
      if (word_live_q) begin
        product_stratum_q   <= word_stratum_q;
        product_offset_q    <= word_offset_q;
        product_valid_q     <= word_valid_q;
        product_out_q       <= word_out_q;
        product_bad_q       <= word_ded_q;
        product_low_q       <= round_low * wcode_low + word_round_q;
        product_high_q      <= round_high * wcode_low[HIGH_W-1:0];
        product_threshold_q <= threshold;
      end
    end
  end

  // Second use, second half: the product modulo 2^s against the threshold. A push in the cycle of
  // a restart step is left to the queue, whose load overrides it.
  logic [ROUND_W-1:0] product;
  logic [ROUND_W-1:0] product_mod;

  always_comb begin
    product = product_low_q + {product_high_q, LOW_W'(0)};
    product_mod = product & ROUND_W'((32'd1 << product_stratum_q) - 1);

    push = product_live_q;
    push_stratum = product_stratum_q;
    push_offset = product_offset_q;
    push_visit = '{
        valid: product_valid_q,
        out: product_out_q,
        extra: $signed(THRESHOLD_W'(product_mod)) >= product_threshold_q
    };
    push_bad = product_bad_q;
  end

`ifndef SYNTHESIS
  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req && rd_gnt |=> !rd_req);
  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) issue_live_q[LBS_TBL_RD_LAT-1] |-> rd_valid);
  a_retry_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req && !rd_gnt && !restart && !reload && enable |=> rd_req && $stable(
      rd_addr
  ));
  a_choose_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(choose));
  for (genvar s = 0; s < STRATA; s++) begin : gen_level_checks
    a_level_range :
    assert property (@(posedge clk) disable iff (!rst_n) level_q[s] <= Full);
    a_pop_level :
    assert property (@(posedge clk) disable iff (!rst_n) pop[s] && !reload |-> level_q[s] != '0);
  end
`endif

endmodule
