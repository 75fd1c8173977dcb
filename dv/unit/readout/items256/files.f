+define+READOUT_ITEMS=256
+define+READOUT_PARTS=1
-f dv/unit/readout/files.f
