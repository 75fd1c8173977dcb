+define+COUNTERS_SMALL
-f dv/unit/counters/files.f
