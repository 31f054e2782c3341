rtl/pkg/pln_pkg.sv
rtl/if/pln_ctrl_if.sv
rtl/if/pln_pi_if.sv
rtl/if/pln_stage_if.sv
rtl/if/pln_dma_if.sv
rtl/if/pln_be_if.sv
rtl/if/pln_mbox_if.sv
rtl/common/pln_fifo.sv
rtl/common/pln_skid.sv
rtl/chk/pln_fifo_chk.sv
rtl/chk/pln_skid_chk.sv
rtl/chk/pln_pi_chk.sv
rtl/chk/pln_pi_engine_chk.sv
rtl/pi/pln_pi_crc.sv
rtl/pi/pln_pi_engine.sv
rtl/pi/pln_pi_range.sv
rtl/pi/pln_pi.sv
dv/model/pln_model_crc.c
dv/unit/pi/tb_pi.sv
