[tasks]
proof
reach

[options]
proof: mode prove
reach: mode cover
proof: depth 2
reach: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --top fv_ctx_lists pln_pkg.sv pln_ctrl_if.sv pln_ctx_if.sv pln_cpl_if.sv pln_err_if.sv pln_fifo.sv pln_fifo_ram.sv pln_rr_arb.sv pln_ram_flop.sv pln_ram_1rw.sv pln_ram_1rw_tiles.sv pln_ram_1r1w.sv pln_ram_1r1w_tiles.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv fakeram7_256x256.sv fakeram7_64x256.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_2048x39.sv fakeram_256x128.sv pln_ctx_state.sv pln_ctx.sv fv_ctx_lists.sv
prep -top fv_ctx_lists

[files]
../../rtl/pkg/pln_pkg.sv
../../rtl/if/pln_ctrl_if.sv
../../rtl/if/pln_ctx_if.sv
../../rtl/if/pln_cpl_if.sv
../../rtl/if/pln_err_if.sv
../../rtl/common/pln_fifo.sv
../../rtl/common/pln_fifo_ram.sv
../../rtl/common/pln_rr_arb.sv
../../rtl/common/pln_ram_flop.sv
../../rtl/common/pln_ram_1rw.sv
../../rtl/common/pln_ram_1rw_tiles.sv
../../rtl/common/pln_ram_1r1w.sv
../../rtl/common/pln_ram_1r1w_tiles.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeram7_256x256.sv
../../rtl/macros/fakeram7_64x256.sv
../../rtl/macros/fakeram7_128x64.sv
../../rtl/macros/fakeram7_256x32.sv
../../rtl/macros/fakeram7_2048x39.sv
../../rtl/macros/fakeram_256x128.sv
../../rtl/ctx/pln_ctx_state.sv
../../rtl/ctx/pln_ctx.sv
fv_ctx_lists.sv
