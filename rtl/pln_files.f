+incdir+rtl/queue
rtl/pkg/pln_pkg.sv
rtl/if/pln_bar_if.sv
rtl/if/pln_ctrl_if.sv
rtl/if/pln_queue_if.sv
rtl/if/pln_fetch_if.sv
rtl/if/pln_decode_if.sv
rtl/if/pln_ctx_if.sv
rtl/if/pln_xfer_if.sv
rtl/if/pln_dma_if.sv
rtl/if/pln_stage_if.sv
rtl/if/pln_pi_if.sv
rtl/if/pln_be_if.sv
rtl/if/pln_cpl_if.sv
rtl/if/pln_intr_if.sv
rtl/if/pln_err_if.sv
rtl/if/pln_mbox_if.sv
rtl/common/pln_fifo.sv
rtl/common/pln_fifo_ram.sv
rtl/common/pln_skid.sv
rtl/common/pln_axil_slave.sv
rtl/common/pln_rr_arb.sv
rtl/common/pln_group_pick.sv
rtl/common/pln_ram_flop.sv
rtl/common/pln_ram_1rw.sv
rtl/common/pln_ram_1rw_tiles.sv
rtl/common/pln_ram_1r1w.sv
rtl/common/pln_ram_1r1w_tiles.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/bar/pln_bar.sv
rtl/ctrl/pln_ctrl.sv
rtl/queue/pln_queue_pkg.sv
rtl/queue/pln_queue_adm.sv
rtl/queue/pln_queue_rows.sv
rtl/queue/pln_queue_db.sv
rtl/queue/pln_queue_flow.sv
rtl/queue/pln_queue_flags.sv
rtl/queue/pln_queue.sv
rtl/fetch/pln_fetch_arb.sv
rtl/fetch/pln_fetch.sv
rtl/decode/pln_decode_range.sv
rtl/decode/pln_decode_qop.sv
rtl/decode/pln_decode.sv
rtl/ctx/pln_ctx_state.sv
rtl/ctx/pln_ctx.sv
rtl/xfer/pln_xfer_bind.sv
rtl/xfer/pln_xfer_chan.sv
rtl/xfer/pln_xfer_walk_list.sv
rtl/xfer/pln_xfer_walk_desc.sv
rtl/xfer/pln_xfer_walk.sv
rtl/xfer/pln_xfer_sched.sv
rtl/xfer/pln_xfer.sv
rtl/dma/pln_dma_slice.sv
rtl/dma/pln_dma_rd_issue.sv
rtl/dma/pln_dma_rd_track.sv
rtl/dma/pln_dma_rd_align.sv
rtl/dma/pln_dma_wr.sv
rtl/dma/pln_dma_b.sv
rtl/dma/pln_dma.sv
rtl/stage/pln_stage.sv
rtl/pi/pln_pi_crc.sv
rtl/pi/pln_pi_engine.sv
rtl/pi/pln_pi_range.sv
rtl/pi/pln_pi.sv
rtl/be/pln_be.sv
rtl/cpl/pln_cpl.sv
rtl/intr/pln_intr.sv
rtl/mbox/pln_mbox_ns.sv
rtl/mbox/pln_mbox_fwd.sv
rtl/mbox/pln_mbox_cpl.sv
rtl/mbox/pln_mbox_xfer.sv
rtl/mbox/pln_mbox_rst.sv
rtl/mbox/pln_mbox.sv
rtl/err/pln_err_aer.sv
rtl/err/pln_err_log.sv
rtl/err/pln_err.sv
rtl/pln_top.sv
