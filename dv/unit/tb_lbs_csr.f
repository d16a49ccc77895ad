rtl/lbs_pkg.sv
rtl/lbs_reg_pkg.sv
rtl/lbs_csr_counters.sv
rtl/lbs_csr.sv
dv/unit/tb_lbs_csr.sv
