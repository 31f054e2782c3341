-f rtl/pln_files.f
