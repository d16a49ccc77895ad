-f rtl/lbs_common.f
rtl/lbs_pack_pkg.sv
rtl/lbs_pack_ctl.sv
rtl/lbs_pack_data.sv
rtl/lbs_pack.sv
dv/unit/tb_lbs_pack.sv
