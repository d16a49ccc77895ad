# No frame ever mixes two epochs: slot timer and schedule table, N = 4, frames of up to 8 slots
#   bmc           every property from reset, bounded
#   cover         a match checked in service, one in the first slot of a new epoch, one without a table
#   relock        every property after a relock, from any state of a syncing node
#   relock_cover  a match checked in service after a relock
[tasks]
bmc reset
cover reset
relock relocked
relock_cover relocked

[options]
bmc: mode bmc
cover: mode cover
relock: mode bmc
relock_cover: mode cover
reset: depth 60
relocked: depth 24
timeout 3600

[engines]
bmc: abc bmc3
cover: smtbmc yices
relock: abc bmc3
relock_cover: smtbmc yices

[script]
reset: read_slang --no-synthesis-define -D FORMAL ../../rtl/lbs_pkg.sv lbs_formal_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_epoch_props.sv lbs_epoch_formal.sv --top lbs_epoch_formal
relocked: read_slang --no-synthesis-define -D FORMAL -D LBS_FORMAL_RELOCK ../../rtl/lbs_pkg.sv lbs_formal_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_epoch_props.sv lbs_epoch_formal.sv --top lbs_epoch_formal
prep -top lbs_epoch_formal
memory_map
opt -full

[files]
formal/lbs_formal_pkg.sv
formal/lbs_epoch_props.sv
formal/lbs_epoch_formal.sv
