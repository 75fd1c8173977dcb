+define+READOUT_ITEMS=768
-f dv/unit/readout/files.f
