rtl/pkg/pln_pkg.sv
rtl/common/pln_fifo.sv
rtl/common/pln_fifo_ram.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/common/pln_ram_flop.sv
rtl/common/pln_ram_1r1w.sv
rtl/common/pln_ram_1r1w_tiles.sv
rtl/common/pln_ram_1rw.sv
rtl/common/pln_ram_1rw_tiles.sv
rtl/common/pln_rr_arb.sv
rtl/common/pln_skid.sv
rtl/if/pln_bar_if.sv
rtl/if/pln_be_if.sv
rtl/if/pln_cpl_if.sv
rtl/if/pln_ctrl_if.sv
rtl/if/pln_ctx_if.sv
rtl/if/pln_decode_if.sv
rtl/if/pln_dma_if.sv
rtl/if/pln_err_if.sv
rtl/if/pln_fetch_if.sv
rtl/if/pln_intr_if.sv
rtl/if/pln_mbox_if.sv
rtl/if/pln_pi_if.sv
rtl/if/pln_queue_if.sv
rtl/if/pln_stage_if.sv
rtl/if/pln_xfer_if.sv
rtl/xfer/pln_xfer.sv
rtl/xfer/pln_xfer_bind.sv
rtl/xfer/pln_xfer_chan.sv
rtl/xfer/pln_xfer_walk_list.sv
rtl/xfer/pln_xfer_walk_desc.sv
rtl/xfer/pln_xfer_walk.sv
rtl/xfer/pln_xfer_sched.sv
rtl/chk/pln_fifo_chk.sv
rtl/chk/pln_fifo_ram_chk.sv
rtl/chk/pln_ram_1r1w_chk.sv
rtl/chk/pln_ram_1rw_chk.sv
rtl/chk/pln_rr_arb_chk.sv
rtl/chk/pln_skid_chk.sv
rtl/chk/pln_xfer_chan_chk.sv
rtl/chk/pln_xfer_chk.sv
rtl/chk/pln_xfer_bind_chk.sv
rtl/chk/pln_xfer_walk_chk.sv
