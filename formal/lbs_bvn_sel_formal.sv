// Proof harness of the BvN selector: a small checked table, its frames, and a second copy started
// later
module lbs_bvn_sel_formal
  import lbs_pkg::*;
  import lbs_formal_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_FORMAL_BVN,
    localparam int unsigned N = CFG.nodes,
    localparam int unsigned NODE_BITS = $clog2(N),
    localparam int unsigned ENTRIES = CFG.bvn_entries
) (
    input logic clk,

    // Table, held constant after the first cycle: weights 1 to 4 as weight - 1
    input logic [ENTRIES-1:0][           1:0] weight_code_in,
    input logic [ENTRIES-1:0]                 entry_valid_in,
    input logic [ENTRIES-1:0][NODE_BITS-1:0]  out_in,
    input logic [ENTRIES-1:0][LBS_BVN_ID_W-1:0] id_in,
    input logic [           2:0]              entries_in,
    input logic [           3:0]              frame_in,
    input logic [         N-1:0]              excluded_in,

    input logic       later_check_in,
    input logic       later_reset_in,
    input logic       later_feed_in
);

  localparam int unsigned COPIES = 2;

  // Reset in the first cycle, free constants from then on
  logic                                  rst_n = 1'b0;
  logic [ENTRIES-1:0][             1:0] weight_code_q;
  logic [ENTRIES-1:0]                    entry_valid_q;
  logic [ENTRIES-1:0][   NODE_BITS-1:0] out_q;
  logic [ENTRIES-1:0][LBS_BVN_ID_W-1:0] id_q;
  logic [           2:0]                 entries_q;
  logic [           3:0]                 frame_q;
  logic [         N-1:0]                 excluded_q;

  always_ff @(posedge clk) begin
    rst_n         <= 1'b1;
    weight_code_q <= weight_code_in;
    entry_valid_q <= entry_valid_in;
    out_q         <= out_in;
    id_q          <= id_in;
    entries_q     <= entries_in;
    frame_q       <= frame_in;
    excluded_q    <= excluded_in;
  end

  always_comb begin
    if (rst_n) begin
      assume (weight_code_in == weight_code_q);
      assume (entry_valid_in == entry_valid_q);
      assume (out_in == out_q);
      assume (id_in == id_q);
      assume (entries_in == entries_q);
      assume (frame_in == frame_q);
      assume (excluded_in == excluded_q);
    end
  end

  // Table words and bank configuration. Bank 1 stays an unready frame bank.
  logic         [LBS_TBL_WORD_W-1:0] words  [ENTRIES];
  lbs_tbl_cfg_t                      tbl_cfg[      2];

  always_comb begin
    for (int h = 0; h < ENTRIES; h++) begin
      words[h] = lbs_bvn_entry_t'{
          id: id_in[h],
          valid: entry_valid_in[h],
          out: LBS_NODE_W'(out_in[h]),
          wcode: LBS_BVN_WCODE_W'(weight_code_in[h])
      };
    end
    tbl_cfg            = '{'0, '0};
    tbl_cfg[0].ready   = 1'b1;
    tbl_cfg[0].mode    = LBS_TBL_BVN;
    tbl_cfg[0].entries = LBS_BVN_CNT_W'(entries_in);
    tbl_cfg[0].bvn_len = LBS_FLEN_W'(frame_in);
    tbl_cfg[0].excluded = LBS_MAX_NODES'(excluded_in);
  end

  // Legal table, by the rules of the check
  logic [         2:0] stratum    [ENTRIES];
  logic [         5:0] weight_sum;
  logic                ordered;
  logic                legal;

  always_comb begin
    weight_sum = '0;
    ordered    = 1'b1;
    for (int h = 0; h < ENTRIES; h++) begin
      stratum[h] = (weight_code_in[h] == 2'd3) ? 3'd2 : (weight_code_in[h] == 2'd0) ? 3'd0 : 3'd1;
      if (h < 32'(entries_in)) begin
        weight_sum = weight_sum + 6'(weight_code_in[h]) + 1'b1;
        if ((h > 0) && (stratum[h] > stratum[h-1])) ordered = 1'b0;
      end
    end
    legal = (entries_in != '0) && (32'(entries_in) <= ENTRIES) && (frame_in != '0) &&
        (frame_in[NODE_BITS-1:0] == '0) && (excluded_in != '1) && ordered &&
        (32'(weight_sum) * N == 32'(frame_in) * (N - $countones(excluded_in)));
  end

  // Steps of the frames, one a slot from the cycle copy A's bank is ready, as the schedule table
  // sends them
  logic                      [COPIES-1:0] bank_ready_of;
  logic                                   started_q = 1'b0;
  logic                                   stepped_q = 1'b0;
  logic                                   step_fire;
  logic                      [LBS_POS_W-1:0] pos_q;
  lbs_bvn_step_t                          step;
  logic                      [NODE_BITS-1:0] step_mid;

  assign step_fire = rst_n && bank_ready_of[0] && !stepped_q;
  assign step_mid = NODE_BITS'(-pos_q[NODE_BITS-1:0]);

  always_comb begin
    step          = '0;
    step.restart  = pos_q == '0;
    step.pos      = pos_q;
    step.excluded = excluded_in[step_mid];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      stepped_q <= 1'b0;
      pos_q     <= '0;
    end else begin
      stepped_q <= step_fire;
      if (step_fire) begin
        started_q <= 1'b1;
        pos_q     <= (LBS_FLEN_W'(pos_q) + 1'b1 == LBS_FLEN_W'(frame_in)) ? '0 : pos_q + 1'b1;
      end
    end
  end

  // Copy A starts its check in the first cycle after reset and takes every step. Copy B starts its
  // check at any time, may be reset at any time and may miss steps, as a node that jumps in time
  // does.
  logic [COPIES-1:0] copy_rst_n;
  logic [COPIES-1:0] check_start_of;
  logic [COPIES-1:0] step_of;
  logic              later_checked_q = 1'b0;
  logic              first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= !rst_n;
    if (!rst_n) later_checked_q <= 1'b0;
    else if (later_check_in) later_checked_q <= 1'b1;
  end

  assign copy_rst_n     = {rst_n && !later_reset_in, rst_n};
  assign check_start_of = {rst_n && later_check_in && !later_checked_q, rst_n && first_q};
  assign step_of        = {step_fire && later_feed_in, step_fire};

  lbs_bvn_pick_t pick_of      [COPIES];
  logic          pick_valid_of[COPIES];

  for (genvar c = 0; c < COPIES; c++) begin : gen_copy
    // Table RAM: every read is granted, as the schedule table does with no frame bank in use, and
    // answers two cycles later
    logic                        rd_req;
    logic [  LBS_TBL_ADDR_W:0]   rd_addr;
    logic                        rd_gnt;
    logic [LBS_TBL_RD_LAT-1:0]   granted_q;
    logic [  LBS_TBL_ADDR_W:0]   addr_q      [LBS_TBL_RD_LAT];
    logic [LBS_TBL_WORD_W-1:0]   rd_data;
    logic [               1:0]   bank_ready;
    logic [               1:0]   bank_checking;
    lbs_bvn_cause_e              cause       [2];
    lbs_bvn_plan_t               plan        [2];
    lbs_bvn_ev_t                 ev;

    assign rd_gnt = 1'b1;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        granted_q <= '0;
      end else begin
        granted_q <= {granted_q[LBS_TBL_RD_LAT-2:0], rd_req && rd_gnt};
      end
      addr_q[0] <= rd_addr;
      for (int i = 1; i < LBS_TBL_RD_LAT; i++) addr_q[i] <= addr_q[i-1];
    end

    always_comb begin
      rd_data = '0;
      for (int h = 0; h < ENTRIES; h++) begin
        if (addr_q[LBS_TBL_RD_LAT-1] == (LBS_TBL_ADDR_W + 1)'(h)) rd_data = words[h];
      end
    end

    lbs_bvn_sel #(
        .CFG(CFG)
    ) u_sel (
        .clk          (clk),
        .rst_n        (copy_rst_n[c]),
        .por_n        (rst_n),
        .preset_n     (rst_n),
        .iso          (!rst_n),
        .tbl_cfg      (tbl_cfg),
        .check_start  ({1'b0, check_start_of[c]}),
        .bank_clear   (2'b00),
        .bank_ready   (bank_ready),
        .bank_checking(bank_checking),
        .cause        (cause),
        .plan         (plan),
        .step_valid   (step_of[c]),
        .step         (step),
        .pick_valid   (pick_valid_of[c]),
        .pick         (pick_of[c]),
        .tbl_rd_req   (rd_req),
        .tbl_rd_addr  (rd_addr),
        .tbl_rd_gnt   (rd_gnt),
        .tbl_rd_valid (granted_q[LBS_TBL_RD_LAT-1]),
        .tbl_rd_data  (rd_data),
        .tbl_rd_sec   (1'b0),
        .tbl_rd_ded   (1'b0),
        .ev           (ev)
    );

    assign bank_ready_of[c] = bank_ready[0];
  end

  // Uses and picks of copy A against the reference
  lbs_bvn_sel_props #(
      .CFG   (CFG),
      .STRATA(3)
  ) u_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .preset_n      (rst_n),
      .tbl_cfg       (tbl_cfg),
      .check_start   ({1'b0, check_start_of[0]}),
      .bank_clear    (2'b00),
      .plan          (gen_copy[0].plan),
      .step_valid    (step_of[0]),
      .step          (step),
      .pick_valid    (pick_valid_of[0]),
      .pick          (pick_of[0]),
      .check_rd_req  (gen_copy[0].u_sel.check_rd_req),
      .check_rd_gnt  (gen_copy[0].u_sel.check_rd_gnt),
      .check_rd_addr (gen_copy[0].u_sel.check_rd_addr),
      .check_rd_valid(gen_copy[0].u_sel.check_rd_valid),
      .fetch_rd_req  (gen_copy[0].u_sel.fetch_rd_req),
      .tbl_rd_gnt    (gen_copy[0].rd_gnt),
      .tbl_rd_valid  (gen_copy[0].granted_q[LBS_TBL_RD_LAT-1]),
      .tbl_rd_data   (gen_copy[0].rd_data),
      .tbl_rd_ded    (1'b0)
  );

  // The check accepts exactly the legal tables
  logic checking_q = 1'b0;
  logic verdict_wrong;

  always_ff @(posedge clk) checking_q <= rst_n && gen_copy[0].bank_checking[0];

  assign verdict_wrong = checking_q && !gen_copy[0].bank_checking[0] &&
      (gen_copy[0].bank_ready[0] != legal);

  a_check_verdict :
  assert property (@(posedge clk) !rst_n || !verdict_wrong);

  // Copy B from its first restart on a ready bank with every step since: the same pick as copy A
  logic                      joined_q = 1'b0;
  logic [LBS_BVN_SEL_LAT-1:0] joined_wait_q = '0;
  logic                      copies_differ;

  always_ff @(posedge clk) begin
    if (!rst_n || later_reset_in) begin
      joined_q      <= 1'b0;
      joined_wait_q <= '0;
    end else begin
      if (step_fire) begin
        if (!later_feed_in) joined_q <= 1'b0;
        else if (step.restart && bank_ready_of[1]) joined_q <= 1'b1;
      end
      joined_wait_q <= {
        joined_wait_q[LBS_BVN_SEL_LAT-2:0],
        step_fire && later_feed_in && (joined_q || (step.restart && bank_ready_of[1]))
      };
    end
  end

  assign copies_differ = rst_n && !later_reset_in && pick_valid_of[0] &&
      joined_wait_q[LBS_BVN_SEL_LAT-1] && (!pick_valid_of[1] || (pick_of[1] != pick_of[0]));

`ifdef LBS_FORMAL_COPIES
  a_copies_agree :
  assert property (@(posedge clk) !copies_differ);
`else
  always_comb begin
    assume (!later_check_in && !later_reset_in && !later_feed_in);
  end
`endif

  // Reachability
  logic [2:0] weight_three;

  always_comb begin
    weight_three = '0;
    for (int h = 0; h < ENTRIES; h++) begin
      if ((h < 32'(entries_in)) && (weight_code_in[h] == 2'd2)) weight_three = weight_three + 1'b1;
    end
  end

  c_frame_checked :
  cover property (@(posedge clk) rst_n && u_props.frame_due);
  c_frame_second_use :
  cover property (@(posedge clk) rst_n && u_props.frame_due && (weight_three != '0));
  c_frame_excluded :
  cover property (@(posedge clk) rst_n && u_props.frame_due && (excluded_in != '0));
  c_frame_twelve :
  cover property (@(posedge clk) rst_n && u_props.frame_due && (frame_in == 4'd12));
  c_frame_twelve_full :
  cover property (@(posedge clk) rst_n && u_props.frame_due && (frame_in == 4'd12) &&
                  (32'(entries_in) == ENTRIES));
`ifdef LBS_FORMAL_COPIES
  // Copy B agreeing after a reset in mid-run, and after a gap in its steps
  logic reset_in_run_q = 1'b0;
  logic missed_q = 1'b0;

  always_ff @(posedge clk) begin
    if (rst_n && started_q && later_reset_in) reset_in_run_q <= 1'b1;
    if (rst_n && step_fire && !later_feed_in && (pos_q != '0)) missed_q <= 1'b1;
  end

  c_copies_after_reset :
  cover property (@(posedge clk) rst_n && reset_in_run_q && pick_valid_of[0] && pick_of[0].used &&
                  joined_wait_q[LBS_BVN_SEL_LAT-1] && (pick_of[0].entry != '0));
  c_copies_after_gap :
  cover property (@(posedge clk) rst_n && missed_q && pick_valid_of[0] && pick_of[0].used &&
                  joined_wait_q[LBS_BVN_SEL_LAT-1] && (pick_of[0].entry != '0));
`endif

endmodule
