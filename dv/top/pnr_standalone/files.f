+define+GCTP_PNR_STANDALONE
-f dv/top/standalone/files.f
