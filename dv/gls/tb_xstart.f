+define+PLN_NETLIST
+incdir+dv/tb
+incdir+dv/tests
+incdir+dv/model
dv/tb/tb_pkg.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_axil_master.sv
dv/tb/tb_msix_sink.sv
dv/tb/tb_backend.sv
dv/tb/tb.sv
dv/gls/tb_xcheck.sv
