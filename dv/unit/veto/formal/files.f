+define+VETO_FORMAL
-f dv/unit/veto/files.f
