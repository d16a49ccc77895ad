# BvN selector with its table check, N = 4, tables of up to four entries of weight 1 to 4
#   uses    each entry used w_h times per frame, and every pick as the reference sequence
#   copies  a second selector, checked later, reset or missing steps, picks as the first from
#           its next restart on
#   cover   whole frames with a second use, an excluded intermediate and 12 slots, and the copies
#           agreeing after a reset and after a gap
[tasks]
uses
copies
cover

[options]
uses: mode bmc
copies: mode bmc
cover: mode cover
uses: depth 49
copies: depth 40
cover: depth 49
timeout 3600

[engines]
uses: abc bmc3
copies: abc bmc3
cover: smtbmc yices

[script]
uses: read_slang --no-synthesis-define -D FORMAL ../../rtl/lbs_pkg.sv lbs_formal_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_bvn_sel_ref.sv lbs_bvn_sel_props.sv lbs_bvn_sel_formal.sv --top lbs_bvn_sel_formal
copies: read_slang --no-synthesis-define -D FORMAL -D LBS_FORMAL_COPIES ../../rtl/lbs_pkg.sv lbs_formal_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_bvn_sel_ref.sv lbs_bvn_sel_props.sv lbs_bvn_sel_formal.sv --top lbs_bvn_sel_formal
cover: read_slang --no-synthesis-define -D FORMAL -D LBS_FORMAL_COPIES ../../rtl/lbs_pkg.sv lbs_formal_pkg.sv -y ../../rtl -y ../../rtl/common +libext+.sv lbs_bvn_sel_ref.sv lbs_bvn_sel_props.sv lbs_bvn_sel_formal.sv --top lbs_bvn_sel_formal
prep -top lbs_bvn_sel_formal
memory_map
opt -full

[files]
formal/lbs_formal_pkg.sv
formal/lbs_bvn_sel_ref.sv
formal/lbs_bvn_sel_props.sv
formal/lbs_bvn_sel_formal.sv
