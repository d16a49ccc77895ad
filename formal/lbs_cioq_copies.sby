# Two CIOQ schedulers at N = 4 fed the same inputs give the same matchings, picks, blocks and
# voter states in every cycle
#   prove  k-induction over the equality of every register, unbounded
#   cover  a matching and a pick compared
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
timeout 1200

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL ../../rtl/lbs_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_cioq_copies_formal.sv --top lbs_cioq_copies_formal
prep -top lbs_cioq_copies_formal
memory_map
opt -full

[files]
formal/lbs_cioq_copies_formal.sv
