-GN_PORTS=64
-f rtl/rz_files.f
