+define+VETO_STANDALONE
-f dv/unit/veto/files.f
