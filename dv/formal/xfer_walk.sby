[tasks]
safety
reach

[options]
safety: mode bmc
safety: depth 12
reach: mode cover
reach: depth 9

[engines]
safety: abc bmc3
reach: smtbmc yices

[script]
read_slang --top fv_xfer_walk pln_pkg.sv pln_rr_arb.sv pln_xfer_walk_list.sv pln_xfer_walk.sv fv_xfer_walk.sv
prep -top fv_xfer_walk
flatten
setundef -anyseq
opt -fast

[files]
../../rtl/pkg/pln_pkg.sv
../../rtl/common/pln_rr_arb.sv
../../rtl/xfer/pln_xfer_walk_list.sv
../../rtl/xfer/pln_xfer_walk.sv
fv_xfer_walk.sv
