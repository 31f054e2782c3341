-f dv/unit/xfer/rtl.f
+incdir+dv/unit/xfer
dv/unit/xfer_fair/tb_xfer_fair.sv
