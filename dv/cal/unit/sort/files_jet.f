-GINPUTS=8
-GKEY_W=15
-GPOS_W=6
-GDATA_W=1
-f dv/cal/unit/sort/files.f
