[gold]
read_slang -G Num=65 --top pln_cpl_pick gold/rtl/common/pln_rr_arb.sv gold/rtl/cpl/pln_cpl_pick.sv
prep -top pln_cpl_pick

[gate]
read_slang -G Num=65 --top pln_cpl_pick gate/rtl/common/pln_rr_arb.sv gate/rtl/cpl/pln_cpl_pick.sv
prep -top pln_cpl_pick

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
