rtl/chk/pln_axil_slave_chk.sv
rtl/chk/pln_bar_chk.sv
rtl/chk/pln_be_chk.sv
rtl/chk/pln_cpl_chk.sv
rtl/chk/pln_ctrl_chk.sv
rtl/chk/pln_ctx_chk.sv
rtl/chk/pln_ctx_state_chk.sv
rtl/chk/pln_decode_chk.sv
rtl/chk/pln_decode_qop_chk.sv
rtl/chk/pln_err_chk.sv
rtl/chk/pln_dma_chk.sv
rtl/chk/pln_dma_flush_chk.sv
rtl/chk/pln_fetch_arb_chk.sv
rtl/chk/pln_fetch_chk.sv
rtl/chk/pln_fifo_chk.sv
rtl/chk/pln_fifo_ram_chk.sv
rtl/chk/pln_intr_chk.sv
rtl/chk/pln_mbox_chk.sv
rtl/chk/pln_pi_chk.sv
rtl/chk/pln_pi_engine_chk.sv
rtl/chk/pln_queue_chk.sv
rtl/chk/pln_ram_1r1w_chk.sv
rtl/chk/pln_ram_1rw_chk.sv
rtl/chk/pln_rr_arb_chk.sv
rtl/chk/pln_skid_chk.sv
rtl/chk/pln_dma_slice_chk.sv
rtl/chk/pln_stage_chk.sv
rtl/chk/pln_xfer_chan_chk.sv
rtl/chk/pln_xfer_chk.sv
rtl/chk/pln_xfer_bind_chk.sv
rtl/chk/pln_xfer_walk_chk.sv
rtl/chk/pln_xfer_mbox_chk.sv
