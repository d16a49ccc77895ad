-f rtl/lbs_common.f
rtl/lbs_bvn_check.sv
rtl/lbs_bvn_sel_fifo.sv
rtl/lbs_bvn_sel_fetch.sv
rtl/lbs_bvn_sel.sv
dv/unit/tb_lbs_bvn_sel.sv
