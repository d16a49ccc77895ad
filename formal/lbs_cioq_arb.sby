# CIOQ arbiter at N = 4: a matching, maximal over its requests, equal to the wavefront
#   prove  k-induction, unbounded
#   cover  a full matching, one cut short by a taken column, back-to-back starts
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 6
timeout 600

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL ../../rtl/lbs_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_cioq_arb_props.sv lbs_cioq_arb_formal.sv --top lbs_cioq_arb_formal
prep -top lbs_cioq_arb_formal
memory_map
opt -full

[files]
formal/lbs_cioq_arb_props.sv
formal/lbs_cioq_arb_formal.sv
