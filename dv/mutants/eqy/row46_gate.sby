[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top row46_walk ../../gate/rtl/pkg/pln_pkg.sv ../../gate/rtl/common/pln_rr_arb.sv ../../gate/rtl/xfer/pln_xfer_walk_list.sv ../../gate/rtl/xfer/pln_xfer_walk_desc.sv ../../gate/rtl/xfer/pln_xfer_walk.sv row46_walk.sv
prep -top row46_walk
flatten
memory_map
opt -fast
techmap
setundef -anyseq
opt -fast

[files]
row46_walk.sv
