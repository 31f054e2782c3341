[tasks]
safety_rules safety
safety_ids safety
safety_sc safety
safety_flags safety
intake
progress
order
fields
reach

[options]
safety: mode bmc
intake: mode prove
progress: mode bmc
order: mode prove
fields: mode prove
reach: mode cover
safety: depth 19
intake: depth 6
progress: depth 74
order: depth 1
fields: depth 1
reach: depth 17

[engines]
safety: abc bmc3
intake: smtbmc bitwuzla
progress: abc bmc3
order: abc pdr
fields: abc pdr
reach: smtbmc yices

[script]
safety_rules: read_slang --top fv_cpl -GPart=3 -GChecks=7 pln_pkg.sv pln_ctrl_if.sv pln_cpl_if.sv pln_queue_if.sv pln_ctx_if.sv pln_dma_if.sv pln_intr_if.sv pln_err_if.sv pln_fifo.sv pln_rr_arb.sv pln_group_pick.sv pln_ram_flop.sv pln_ram_1r1w.sv pln_ram_1r1w_tiles.sv pln_cpl.sv fv_cpl.sv
safety_ids: read_slang --top fv_cpl -GPart=3 -GChecks=88 pln_pkg.sv pln_ctrl_if.sv pln_cpl_if.sv pln_queue_if.sv pln_ctx_if.sv pln_dma_if.sv pln_intr_if.sv pln_err_if.sv pln_fifo.sv pln_rr_arb.sv pln_group_pick.sv pln_ram_flop.sv pln_ram_1r1w.sv pln_ram_1r1w_tiles.sv pln_cpl.sv fv_cpl.sv
safety_sc: read_slang --top fv_cpl -GPart=3 -GChecks=32 pln_pkg.sv pln_ctrl_if.sv pln_cpl_if.sv pln_queue_if.sv pln_ctx_if.sv pln_dma_if.sv pln_intr_if.sv pln_err_if.sv pln_fifo.sv pln_rr_arb.sv pln_group_pick.sv pln_ram_flop.sv pln_ram_1r1w.sv pln_ram_1r1w_tiles.sv pln_cpl.sv fv_cpl.sv
safety_flags: read_slang --top fv_cpl -GPart=3 -GChecks=128 pln_pkg.sv pln_ctrl_if.sv pln_cpl_if.sv pln_queue_if.sv pln_ctx_if.sv pln_dma_if.sv pln_intr_if.sv pln_err_if.sv pln_fifo.sv pln_rr_arb.sv pln_group_pick.sv pln_ram_flop.sv pln_ram_1r1w.sv pln_ram_1r1w_tiles.sv pln_cpl.sv fv_cpl.sv
intake: read_slang --top fv_cpl -GPart=4 pln_pkg.sv pln_ctrl_if.sv pln_cpl_if.sv pln_queue_if.sv pln_ctx_if.sv pln_dma_if.sv pln_intr_if.sv pln_err_if.sv pln_fifo.sv pln_rr_arb.sv pln_group_pick.sv pln_ram_flop.sv pln_ram_1r1w.sv pln_ram_1r1w_tiles.sv pln_cpl.sv fv_cpl.sv
progress: read_slang --top fv_cpl -GPart=5 pln_pkg.sv pln_ctrl_if.sv pln_cpl_if.sv pln_queue_if.sv pln_ctx_if.sv pln_dma_if.sv pln_intr_if.sv pln_err_if.sv pln_fifo.sv pln_rr_arb.sv pln_group_pick.sv pln_ram_flop.sv pln_ram_1r1w.sv pln_ram_1r1w_tiles.sv pln_cpl.sv fv_cpl.sv
reach: read_slang --top fv_cpl -GPart=3 pln_pkg.sv pln_ctrl_if.sv pln_cpl_if.sv pln_queue_if.sv pln_ctx_if.sv pln_dma_if.sv pln_intr_if.sv pln_err_if.sv pln_fifo.sv pln_rr_arb.sv pln_group_pick.sv pln_ram_flop.sv pln_ram_1r1w.sv pln_ram_1r1w_tiles.sv pln_cpl.sv fv_cpl.sv
order: read_slang --top fv_cpl -GPart=1 pln_pkg.sv pln_ctrl_if.sv pln_cpl_if.sv pln_queue_if.sv pln_ctx_if.sv pln_dma_if.sv pln_intr_if.sv pln_err_if.sv pln_fifo.sv pln_rr_arb.sv pln_group_pick.sv pln_ram_flop.sv pln_ram_1r1w.sv pln_ram_1r1w_tiles.sv pln_cpl.sv fv_cpl.sv
fields: read_slang --top fv_cpl -GPart=2 pln_pkg.sv pln_ctrl_if.sv pln_cpl_if.sv pln_queue_if.sv pln_ctx_if.sv pln_dma_if.sv pln_intr_if.sv pln_err_if.sv pln_fifo.sv pln_rr_arb.sv pln_group_pick.sv pln_ram_flop.sv pln_ram_1r1w.sv pln_ram_1r1w_tiles.sv pln_cpl.sv fv_cpl.sv
prep -top fv_cpl
flatten
memory_map
opt -fast
techmap
setundef -anyseq
opt -fast

[files]
../../rtl/pkg/pln_pkg.sv
../../rtl/if/pln_ctrl_if.sv
../../rtl/if/pln_cpl_if.sv
../../rtl/if/pln_queue_if.sv
../../rtl/if/pln_ctx_if.sv
../../rtl/if/pln_dma_if.sv
../../rtl/if/pln_intr_if.sv
../../rtl/if/pln_err_if.sv
../../rtl/common/pln_fifo.sv
../../rtl/common/pln_rr_arb.sv
../../rtl/common/pln_group_pick.sv
../../rtl/common/pln_ram_flop.sv
../../rtl/common/pln_ram_1r1w.sv
../../rtl/common/pln_ram_1r1w_tiles.sv
../../rtl/cpl/pln_cpl.sv
fv_cpl.sv
