-f rtl/lbs_common.f
rtl/lbs_reg_pkg.sv
rtl/lbs_pack_pkg.sv
rtl/lbs_csr.sv
rtl/lbs_csr_counters.sv
rtl/lbs_egress.sv
rtl/lbs_egress_free.sv
rtl/lbs_egress_queue.sv
rtl/lbs_egress_read.sv
rtl/lbs_egress_pick.sv
rtl/lbs_egress_banks.sv
rtl/lbs_egress_events.sv
rtl/lbs_fab_rx.sv
rtl/lbs_fab_rx_peer.sv
rtl/lbs_fab_rx_sig.sv
rtl/lbs_fab_tx.sv
rtl/lbs_fab_tx_seq.sv
rtl/lbs_mid.sv
rtl/lbs_pack.sv
rtl/lbs_pack_ctl.sv
rtl/lbs_pack_data.sv
rtl/lbs_reasm.sv
rtl/lbs_reasm_plan.sv
rtl/lbs_reasm_window.sv
rtl/lbs_sched_tbl_ram.sv
rtl/lbs_bvn_check.sv
rtl/lbs_sched_tbl.sv
rtl/lbs_bvn_sel_fifo.sv
rtl/lbs_bvn_sel_fetch.sv
rtl/lbs_bvn_sel.sv
rtl/lbs_cioq_round.sv
rtl/lbs_cioq_counts.sv
rtl/lbs_cioq_agree.sv
rtl/lbs_cioq_arb.sv
rtl/lbs_cioq_sched.sv
rtl/lbs_slot_sel.sv
rtl/lbs_slot_timer.sv
rtl/lbs_slot_timer_step.sv
rtl/lbs_voq.sv
rtl/lbs_voq_cbuf.sv
rtl/lbs_voq_flush.sv
rtl/lbs_voq_free.sv
rtl/lbs_voq_link.sv
rtl/lbs_voq_reclaim.sv
rtl/lbs_top.sv
