rtl/lbs_pkg.sv
rtl/common/lbs_reset_sync.sv
rtl/common/lbs_sync.sv
rtl/common/lbs_reset_ctrl.sv
rtl/common/lbs_fifo.sv
rtl/common/lbs_ram_1p.sv
rtl/common/lbs_ram_1r1w.sv
rtl/common/lbs_secded_enc.sv
rtl/common/lbs_secded_dec.sv
rtl/common/lbs_crc32.sv
