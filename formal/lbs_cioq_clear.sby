# CIOQ counts after a frame start at N = 4: two copies, each closed through its own arbiter,
# from any state and with the same inputs
#   prove      once a capture of the slice has started and a clear has followed, the counts and
#              the arbiters of both copies are equal, k-induction, unbounded
#   cover      a clear after a capture, with grants after it
#   in_flight  without a capture since the start, the copies still differ after the second apply
#              following the clear (a cover)
[tasks]
prove
cover
in_flight

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12
in_flight: mode cover
in_flight: depth 16
timeout 900

[engines]
smtbmc yices

[script]
prove: read_slang --no-synthesis-define -D FORMAL ../../rtl/lbs_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_cioq_clear_formal.sv --top lbs_cioq_clear_formal
cover: read_slang --no-synthesis-define -D FORMAL ../../rtl/lbs_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_cioq_clear_formal.sv --top lbs_cioq_clear_formal
in_flight: read_slang --no-synthesis-define -D FORMAL -D LBS_FORMAL_IN_FLIGHT ../../rtl/lbs_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_cioq_clear_formal.sv --top lbs_cioq_clear_formal
prep -top lbs_cioq_clear_formal
memory_map
opt -full

[files]
formal/lbs_cioq_clear_formal.sv
