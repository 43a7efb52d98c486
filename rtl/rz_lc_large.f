-GN_OUTPUTS=64
-GN_CLASSES=8
-GN_SOURCES=8
-GCELLS=8192
-f rtl/rz_lc_files.f
