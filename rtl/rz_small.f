-GN_PORTS=16
-f rtl/rz_files.f
