-GN_PORTS=4
-f rtl/rz_files.f
