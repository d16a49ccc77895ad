# Per-flow order through two nodes, N = 4, one class, lambda = 1
[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 48
timeout 3600

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL --blackboxed-module lbs_crc32 ../../rtl/lbs_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_order_props.sv lbs_arrival_props.sv lbs_order_ref.sv lbs_order_formal.sv --top lbs_order_formal
# No check here reads a CRC, so the CRC generators are cut and their outputs left free
cutpoint -blackbox
prep -top lbs_order_formal
memory_map
opt -fast

[files]
formal/lbs_order_props.sv
formal/lbs_arrival_props.sv
formal/lbs_order_ref.sv
formal/lbs_order_formal.sv
