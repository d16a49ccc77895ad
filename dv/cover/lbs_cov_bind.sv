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
    .pick_valid(pick_valid)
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
    .clk      (clk),
    .rst_n    (dp_rst_n),
    .slot_time(slot_time),
    .out_valid(out_valid),
    .out_cell (out_cell)
);
