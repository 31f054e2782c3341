[tasks]
depth8
depth16

[options]
depth8: mode prove
depth16: mode prove
depth8: depth 2
depth16: depth 2

[engines]
smtbmc bitwuzla

[script]
depth8: read_slang --top fv_fifo_ram -GDepth=8 pln_fifo_ram.sv pln_ram_1r1w.sv pln_ram_1r1w_tiles.sv pln_ram_flop.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv fv_fifo_ram.sv
depth16: read_slang --top fv_fifo_ram -GDepth=16 pln_fifo_ram.sv pln_ram_1r1w.sv pln_ram_1r1w_tiles.sv pln_ram_flop.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv fv_fifo_ram.sv
prep -top fv_fifo_ram
flatten
memory_map
opt -fast
techmap
setundef -anyseq
opt -fast

[files]
../../rtl/common/pln_fifo_ram.sv
../../rtl/common/pln_ram_1r1w.sv
../../rtl/common/pln_ram_1r1w_tiles.sv
../../rtl/common/pln_ram_flop.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_128x64.sv
fv_fifo_ram.sv
