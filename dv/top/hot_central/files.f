+define+GCTP_PNR_CENTRAL
+define+GCTP_HOT_BUILD
-f dv/top/files.f
