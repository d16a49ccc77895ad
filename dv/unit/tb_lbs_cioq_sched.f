-f rtl/lbs_common.f
rtl/lbs_cioq_round.sv
rtl/lbs_cioq_counts.sv
rtl/lbs_cioq_agree.sv
rtl/lbs_cioq_arb.sv
rtl/lbs_cioq_sched.sv
formal/lbs_cioq_arb_props.sv
dv/unit/tb_lbs_cioq_sched.sv
