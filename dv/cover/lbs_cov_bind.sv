// Cover modules, bound into the units wherever a testbench instantiates them. Each covergroup
// takes its values through sample() because Verilator 5.052 has every instance's covergroup read
// the signals of the first instance when it samples them itself.

bind lbs_pack lbs_cov_pack cover_pack (
    .clk  (clk),
    .rst_n(rst_n),
    .ev   (ev)
);

bind lbs_voq lbs_cov_voq cover_voq (
    .clk  (clk),
    .rst_n(rst_n),
    .ev   (ev)
);

bind lbs_sched_tbl lbs_cov_sched_tbl cover_sched_tbl (
    .clk  (clk),
    .rst_n(rst_n),
    .ev   (ev)
);

bind lbs_slot_sel lbs_cov_slot_sel #(
    .CFG(CFG)
) cover_slot_sel (
    .clk       (clk),
    .rst_n     (rst_n),
    .pick_valid(pick_valid),
    .cioq_empty(cioq_empty)
);

bind lbs_fab_tx lbs_cov_fab_tx cover_fab_tx (
    .clk  (clk),
    .rst_n(rst_n),
    .ev   (ev)
);

bind lbs_fab_rx lbs_cov_fab_rx cover_fab_rx (
    .clk       (clk),
    .rst_n     (rst_n),
    .ev        (ev),
    .peer_state(peer_state)
);

bind lbs_mid lbs_cov_mid cover_mid (
    .clk     (clk),
    .rst_n   (rst_n),
    .ev      (ev),
    .cut_take(cut_take)
);

bind lbs_slot_timer lbs_cov_slot_timer cover_slot_timer (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctrl     (ctrl),
    .slot_time(slot_time),
    .ev       (ev)
);

bind lbs_reasm lbs_cov_reasm cover_reasm (
    .clk        (clk),
    .rst_n      (rst_n),
    .out_valid  (out_valid),
    .out_cell   (out_cell),
    .purge_valid(purge_valid),
    .purge      (purge),
    .ev         (ev)
);

bind lbs_egress lbs_cov_egress cover_egress (
    .clk  (clk),
    .rst_n(rst_n),
    .ev   (ev)
);

bind lbs_csr lbs_cov_csr cover_csr (
    .clk       (clk),
    .preset_n  (preset_n),
    .refused   (refused),
    .write_done(psel && penable && pready && pwrite)
);

bind lbs_top lbs_cov_top cover_top (
    .clk         (clk),
    .rst_n       (dp_rst_n),
    .slot_time   (slot_time),
    .out_valid   (out_valid),
    .out_cell    (out_cell),
    .cioq_en     (ctrl.cioq_en),
    .cioq_drained(cioq_drained),
    .cioq_on     (cioq_on),
    .reg_first   (reg_iso && !reg_iso_q),
    .reg_command (csr_ctrl.voq_flush || (|csr_ctrl.fence_set) || (|csr_ctrl.fence_clear)),
    .reg_table   (tbl_wr_valid_csr),
    .reg_config  (csr_ctrl.enable != ctrl.enable)
);

bind lbs_bvn_sel lbs_cov_bvn_sel #(
    .STRATA  (STRATA),
    .CREDIT_W(CREDIT_W)
) cover_bvn_sel (
    .clk          (clk),
    .rst_n        (rst_n),
    .restart      (restart),
    .plan_ok      (plan[step.bank].ok),
    .step_valid   (step_valid),
    .step_excluded(step.excluded),
    .take         (take),
    .win          (win),
    .second       (second),
    .gain         (gain_q),
    .uses         (uses_q),
    .steps        (sva_steps),
    .frame_len    (sva_tb),
    .fetch_req    (fetch_rd_req),
    .fetch_gnt    (tbl_rd_gnt),
    .fetch_denied (fetch_denied)
);

bind lbs_bvn_check lbs_cov_bvn_check cover_bvn_check (
    .clk   (clk),
    .rst_n (preset_n),
    .finish(finish_now),
    .result(result_q)
);

bind lbs_sched_tbl lbs_cov_sched_bvn cover_sched_bvn (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot_time   (slot_time),
    .frame_pick  (lookup_fire && ahead.frame_start && start_ok),
    .start_table (start_table),
    .start_bvn   (start_bvn),
    .start_cioq  (start_cioq),
    .sel_valid   (sel_valid),
    .sel_table   (sel_table),
    .sel_bvn     (sel_bvn),
    .sel_cioq    (sel_cioq),
    .mask_entry  (mask_valid && mask_bvn && mask_ok && entry_valid && in_service),
    .out_up      (node_up[out_node]),
    .out_state   (peer_state[out_node]),
    .mid_up      (node_up[mid_node]),
    .fence_report(fence_view[mid_node][out_node])
);

bind lbs_fab_rx_sig lbs_cov_fab_rx_sig cover_fab_rx_sig (
    .clk     (clk),
    .rst_n   (rst_n),
    .sig_stop(sig_stop),
    .sig_peer(sig_peer),
    .majority(majority)
);

bind lbs_fab_rx_peer lbs_cov_fab_rx_peer #(
    .N      (N),
    .COUNT_W(COUNT_W)
) cover_fab_rx_peer (
    .clk       (clk),
    .rst_n     (rst_n),
    .state     (state_q),
    .state_next(state_next),
    .count     (count_q),
    .timeout   (TIMEOUT)
);

// The agreement's state and decision are read through the scheduler's instance of it
bind lbs_cioq_sched lbs_cov_cioq_sched cover_cioq_sched (
    .clk            (clk),
    .rst_n          (rst_n),
    .live           (cioq_on && in_service),
    .ev             (ev),
    .clear          (tick && count_clear),
    .pending        (|ge1),
    .step_excluded  (step_valid && step.active && !step.frame_end && step_excl[step_mid]),
    .decide         (u_agree.sel_valid && u_agree.sel_opened),
    .list_all       (u_agree.heard ? u_agree.sel_voter_all : u_agree.sel_any_all),
    .decide_excluded(|u_agree.sel_excl),
    .state          (u_agree.state)
);
