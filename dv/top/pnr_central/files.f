+define+GCTP_PNR_CENTRAL
-f dv/top/files.f
