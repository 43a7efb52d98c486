-GN_OUTPUTS=4
-GN_CLASSES=4
-GN_SOURCES=2
-GCELLS=1024
-f rtl/rz_lc_files.f
