+define+HIST_SMALL
-f dv/unit/histogram/files.f
