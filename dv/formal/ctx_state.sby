[tasks]
safety
progress
reach

[options]
safety: mode prove
progress: mode prove
reach: mode cover
safety: depth 2
progress: depth 2
reach: depth 8

[engines]
smtbmc bitwuzla

[script]
safety: read_slang --top fv_ctx_state pln_pkg.sv pln_rr_arb.sv pln_fifo.sv pln_ram_flop.sv pln_ram_1r1w.sv pln_ram_1r1w_tiles.sv pln_ctx_state.sv fv_ctx_state.sv
reach: read_slang --top fv_ctx_state -GFair=1 pln_pkg.sv pln_rr_arb.sv pln_fifo.sv pln_ram_flop.sv pln_ram_1r1w.sv pln_ram_1r1w_tiles.sv pln_ctx_state.sv fv_ctx_state.sv
progress: read_slang --top fv_ctx_state -GFair=1 pln_pkg.sv pln_rr_arb.sv pln_fifo.sv pln_ram_flop.sv pln_ram_1r1w.sv pln_ram_1r1w_tiles.sv pln_ctx_state.sv fv_ctx_state.sv
prep -top fv_ctx_state

[files]
../../rtl/pkg/pln_pkg.sv
../../rtl/common/pln_rr_arb.sv
../../rtl/common/pln_fifo.sv
../../rtl/common/pln_ram_flop.sv
../../rtl/common/pln_ram_1r1w.sv
../../rtl/common/pln_ram_1r1w_tiles.sv
../../rtl/ctx/pln_ctx_state.sv
fv_ctx_state.sv
