-f rtl/lbs.f
+incdir+dv/top
dv/top/lbs_tb_axis_if.sv
dv/top/lbs_tb_apb_if.sv
dv/top/lbs_tb_clock_if.sv
dv/top/lbs_tb_pkg.sv
dv/top/lbs_tb_ideal_pkg.sv
dv/top/lbs_tb_ideal_node.sv
dv/top/lbs_tb_fabric.sv
dv/top/lbs_tb_append_probe.sv
dv/top/lbs_tb_cioq_probe.sv
dv/top/lbs_tb_ram_probe.sv
dv/top/tb_lbs_mixed.sv
