[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top pln_fetch_arb -G NumIoq=16 ../../gold/rtl/pkg/pln_pkg.sv ../../gold/rtl/fetch/pln_fetch_arb.sv
rename pln_fetch_arb gold_arb
read_slang --top pln_fetch_arb -G NumIoq=16 ../../gate/rtl/pkg/pln_pkg.sv ../../gate/rtl/fetch/pln_fetch_arb.sv
rename pln_fetch_arb gate_arb
expose -dff gold_arb gate_arb
read_slang --top row9_miter ../../gold/rtl/pkg/pln_pkg.sv row9_miter.sv
prep -top row9_miter

[files]
row9_miter.sv
