// Birkhoff-von Neumann selector. At every used step it adds each stratum's uses to its credit,
// takes the stratum with the largest credit (ties to the higher one), charges it the table's total
// weight and hands out that stratum's next visit. Each stratum keeps its next visits in a
// four-entry queue that the fetch engine refills from the table RAM, so nothing is ever searched.
// A restart step reloads credits, queues and fetch positions from the plan of the table check.
module lbs_bvn_sel
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter type plan_t = lbs_bvn_plan_t,
    parameter type step_t = lbs_bvn_step_t,
    parameter type pick_t = lbs_bvn_pick_t,
    parameter type ev_t = lbs_bvn_ev_t
) (
    input logic clk,
    input logic rst_n,
    // Power-on and register-domain resets and the register block's isolation, for the table
    // check and the plans
    input logic por_n,
    input logic preset_n,
    input logic iso,

    // Bank configuration and commands from the register file
    input  lbs_tbl_cfg_t         tbl_cfg      [2],
    input  logic           [1:0] check_start,
    input  logic           [1:0] bank_clear,
    output logic           [1:0] bank_ready,
    output logic           [1:0] bank_checking,
    output lbs_bvn_cause_e       cause        [2],
    output plan_t                plan         [2],

    // One step per slot at most, its pick LBS_BVN_SEL_LAT cycles later
    input  logic  step_valid,
    input  step_t step,
    output logic  pick_valid,
    output pick_t pick,

    // Table RAM read port
    output logic                      tbl_rd_req,
    output logic [  LBS_TBL_ADDR_W:0] tbl_rd_addr,
    input  logic                      tbl_rd_gnt,
    input  logic                      tbl_rd_valid,
    input  logic [LBS_TBL_WORD_W-1:0] tbl_rd_data,
    input  logic                      tbl_rd_sec,
    input  logic                      tbl_rd_ded,

    output ev_t ev,
    // The check's own events, in the register domain
    output ev_t check_ev
);

  localparam int unsigned STRATA = LBS_BVN_STRATA;
  localparam int unsigned STRATUM_W = $clog2(STRATA);
  localparam int unsigned DEPTH = LBS_BVN_PRIME;
  localparam int unsigned CREDIT_W = LBS_BVN_USES_W + 2;
  localparam int unsigned RAM_ADDR_W = LBS_TBL_ADDR_W + 1;

  typedef logic signed [CREDIT_W-1:0] credit_t;

  // One queued visit of a stratum's entry stream
  typedef struct packed {
    logic                      bad;     // uncorrectable error in the fetched word
    logic [LBS_TBL_ADDR_W-1:0] offset;  // entry within the stratum
    lbs_bvn_visit_t            visit;
  } queued_t;

  // Entry offset of prime visit k within a stratum of count entries
  function automatic logic [LBS_TBL_ADDR_W-1:0] prime_offset(int unsigned k,
                                                             logic [LBS_BVN_CNT_W-1:0] count);
    if (32'(count) > k) return LBS_TBL_ADDR_W'(k);
    if (count == LBS_BVN_CNT_W'(2)) return LBS_TBL_ADDR_W'(k & 1);
    return '0;
  endfunction

  // Table check
  logic                      check_rd_req;
  logic [    RAM_ADDR_W-1:0] check_rd_addr;
  logic                      check_rd_gnt;
  logic                      check_rd_valid;
  logic [LBS_TBL_RD_LAT-1:0] check_rd_pending;

  lbs_bvn_check #(
      .CFG   (CFG),
      .plan_t(plan_t),
      .ev_t  (ev_t)
  ) u_check (
      .clk          (clk),
      .por_n        (por_n),
      .preset_n     (preset_n),
      .iso          (iso),
      .tbl_cfg      (tbl_cfg),
      .check_start  (check_start),
      .bank_clear   (bank_clear),
      .rd_req       (check_rd_req),
      .rd_addr      (check_rd_addr),
      .rd_gnt       (check_rd_gnt),
      .rd_valid     (check_rd_valid),
      .rd_data      (tbl_rd_data),
      .rd_sec       (tbl_rd_sec),
      .rd_ded       (tbl_rd_ded),
      .bank_ready   (bank_ready),
      .bank_checking(bank_checking),
      .cause        (cause),
      .plan         (plan),
      .ev           (check_ev)
  );

  // Read port: our fetches first, the check in the cycles they leave free
  logic                  fetch_rd_req;
  logic [RAM_ADDR_W-1:0] fetch_rd_addr;

  assign tbl_rd_req   = fetch_rd_req || check_rd_req;
  assign tbl_rd_addr  = fetch_rd_req ? fetch_rd_addr : check_rd_addr;
  assign check_rd_gnt = tbl_rd_gnt && !fetch_rd_req;

  // The check's reads are followed in the register domain, so that its data is still told apart
  // from ours across a datapath reset.
  always_ff @(posedge clk or negedge preset_n) begin
    if (!preset_n) check_rd_pending <= '0;
    else check_rd_pending <= {check_rd_pending[LBS_TBL_RD_LAT-2:0], check_rd_req && check_rd_gnt};
  end

  assign check_rd_valid = tbl_rd_valid && check_rd_pending[LBS_TBL_RD_LAT-1];

  // Run state. The uses and the uses less W are loaded in the cycle after the restart step, from
  // the run's bank, in time for the next step, which is the first to need them. This keeps the
  // step's late bank and valid off their 300 enables.
  logic                         restart;
  logic                         restart_q;
  logic                         run_bank_q;
  logic                         run_err_q;
  logic                         plan_lost;
  logic                         pick_fail;
  credit_t                      wsum_q;
  credit_t                      uses_q       [STRATA];
  credit_t                      uses_less_w_q[STRATA];
  logic    [LBS_TBL_ADDR_W-1:0] start_q      [STRATA];

  assign restart   = step_valid && step.restart;

  // A run ends for good when its bank's plan goes away or changes
  assign plan_lost = !plan[run_bank_q].ok || bank_clear[run_bank_q] || check_start[run_bank_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_bank_q <= 1'b0;
      run_err_q  <= 1'b1;
    end else if (restart) begin
      run_bank_q <= step.bank;
      run_err_q  <= !plan[step.bank].ok || bank_clear[step.bank] || check_start[step.bank];
    end else if (plan_lost || pick_fail || (step_valid && (step.bank != run_bank_q))) begin
      run_err_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= 1'b0;
      wsum_q    <= '0;
      for (int s = 0; s < STRATA; s++) begin
        uses_q[s]        <= '0;
        uses_less_w_q[s] <= '0;
      end
    end else begin
      restart_q <= restart;
      if (restart) wsum_q <= CREDIT_W'(plan[step.bank].wsum);
      if (restart_q) begin
        for (int s = 0; s < STRATA; s++) begin
          uses_q[s] <= CREDIT_W'(plan[run_bank_q].stratum[s].uses);
          uses_less_w_q[s] <= CREDIT_W'(plan[run_bank_q].stratum[s].uses) -
              CREDIT_W'(plan[run_bank_q].wsum);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STRATA; s++) start_q[s] <= '0;
    end else if (restart) begin
      for (int s = 0; s < STRATA; s++) start_q[s] <= plan[step.bank].stratum[s].start;
    end
  end

  // Credits. We keep each credit as the value after its last add, base_s, and a flag that W is
  // still to be taken from it, so that the select stage only loads registers and never follows
  // the compare with a subtract. The credit itself is base_s - charge_s * W.
  credit_t              base_q         [STRATA];
  logic    [STRATA-1:0] charge_q;

  // Step stage: every credit after this step's add. The credits load in every cycle, which keeps
  // the step's late valid off their enables, and only the select stage of a step reads them.
  logic                 select_valid_q;
  logic                 select_used_q;
  credit_t              gain_q         [STRATA];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
      select_used_q  <= 1'b0;
      for (int s = 0; s < STRATA; s++) begin
        gain_q[s] <= '0;
      end
    end else begin
      select_valid_q <= step_valid;
      if (step_valid) select_used_q <= !step.excluded;
      for (int s = 0; s < STRATA; s++) begin
        if (step.restart) gain_q[s] <= CREDIT_W'(plan[step.bank].stratum[s].uses);
        else gain_q[s] <= base_q[s] + (charge_q[s] ? uses_less_w_q[s] : uses_q[s]);
      end
    end
  end

  // Largest credit, every pair compared at once so that the winner is one compare deep
  logic [STRATA-1:0] win;

  always_comb begin
    for (int s = 0; s < STRATA; s++) begin
      win[s] = 1'b1;
      for (int t = 0; t < STRATA; t++) begin
        if (t < s && gain_q[t] > gain_q[s]) win[s] = 1'b0;
        if (t > s && gain_q[t] >= gain_q[s]) win[s] = 1'b0;
      end
    end
  end

  // Visit queues
  queued_t                             head               [STRATA];
  logic           [        STRATA-1:0] empty;
  logic           [        STRATA-1:0] pop;
  logic           [        STRATA-1:0] pop_q;
  logic                                fetch_push;
  logic           [     STRATUM_W-1:0] fetch_push_stratum;
  logic           [LBS_TBL_ADDR_W-1:0] fetch_push_offset;
  lbs_bvn_visit_t                      fetch_push_visit;
  logic                                fetch_push_bad;
  queued_t                             fetch_push_item;

  assign fetch_push_item = '{
          bad: fetch_push_bad,
          offset: fetch_push_offset,
          visit: fetch_push_visit
      };

  // The queues take all their prime visits in the cycle after the restart step. The restart
  // step's own select sees the head visit from a register that takes it from the step's bank in
  // every cycle, so that the step's late valid drives no queue load. Each stratum has its own
  // copy of the restart flag for the load and that select, and the attribute keeps synthesis from
  // merging the copies.
  (* dont_touch = "true" *) logic [STRATA-1:0] fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fresh_q <= '0;
    else fresh_q <= {STRATA{restart}};
  end

  for (genvar s = 0; s < STRATA; s++) begin : gen_queue
    lbs_bvn_visit_t prime_visit_q;
    logic           prime_full_q;
    queued_t        prime_head;
    queued_t        prime_rest    [1:DEPTH-1];
    queued_t        fifo_head;
    logic           fifo_empty;

    always_ff @(posedge clk) begin
      prime_visit_q <= plan[step.bank].prime[s][0];
      prime_full_q  <= plan[step.bank].stratum[s].count != '0;
    end

    always_comb begin
      prime_head = '{bad: 1'b0, offset: '0, visit: prime_visit_q};
      for (int k = 1; k < DEPTH; k++) begin
        prime_rest[k].bad    = 1'b0;
        prime_rest[k].offset = prime_offset(k, plan[run_bank_q].stratum[s].count);
        prime_rest[k].visit  = plan[run_bank_q].prime[s][k];
      end
    end

    lbs_bvn_sel_fifo #(
        .visit_t(queued_t),
        .DEPTH  (DEPTH)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .load      (fresh_q[s]),
        .load_full (prime_full_q),
        .load_head (prime_head),
        .fill      (fresh_q[s]),
        .fill_visit(prime_rest),
        .push      (fetch_push && (fetch_push_stratum == STRATUM_W'(s))),
        .push_visit(fetch_push_item),
        .pop       (pop_q[s]),
        .head      (fifo_head),
        .empty     (fifo_empty)
    );

    assign head[s]  = fresh_q[s] ? prime_head : fifo_head;
    assign empty[s] = fresh_q[s] ? !prime_full_q : fifo_empty;
  end

  // Select stage: the winner's head visit becomes the pick. Its entry number is added up in every
  // stratum beside the compare. Pops, second uses and credits are decided per stratum from the
  // winner bit, not from the muxed head, to keep the compare's fan-out short. When the head is
  // missing or bad the run stops, so the credits taken regardless in that step are never read.
  logic                         use_step;
  logic                         head_ok;
  queued_t                      chosen;
  logic    [LBS_TBL_ADDR_W-1:0] chosen_entry;
  logic    [LBS_TBL_ADDR_W-1:0] head_entry   [STRATA];
  logic                         take;
  logic    [        STRATA-1:0] head_good;
  logic    [        STRATA-1:0] second_q;
  logic    [        STRATA-1:0] second;

  always_comb begin
    chosen       = '0;
    chosen_entry = '0;
    head_ok      = 1'b0;
    for (int s = 0; s < STRATA; s++) begin
      head_entry[s] = start_q[s] + head[s].offset;
      head_good[s]  = !empty[s] && !head[s].bad;
      if (win[s]) begin
        chosen       = chosen | head[s];
        chosen_entry = chosen_entry | head_entry[s];
        head_ok      = head_ok | !empty[s];
      end
    end

    // The restart step's own select sees the second-use flags cleared
    second    = restart_q ? '0 : second_q;
    use_step  = select_valid_q && select_used_q && !run_err_q;
    take      = use_step && head_ok && !chosen.bad;
    pick_fail = use_step && !take;

    for (int s = 0; s < STRATA; s++) begin
      pop[s] = use_step && win[s] && head_good[s] && (second[s] || !head[s].visit.extra);
    end
  end

  // A visit leaves its queue in the cycle after the select, which keeps the queue shifts off the
  // compare. The next select comes a cycle later still and sees the queue after the pop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pop_q <= '0;
    else pop_q <= pop;
  end

  // Credits and second-use flags start over in the select cycle of the restart step, which keeps
  // them off the step's input paths. The restart step's own add ignores them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STRATA; s++) base_q[s] <= '0;
      charge_q <= '0;
      second_q <= '0;
    end else if (use_step || restart_q) begin
      for (int s = 0; s < STRATA; s++) begin
        base_q[s] <= use_step ? gain_q[s] : '0;
        if (use_step && win[s] && head_good[s]) second_q[s] <= !second[s] && head[s].visit.extra;
        else second_q[s] <= second[s];
      end
      charge_q <= use_step ? win : '0;
    end
  end

  // Fetch engine. The fetch positions are loaded in the cycle after the restart, from the run's
  // bank, which keeps the plan's adds off the step's input paths.
  logic [ LBS_TBL_ADDR_W-1:0] reload_start      [STRATA];
  logic [  LBS_BVN_CNT_W-1:0] reload_count      [STRATA];
  logic [ LBS_TBL_ADDR_W-1:0] reload_fetch_ptr  [STRATA];
  logic [LBS_BVN_ROUND_W-1:0] reload_fetch_round[STRATA];
  logic                       fetch_sec;
  logic                       fetch_denied;

  always_comb begin
    for (int s = 0; s < STRATA; s++) begin
      reload_start[s]       = plan[run_bank_q].stratum[s].start;
      reload_count[s]       = plan[run_bank_q].stratum[s].count;
      reload_fetch_ptr[s]   = plan[run_bank_q].stratum[s].fetch_ptr;
      reload_fetch_round[s] = plan[run_bank_q].stratum[s].fetch_round;
    end
  end

  lbs_bvn_sel_fetch #(
      .DEPTH(DEPTH)
  ) u_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .enable            (!run_err_q),
      .restart           (restart),
      .reload            (restart_q),
      .reload_bank       (run_bank_q),
      .reload_start      (reload_start),
      .reload_count      (reload_count),
      .reload_fetch_ptr  (reload_fetch_ptr),
      .reload_fetch_round(reload_fetch_round),
      .pop               (pop),
      .rd_req            (fetch_rd_req),
      .rd_addr           (fetch_rd_addr),
      .rd_gnt            (tbl_rd_gnt),
      .rd_valid          (tbl_rd_valid),
      .rd_data           (tbl_rd_data),
      .rd_sec            (tbl_rd_sec),
      .rd_ded            (tbl_rd_ded),
      .push              (fetch_push),
      .push_stratum      (fetch_push_stratum),
      .push_offset       (fetch_push_offset),
      .push_visit        (fetch_push_visit),
      .push_bad          (fetch_push_bad),
      .sec               (fetch_sec),
      .denied            (fetch_denied)
  );

  // Pick and events
  logic  pick_valid_q;
  pick_t pick_q;
  logic  ded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_q       <= '0;
      ded_q        <= 1'b0;
    end else begin
      pick_valid_q <= select_valid_q;
      ded_q        <= use_step && head_ok && chosen.bad;
      if (select_valid_q) begin
        pick_q.used  <= select_used_q;
        pick_q.entry <= take ? chosen_entry : '0;
        pick_q.valid <= take && chosen.visit.valid;
        pick_q.out   <= take ? chosen.visit.out : '0;
        pick_q.err   <= run_err_q || pick_fail;
      end
    end
  end

  assign pick_valid = pick_valid_q;
  assign pick       = pick_q;

  // The check's own uncorrectable errors refuse the table and are counted there, so only its
  // single-bit errors join the selector's events
  always_comb begin
    ev            = '0;
    ev.check_done = check_ev.check_done;
    ev.refused    = check_ev.refused;
    ev.sec        = check_ev.sec || fetch_sec;
    ev.ded        = ded_q;
  end

`ifndef SYNTHESIS
  a_step_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |=> !step_valid);
  a_pick_latency :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> ##LBS_BVN_SEL_LAT pick_valid);
  a_pick_has_step :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> $past(
      step_valid, LBS_BVN_SEL_LAT
  ));
  a_one_winner :
  assert property (@(posedge clk) disable iff (!rst_n) select_valid_q |-> $onehot(win));
  a_fresh_copies :
  assert property (@(posedge clk) disable iff (!rst_n) fresh_q == {STRATA{restart_q}});
  a_err_until_restart :
  assert property (@(posedge clk) disable iff (!rst_n) run_err_q && !restart |=> run_err_q);
  a_fetch_port_first :
  assert property (@(posedge clk) disable iff (!preset_n)
      fetch_rd_req |-> tbl_rd_addr == fetch_rd_addr);

  // Frame bookkeeping for the checks below: T_b of the run, the steps seen since the
  // restart with their positions in order, any denied fetch, and the uses of every stratum.
  logic [  LBS_FLEN_W-1:0] sva_tb;
  logic [  LBS_FLEN_W-1:0] sva_steps;
  logic                    sva_in_order;
  logic                    sva_denied;
  logic [LBS_BVN_USES_W:0] sva_uses       [STRATA];
  logic                    sva_full_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_tb       <= '0;
      sva_steps    <= '0;
      sva_in_order <= 1'b0;
      sva_denied   <= 1'b0;
      for (int s = 0; s < STRATA; s++) sva_uses[s] <= '0;
    end else begin
      if (restart) begin
        sva_tb       <= plan[step.bank].tb;
        sva_steps    <= LBS_FLEN_W'(1);
        sva_in_order <= step.pos == '0;
        sva_denied   <= 1'b0;
        for (int s = 0; s < STRATA; s++) sva_uses[s] <= '0;
      end else begin
        if (step_valid) begin
          sva_steps <= sva_steps + 1'b1;
          if (LBS_FLEN_W'(step.pos) != sva_steps) sva_in_order <= 1'b0;
        end
        if (fetch_denied) sva_denied <= 1'b1;
        for (int s = 0; s < STRATA; s++) begin
          if (take && win[s]) sva_uses[s] <= sva_uses[s] + 1'b1;
        end
      end
    end
  end

  // A full frame: every position once and in order, and no error in the run
  assign sva_full_frame = sva_in_order && (sva_steps == sva_tb) && !run_err_q;

  // Credits as the algorithm defines them
  credit_t sva_credit[STRATA];

  always_comb begin
    for (int s = 0; s < STRATA; s++) begin
      sva_credit[s] = base_q[s] - (charge_q[s] ? wsum_q : '0);
    end
  end

  a_no_starve :
  assert property (@(posedge clk) disable iff (!rst_n) use_step && !head_ok |-> sva_denied);
  for (genvar s = 0; s < STRATA; s++) begin : gen_stratum_checks
    a_pop_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n) pop[s] || pop_q[s] |-> !empty[s]);
    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        !run_err_q && !restart_q |-> sva_credit[s] > -2 * wsum_q && sva_credit[s] < 2 * wsum_q);
    a_frame_credit_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        restart && sva_full_frame |-> sva_credit[s] == '0);
    a_frame_stratum_uses :
    assert property (@(posedge clk) disable iff (!rst_n)
        restart && sva_full_frame |-> sva_uses[s] == (LBS_BVN_USES_W + 1)'(uses_q[s]));
  end
`endif

endmodule
