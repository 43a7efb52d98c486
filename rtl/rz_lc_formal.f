-GN_OUTPUTS=2
-GN_CLASSES=2
-GN_SOURCES=2
-GCELLS=8
-f rtl/rz_lc_files.f
