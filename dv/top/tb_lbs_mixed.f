-f rtl/lbs.f
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeram7_256x34.sv
dv/models/fakeram7_64x21.sv
dv/models/fakeram7_64x25.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeram7_64x28.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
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
