# Exact gap reporting in reassembly, N = 4, eight classes, one symbolic context
#   bmc    gap, lost-cell, lost-packet and purge counts of every cell, bounded
#   cover  a gap, a gap while hunting and a cell after a purge within the depth
[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 20
timeout 3600

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL ../../rtl/lbs_pkg.sv lbs_formal_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_reasm_props.sv lbs_reasm_formal.sv --top lbs_reasm_formal
prep -top lbs_reasm_formal
memory_map
opt -full

[files]
formal/lbs_formal_pkg.sv
formal/lbs_reasm_props.sv
formal/lbs_reasm_formal.sv
