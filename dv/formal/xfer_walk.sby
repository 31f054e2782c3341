[tasks]
hazard
order
reach

[options]
hazard: mode bmc
hazard: depth 24
order: mode bmc
order: depth 10
reach: mode cover
reach: depth 9

[engines]
hazard: abc bmc3
order: abc bmc3
reach: smtbmc yices

[script]
hazard: read_slang --top fv_xfer_walk -GPart=0 pln_pkg.sv pln_rr_arb.sv pln_xfer_walk_list.sv pln_xfer_walk_desc.sv pln_xfer_walk.sv fv_xfer_walk.sv
order: read_slang --top fv_xfer_walk -GPart=1 pln_pkg.sv pln_rr_arb.sv pln_xfer_walk_list.sv pln_xfer_walk_desc.sv pln_xfer_walk.sv fv_xfer_walk.sv
reach: read_slang --top fv_xfer_walk pln_pkg.sv pln_rr_arb.sv pln_xfer_walk_list.sv pln_xfer_walk_desc.sv pln_xfer_walk.sv fv_xfer_walk.sv
prep -top fv_xfer_walk
flatten
setundef -anyseq
opt -fast

[files]
../../rtl/pkg/pln_pkg.sv
../../rtl/common/pln_rr_arb.sv
../../rtl/xfer/pln_xfer_walk_list.sv
../../rtl/xfer/pln_xfer_walk_desc.sv
../../rtl/xfer/pln_xfer_walk.sv
fv_xfer_walk.sv
