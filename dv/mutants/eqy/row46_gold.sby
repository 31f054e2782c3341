[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top row46_walk ../../gold/rtl/pkg/pln_pkg.sv ../../gold/rtl/common/pln_rr_arb.sv ../../gold/rtl/xfer/pln_xfer_walk_list.sv ../../gold/rtl/xfer/pln_xfer_walk_desc.sv ../../gold/rtl/xfer/pln_xfer_walk.sv row46_walk.sv
prep -top row46_walk
flatten
memory_map
opt -fast
techmap
setundef -anyseq
opt -fast

[files]
row46_walk.sv
