-f rtl/lbs_common.f
rtl/lbs_mid.sv
dv/unit/tb_lbs_mid.sv
