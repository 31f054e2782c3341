-f dv/unit/xfer/rtl.f
+incdir+dv/unit/xfer
dv/unit/xfer_sgl/tb_xfer_sgl.sv
