-f rtl/pln_files.f
-GNumIoq=8
-GNumIoCtx=32
-GNumVec=9
-GNumNs=4
