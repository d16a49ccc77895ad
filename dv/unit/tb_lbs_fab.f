-f rtl/lbs_common.f
rtl/lbs_slot_timer_step.sv
rtl/lbs_slot_timer.sv
rtl/lbs_fab_tx_seq.sv
rtl/lbs_fab_tx.sv
rtl/lbs_fab_rx_peer.sv
rtl/lbs_fab_rx_sig.sv
rtl/lbs_fab_rx.sv
dv/unit/tb_lbs_fab.sv
