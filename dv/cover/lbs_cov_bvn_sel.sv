// Cover points of the BvN selector's paths
module lbs_cov_bvn_sel
  import lbs_pkg::*;
#(
    parameter int unsigned STRATA   = LBS_BVN_STRATA,
    parameter int unsigned CREDIT_W = LBS_BVN_USES_W + 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       restart,
    input logic                       plan_ok,
    input logic                       step_valid,
    input logic                       step_excluded,
    input logic                       take,
    input logic        [STRATA-1:0]   win,
    input logic        [STRATA-1:0]   second,
    input logic signed [CREDIT_W-1:0] gain         [STRATA],
    input logic signed [CREDIT_W-1:0] uses         [STRATA],
    input logic        [LBS_FLEN_W-1:0] steps,
    input logic        [LBS_FLEN_W-1:0] frame_len,
    input logic                       fetch_req,
    input logic                       fetch_gnt,
    input logic                       fetch_denied
);

  // Strata that won a use in this cycle
  logic [STRATA-1:0] active;

  assign active = take ? win : '0;

  covergroup strata_used with function sample (logic [STRATA-1:0] active_in);
    stratum_0: coverpoint active_in[0] {bins used = {1};}
    stratum_1: coverpoint active_in[1] {bins used = {1};}
    stratum_2: coverpoint active_in[2] {bins used = {1};}
    stratum_3: coverpoint active_in[3] {bins used = {1};}
    stratum_4: coverpoint active_in[4] {bins used = {1};}
    stratum_5: coverpoint active_in[5] {bins used = {1};}
    stratum_6: coverpoint active_in[6] {bins used = {1};}
    stratum_7: coverpoint active_in[7] {bins used = {1};}
    stratum_8: coverpoint active_in[8] {bins used = {1};}
    stratum_9: coverpoint active_in[9] {bins used = {1};}
    stratum_10: coverpoint active_in[10] {bins used = {1};}
    stratum_11: coverpoint active_in[11] {bins used = {1};}
    stratum_12: coverpoint active_in[12] {bins used = {1};}
    stratum_13: coverpoint active_in[13] {bins used = {1};}
    stratum_14: coverpoint active_in[14] {bins used = {1};}
    stratum_15: coverpoint active_in[15] {bins used = {1};}
  endgroup

  strata_used strata = new();

  always @(posedge clk) if (rst_n) strata.sample(active);

  // Paths of one step
  typedef struct packed {
    logic second_use;
    logic credit_carry;
    logic tie;
    logic frame_restart;
    logic restart_after_cut;
    logic excluded_slot;
    logic fetch_denied;
    logic fetch_retried;
  } paths_t;

  paths_t paths;
  logic   retry_pending_q;

  // A denial is retried by the next granted fetch of the same run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) retry_pending_q <= 1'b0;
    else if (restart) retry_pending_q <= 1'b0;
    else if (fetch_denied) retry_pending_q <= 1'b1;
    else if (fetch_req && fetch_gnt) retry_pending_q <= 1'b0;
  end

  // A stratum that waits keeps more credit than one step adds; a tie is a winner with an equal
  // credit in a lower stratum
  always_comb begin
    paths = '0;
    for (int s = 0; s < STRATA; s++) begin
      if (take && win[s] && second[s]) paths.second_use = 1'b1;
      if (take && !win[s] && (uses[s] != '0) && (gain[s] > uses[s])) paths.credit_carry = 1'b1;
      for (int t = 0; t < s; t++) begin
        if (take && win[s] && (gain[t] == gain[s])) paths.tie = 1'b1;
      end
    end
    paths.frame_restart     = restart && plan_ok;
    paths.restart_after_cut = restart && plan_ok && (steps != '0) && (steps != frame_len);
    paths.excluded_slot     = step_valid && step_excluded;
    paths.fetch_denied      = fetch_denied;
    paths.fetch_retried     = retry_pending_q && fetch_req && fetch_gnt;
  end

  covergroup selector_paths with function sample (paths_t paths_in);
    second_use: coverpoint paths_in.second_use {bins hit = {1};}
    credit_carry: coverpoint paths_in.credit_carry {bins hit = {1};}
    tie: coverpoint paths_in.tie {bins hit = {1};}
    frame_restart: coverpoint paths_in.frame_restart {bins hit = {1};}
    restart_after_cut: coverpoint paths_in.restart_after_cut {bins hit = {1};}
    excluded_slot: coverpoint paths_in.excluded_slot {bins hit = {1};}
    fetch_denied: coverpoint paths_in.fetch_denied {bins hit = {1};}
    fetch_retried: coverpoint paths_in.fetch_retried {bins hit = {1};}
  endgroup

  selector_paths selector = new();

  always @(posedge clk) if (rst_n) selector.sample(paths);

endmodule
