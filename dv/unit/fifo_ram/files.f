rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/common/pln_ram_flop.sv
rtl/common/pln_ram_1r1w_tiles.sv
rtl/common/pln_ram_1r1w.sv
rtl/common/pln_fifo_ram.sv
rtl/chk/pln_ram_1r1w_chk.sv
rtl/chk/pln_fifo_ram_chk.sv
dv/unit/fifo_ram/tb_fifo_ram.sv
