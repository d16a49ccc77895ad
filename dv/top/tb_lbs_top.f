-f rtl/lbs.f
+incdir+dv/top
dv/top/lbs_tb_apb_if.sv
dv/top/lbs_tb_axis_if.sv
dv/top/lbs_tb_top_pkg.sv
dv/top/tb_lbs_top.sv
