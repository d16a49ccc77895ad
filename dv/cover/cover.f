dv/cover/lbs_cov_pack.sv
dv/cover/lbs_cov_voq.sv
dv/cover/lbs_cov_sched_tbl.sv
dv/cover/lbs_cov_slot_sel.sv
dv/cover/lbs_cov_fab_tx.sv
dv/cover/lbs_cov_fab_rx.sv
dv/cover/lbs_cov_mid.sv
dv/cover/lbs_cov_slot_timer.sv
dv/cover/lbs_cov_reasm.sv
dv/cover/lbs_cov_egress.sv
dv/cover/lbs_cov_csr.sv
dv/cover/lbs_cov_top.sv
dv/cover/lbs_cov_bvn_sel.sv
dv/cover/lbs_cov_bvn_check.sv
dv/cover/lbs_cov_sched_bvn.sv
dv/cover/lbs_cov_fab_rx_sig.sv
dv/cover/lbs_cov_fab_rx_peer.sv
dv/cover/lbs_cov_bind.sv
dv/cover/lbs_cov_cioq_sched.sv
