-f rtl/lbs_common.f
rtl/lbs_slot_timer_step.sv
rtl/lbs_sched_tbl_ram.sv
rtl/lbs_sched_tbl.sv
rtl/lbs_bvn_check.sv
rtl/lbs_bvn_sel_fifo.sv
rtl/lbs_bvn_sel_fetch.sv
rtl/lbs_bvn_sel.sv
rtl/lbs_slot_sel.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
dv/unit/tb_lbs_sched.sv
