-f rtl/lbs_common.f
dv/unit/tb_lbs_common_reset_ctrl.sv
