-f rtl/lbs_common.f
rtl/lbs_bvn_check.sv
dv/unit/tb_lbs_bvn_check.sv
