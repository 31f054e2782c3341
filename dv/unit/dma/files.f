rtl/pkg/pln_pkg.sv
rtl/if/pln_ctrl_if.sv
rtl/if/pln_dma_if.sv
rtl/if/pln_stage_if.sv
rtl/common/pln_fifo.sv
rtl/common/pln_skid.sv
rtl/common/pln_rr_arb.sv
rtl/chk/pln_fifo_chk.sv
rtl/chk/pln_skid_chk.sv
rtl/chk/pln_rr_arb_chk.sv
rtl/chk/pln_dma_chk.sv
rtl/dma/pln_dma_slice.sv
rtl/dma/pln_dma_rd_issue.sv
rtl/dma/pln_dma_rd_track.sv
rtl/dma/pln_dma_rd_align.sv
rtl/dma/pln_dma_wr.sv
rtl/dma/pln_dma_b.sv
rtl/dma/pln_dma.sv
dv/unit/dma/tb_dma.sv
