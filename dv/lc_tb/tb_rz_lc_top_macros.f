-f dv/gate/lc_macros.f
-f dv/lc_tb/files.f
