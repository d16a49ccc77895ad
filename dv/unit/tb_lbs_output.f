-f rtl/lbs_common.f
rtl/lbs_reasm_window.sv
rtl/lbs_reasm_plan.sv
rtl/lbs_reasm.sv
rtl/lbs_egress_free.sv
rtl/lbs_egress_queue.sv
rtl/lbs_egress_read.sv
rtl/lbs_egress_pick.sv
rtl/lbs_egress_banks.sv
rtl/lbs_egress_events.sv
rtl/lbs_egress.sv
dv/unit/tb_lbs_output.sv
