-GN_OUTPUTS=16
-GN_CLASSES=8
-GN_SOURCES=4
-GCELLS=1024
-f rtl/rz_lc_files.f
