+define+BUNCH_TAV_ITEMS96
-f dv/unit/bunch_tav/files.f
