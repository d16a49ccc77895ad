# Per-flow order through two nodes, N = 4, one class, lambda = 1
#   order  launch to arrival at the output in match order, with no flush skips
#   skips  numbering at the source with flush skips of the flow, to a smaller depth
#   cover  arrivals through both paths, in order, and a gap of a flush reported at the output
[tasks]
order bmc
skips bmc
cover

[options]
bmc: mode bmc
cover: mode cover
order: depth 48
skips: depth 18
cover: depth 48
timeout 3600

[engines]
order: abc bmc3
skips: smtbmc yices
cover: smtbmc yices

[script]
order: read_slang --no-synthesis-define -D FORMAL -D LBS_FORMAL_NO_SKIP --blackboxed-module lbs_crc32 ../../rtl/lbs_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_order_props.sv lbs_arrival_props.sv lbs_order_ref.sv lbs_order_formal.sv --top lbs_order_formal
skips: read_slang --no-synthesis-define -D FORMAL --blackboxed-module lbs_crc32 ../../rtl/lbs_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_order_props.sv lbs_arrival_props.sv lbs_order_ref.sv lbs_order_formal.sv --top lbs_order_formal
cover: read_slang --no-synthesis-define -D FORMAL --blackboxed-module lbs_crc32 ../../rtl/lbs_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_order_props.sv lbs_arrival_props.sv lbs_order_ref.sv lbs_order_formal.sv --top lbs_order_formal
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
