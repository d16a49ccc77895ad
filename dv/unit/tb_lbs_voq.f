-f rtl/lbs_common.f
rtl/lbs_voq_free.sv
rtl/lbs_voq_link.sv
rtl/lbs_voq_cbuf.sv
rtl/lbs_voq_reclaim.sv
rtl/lbs_voq_flush.sv
rtl/lbs_voq.sv
rtl/lbs_fab_tx_seq.sv
dv/unit/tb_lbs_voq.sv
