rtl/lbs_pkg.sv
+incdir+dv/top
dv/top/lbs_tb_axis_if.sv
dv/top/lbs_tb_apb_if.sv
dv/top/lbs_tb_clock_if.sv
dv/top/lbs_tb_pkg.sv
dv/top/lbs_tb_fabric.sv
dv/top/lbs_tb_ram_probe.sv
dv/top/lbs_tb_ram_stub.sv
dv/top/tb_lbs_fabric_hooks.sv
