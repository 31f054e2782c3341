[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top pln_queue_flow -G NumIoq=2 ../../gold/rtl/pkg/pln_pkg.sv ../../gold/rtl/queue/pln_queue_pkg.sv ../../gold/rtl/queue/pln_queue_flow.sv
rename pln_queue_flow gold_flow
read_slang --top pln_queue_flow -G NumIoq=2 ../../gate/rtl/pkg/pln_pkg.sv ../../gate/rtl/queue/pln_queue_pkg.sv ../../gate/rtl/queue/pln_queue_flow.sv
rename pln_queue_flow gate_flow
expose -dff gold_flow gate_flow
read_slang --top row30_miter ../../gold/rtl/pkg/pln_pkg.sv ../../gold/rtl/queue/pln_queue_pkg.sv row30_miter.sv
prep -top row30_miter

[files]
row30_miter.sv
