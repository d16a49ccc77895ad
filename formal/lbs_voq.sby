# Conservation and no duplicates through the VOQ, N = 4, one class, eight cells
#   pointer  the tracked pointer: allocated only when free, dequeued in order, data intact
#   count    free count, non-empty flags, flush skips and the reclaim chain giving back cells
#   cover    the tracked cell is dequeued, read back, flushed and reclaimed within the depth
[tasks]
pointer bmc
count bmc
cover

[options]
bmc: mode bmc
cover: mode cover
pointer: depth 20
count: depth 16
cover: depth 20
timeout 3600

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL ../../rtl/lbs_pkg.sv lbs_formal_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_voq_props.sv lbs_voq_formal.sv --top lbs_voq_formal
prep -top lbs_voq_formal
memory_map
opt -full
pointer: chformal -remove c:*a_free_count c:*a_skip_cells c:*a_reclaim_complete c:*a_nonempty
count: chformal -remove c:*gen_track*

[files]
formal/lbs_formal_pkg.sv
formal/lbs_voq_props.sv
formal/lbs_voq_formal.sv
