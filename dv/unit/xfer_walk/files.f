rtl/pkg/pln_pkg.sv
rtl/common/pln_rr_arb.sv
rtl/xfer/pln_xfer_walk_list.sv
rtl/xfer/pln_xfer_walk_desc.sv
rtl/xfer/pln_xfer_walk.sv
rtl/chk/pln_xfer_walk_chk.sv
dv/unit/xfer_walk/tb_xfer_walk.sv
