-f rtl/lbs_common.f
rtl/lbs_cioq_arb.sv
rtl/lbs_cioq_sched.sv
dv/unit/tb_lbs_cioq_sched.sv
