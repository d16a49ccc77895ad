# No overwrite in the intermediate store, N = 4
#   steady   the node enters service once and stays, lambda = 1: every property
#   service  service changes and slot jumps, any lambda: cells leave only in service
#   relock   service changes and slot jumps, lambda = 1: the tracker properties
#   cover    as steady: a stored cell delivered, a drop at the drain check, a second arrival
[tasks]
steady bmc
service bmc
relock bmc
cover

[options]
bmc: mode bmc
cover: mode cover
steady: depth 26
cover: depth 26
service: depth 20
relock: depth 30
timeout 3600

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
steady: read_slang --no-synthesis-define -D FORMAL -D LBS_FORMAL_PIN -D LBS_FORMAL_STEADY ../../rtl/lbs_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_mid_props.sv lbs_mid_formal.sv --top lbs_mid_formal
cover: read_slang --no-synthesis-define -D FORMAL -D LBS_FORMAL_PIN -D LBS_FORMAL_STEADY ../../rtl/lbs_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_mid_props.sv lbs_mid_formal.sv --top lbs_mid_formal
service: read_slang --no-synthesis-define -D FORMAL ../../rtl/lbs_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_mid_props.sv lbs_mid_formal.sv --top lbs_mid_formal
relock: read_slang --no-synthesis-define -D FORMAL -D LBS_FORMAL_PIN ../../rtl/lbs_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_mid_props.sv lbs_mid_formal.sv --top lbs_mid_formal
prep -top lbs_mid_formal
memory_map
opt -full
service: chformal -remove c:*gen_track* c:*gen_check* c:*a_late*
relock: chformal -remove c:*a_in_service

[files]
formal/lbs_mid_props.sv
formal/lbs_mid_formal.sv
