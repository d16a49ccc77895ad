# No frame mixes two epochs: slot timer and schedule table, N = 4, frames of up to 8 slots
#   bmc    every property, bounded
#   cover  a match checked in service, one in the first slot of a new epoch, one without a table
[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 56
timeout 3600

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL ../../rtl/lbs_pkg.sv lbs_formal_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_epoch_props.sv lbs_epoch_formal.sv --top lbs_epoch_formal
prep -top lbs_epoch_formal
memory_map
opt -full

[files]
formal/lbs_formal_pkg.sv
formal/lbs_epoch_props.sv
formal/lbs_epoch_formal.sv
