// Uses and picks of the BvN selector against the reference sequence of the checked table, bound
// to lbs_bvn_sel
// Only some fields of the unit's structs are read
/* verilator lint_off UNUSEDSIGNAL */
module lbs_bvn_sel_props
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter int unsigned STRATA = LBS_BVN_STRATA,
    localparam int unsigned ENTRIES = CFG.bvn_entries
) (
    input logic clk,
    input logic rst_n,
    input logic preset_n,

    input lbs_tbl_cfg_t                           tbl_cfg      [2],
    input logic                             [1:0] check_start,
    input logic                             [1:0] bank_clear,
    input lbs_bvn_plan_t                          plan         [2],

    input logic          step_valid,
    input lbs_bvn_step_t step,
    input logic          pick_valid,
    input lbs_bvn_pick_t pick,

    // Table read port, with the check's share and the fetches' requests
    input logic                      check_rd_req,
    input logic                      check_rd_gnt,
    input logic [  LBS_TBL_ADDR_W:0] check_rd_addr,
    input logic                      check_rd_valid,
    input logic                      fetch_rd_req,
    input logic                      tbl_rd_gnt,
    input logic                      tbl_rd_valid,
    input logic [LBS_TBL_WORD_W-1:0] tbl_rd_data,
    input logic                      tbl_rd_ded
);

  localparam int unsigned LAT = LBS_BVN_SEL_LAT;
  localparam int unsigned INDEX_W = LBS_TBL_ADDR_W;

  typedef logic [LBS_TBL_WORD_W-1:0] word_t;

  // Table words as the check read them. A bank is ready only after a check that read all of its
  // entries since the bank's last write, so these are the words of its plan.
  logic  [INDEX_W:0] read_addr_q[LBS_TBL_RD_LAT];
  word_t             words_q    [2][ENTRIES];
  logic  [INDEX_W:0] read_addr;

  always_ff @(posedge clk or negedge preset_n) begin
    if (!preset_n) begin
      for (int i = 0; i < LBS_TBL_RD_LAT; i++) read_addr_q[i] <= '0;
    end else begin
      read_addr_q[0] <= check_rd_addr;
      for (int i = 1; i < LBS_TBL_RD_LAT; i++) read_addr_q[i] <= read_addr_q[i-1];
    end
  end

  assign read_addr = read_addr_q[LBS_TBL_RD_LAT-1];

  always_ff @(posedge clk) begin
    if (check_rd_valid && (32'(read_addr[INDEX_W-1:0]) < ENTRIES)) begin
      words_q[read_addr[INDEX_W]][read_addr[INDEX_W-1:0]] <= tbl_rd_data;
    end
  end

  // The run as the steps give it. A run is live from a restart step on a checked bank while its
  // positions come in order and its plan stays, and clean while no fetch is denied or
  // uncorrectable.
  logic                      run_live_q;
  logic                      run_clean_q;
  logic                      run_bank_q;
  logic [   LBS_FLEN_W-1:0] next_pos_q;
  logic                      step_bank;
  logic                      step_live;
  logic                      plan_lost;
  logic                      frame_whole;

  assign step_bank = step.restart ? step.bank : run_bank_q;
  assign plan_lost = !plan[run_bank_q].ok || bank_clear[run_bank_q] || check_start[run_bank_q];
  assign step_live = step.restart ? plan[step.bank].ok && !bank_clear[step.bank] &&
      !check_start[step.bank] : run_live_q && !plan_lost && (step.bank == run_bank_q) &&
      (LBS_FLEN_W'(step.pos) == next_pos_q);
  assign frame_whole = run_live_q && run_clean_q && !plan_lost && (step.bank == run_bank_q) &&
      (next_pos_q == plan[run_bank_q].tb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_live_q  <= 1'b0;
      run_clean_q <= 1'b0;
      run_bank_q  <= 1'b0;
      next_pos_q  <= '0;
    end else begin
      if (step_valid) begin
        run_live_q <= step_live;
        run_bank_q <= step_bank;
        next_pos_q <= LBS_FLEN_W'(step.pos) + 1'b1;
        if (step.restart) run_clean_q <= 1'b1;
      end else if (plan_lost) begin
        run_live_q <= 1'b0;
      end
      if ((fetch_rd_req && !tbl_rd_gnt) || (tbl_rd_valid && tbl_rd_ded)) run_clean_q <= 1'b0;
    end
  end

  // Reference sequence, a step at a time
  logic                  ref_step;
  logic [ INDEX_W-1:0]   ref_entry;
  logic                  ref_valid;
  logic [LBS_NODE_W-1:0] ref_out;
  logic                  ref_fits;

  assign ref_step = step_valid && step_live;

  lbs_bvn_sel_ref #(
      .ENTRIES(ENTRIES),
      .STRATA (STRATA)
  ) u_ref (
      .clk        (clk),
      .rst_n      (rst_n),
      .entries    (tbl_cfg[step_bank].entries),
      .words      (words_q[step_bank]),
      .step       (ref_step),
      .restart    (step.restart),
      .used       (!step.excluded),
      .entry      (ref_entry),
      .entry_valid(ref_valid),
      .entry_out  (ref_out),
      .fits       (ref_fits)
  );

  // Steps on their way to their picks
  typedef struct packed {
    logic                  valid;
    logic                  live;
    logic                  restart;
    logic                  bank;
    logic [LBS_POS_W-1:0]  pos;
    logic                  used;
    logic                  whole;   // the frame before a restart was whole and clean
    logic [INDEX_W-1:0]    entry;
    logic                  entry_valid;
    logic [LBS_NODE_W-1:0] out;
  } waiting_t;

  waiting_t wait_q[LAT];
  waiting_t due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LAT; i++) wait_q[i] <= '0;
    end else begin
      wait_q[0] <= '{
          valid: step_valid,
          live: step_live,
          restart: step.restart,
          bank: step_bank,
          pos: step.pos,
          used: !step.excluded,
          whole: frame_whole,
          entry: ref_entry,
          entry_valid: ref_valid,
          out: ref_out
      };
      for (int i = 1; i < LAT; i++) wait_q[i] <= wait_q[i-1];
    end
  end

  assign due = wait_q[LAT-1];

  // A pick is judged while its run is still live. A plan lost on the way leaves it out.
  logic judged;
  logic clean;

  assign judged = pick_valid && due.valid && due.live && run_live_q && !plan_lost &&
      (run_bank_q == due.bank);
  assign clean  = judged && run_clean_q;

  // Uses of every entry over the frame, checked at the next frame's restart pick
  logic [LBS_BVN_USES_W-1:0] uses_q    [ENTRIES];
  logic                      frame_ok_q;
  logic                      uses_right;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < ENTRIES; h++) uses_q[h] <= '0;
      frame_ok_q <= 1'b0;
    end else if (pick_valid && due.valid) begin
      for (int h = 0; h < ENTRIES; h++) begin
        if (due.restart) uses_q[h] <= '0;
        if (judged && !pick.err && pick.used && (32'(pick.entry) == h)) begin
          uses_q[h] <= (due.restart ? '0 : uses_q[h]) + 1'b1;
        end
      end
      frame_ok_q <= (due.restart ? 1'b1 : frame_ok_q) && judged && !pick.err;
    end
  end

  always_comb begin
    uses_right = 1'b1;
    for (int h = 0; h < ENTRIES; h++) begin
      if (h < 32'(tbl_cfg[due.bank].entries)) begin
        if (32'(uses_q[h]) != 32'(words_q[due.bank][h][LBS_BVN_WCODE_W-1:0]) + 1) begin
          uses_right = 1'b0;
        end
      end else if (uses_q[h] != '0) begin
        uses_right = 1'b0;
      end
    end
  end

  logic frame_due;
  logic wrong_uses;
  logic wrong_pick;
  logic pick_failed;

  assign frame_due = pick_valid && due.valid && due.restart && due.whole && frame_ok_q;
  assign wrong_uses = frame_due && !uses_right;
  assign wrong_pick = judged && !pick.err && ((pick.used != due.used) ||
      (due.used && ((pick.entry != due.entry) || (pick.valid != due.entry_valid) ||
      (pick.valid && (pick.out != due.out)))));
  assign pick_failed = clean && pick.err;

`ifdef FORMAL
  a_frame_uses :
  assert property (@(posedge clk) !rst_n || !wrong_uses);
  a_pick_reference :
  assert property (@(posedge clk) !rst_n || !wrong_pick);
  a_pick_given :
  assert property (@(posedge clk) !rst_n || !pick_failed);
`else
  a_frame_uses :
  assert property (@(posedge clk) disable iff (!rst_n) frame_due |-> uses_right);
  a_pick_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
      judged && !pick.err |-> pick.used == due.used && (!due.used ||
      (pick.entry == due.entry && pick.valid == due.entry_valid &&
      (!pick.valid || pick.out == due.out))));
  a_pick_given :
  assert property (@(posedge clk) disable iff (!rst_n) clean |-> !pick.err);
  a_table_modelled :
  assert property (@(posedge clk) disable iff (!rst_n) ref_step |-> ref_fits);

  // Every frame of one plan picks the same at each position, across restarts and datapath
  // resets, so the last pick seen at each position is kept until the plan goes.
  typedef struct packed {
    logic                  used;
    logic [INDEX_W-1:0]    entry;
    logic                  valid;
    logic [LBS_NODE_W-1:0] out;
  } seen_t;

  seen_t seen[2][int unsigned];
  seen_t pick_seen;

  always_comb begin
    pick_seen.used  = pick.used;
    pick_seen.entry = pick.entry;
    pick_seen.valid = pick.valid;
    pick_seen.out   = pick.valid ? pick.out : '0;
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (!preset_n || !plan[b].ok) seen[b].delete();
    end
    if (rst_n && judged && !pick.err) begin
      if (seen[due.bank].exists(32'(due.pos))) begin
        a_pick_repeats :
        assert (seen[due.bank][32'(due.pos)] == pick_seen)
        else $error("pick at position %0d differs from the same position of an earlier frame",
                    due.pos);
      end
      seen[due.bank][32'(due.pos)] <= pick_seen;
    end
  end

  // Checks made, printed at the end so that a run shows the properties were exercised
  int unsigned picks = 0;
  int unsigned frames = 0;

  always_ff @(posedge clk) begin
    if (rst_n && judged && !pick.err) picks <= picks + 1;
    if (rst_n && frame_due) frames <= frames + 1;
  end

  final $display("SVA %m: %0d picks and %0d frames checked", picks, frames);
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */

`ifndef FORMAL
bind lbs_bvn_sel lbs_bvn_sel_props #(
    .CFG(CFG)
) u_bvn_sel_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .preset_n      (preset_n),
    .tbl_cfg       (tbl_cfg),
    .check_start   (check_start),
    .bank_clear    (bank_clear),
    .plan          (plan),
    .step_valid    (step_valid),
    .step          (step),
    .pick_valid    (pick_valid),
    .pick          (pick),
    .check_rd_req  (check_rd_req),
    .check_rd_gnt  (check_rd_gnt),
    .check_rd_addr (check_rd_addr),
    .check_rd_valid(check_rd_valid),
    .fetch_rd_req  (fetch_rd_req),
    .tbl_rd_gnt    (tbl_rd_gnt),
    .tbl_rd_valid  (tbl_rd_valid),
    .tbl_rd_data   (tbl_rd_data),
    .tbl_rd_ded    (tbl_rd_ded)
);
`endif
