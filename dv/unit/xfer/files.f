-f dv/unit/xfer/rtl.f
+incdir+dv/unit/xfer
dv/unit/xfer/tb_xfer.sv
