+define+BUNCH_TAV_FULL
-f dv/unit/bunch_tav/files.f
