[tasks]
bytes4
bytes8
bytes12
bytes16

[options]
mode prove
depth 1

[engines]
abc collapse; muxes; strash; pdr

[script]
bytes4: read_slang --top fv_pi_crc -GCrc64=1 -GDwords=1 pln_pkg.sv pln_pi_crc.sv fv_pi_crc.sv
bytes8: read_slang --top fv_pi_crc -GCrc64=1 -GDwords=2 pln_pkg.sv pln_pi_crc.sv fv_pi_crc.sv
bytes12: read_slang --top fv_pi_crc -GCrc64=1 -GDwords=3 pln_pkg.sv pln_pi_crc.sv fv_pi_crc.sv
bytes16: read_slang --top fv_pi_crc -GCrc64=1 -GDwords=4 pln_pkg.sv pln_pi_crc.sv fv_pi_crc.sv
prep -top fv_pi_crc
flatten
opt -fast
setundef -anyseq
opt -fast

[files]
../../rtl/pkg/pln_pkg.sv
../../rtl/pi/pln_pi_crc.sv
fv_pi_crc.sv
