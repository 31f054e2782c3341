[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top pln_xfer_prp ../../gold/rtl/pkg/pln_pkg.sv ../../gold/rtl/xfer/pln_xfer_prp.sv
rename pln_xfer_prp gold_prp
read_slang --top pln_xfer_prp ../../gate/rtl/pkg/pln_pkg.sv ../../gate/rtl/xfer/pln_xfer_prp.sv
rename pln_xfer_prp gate_prp
expose -dff gold_prp gate_prp
read_slang --top row3_miter row3_miter.sv
prep -top row3_miter

[files]
row3_miter.sv
