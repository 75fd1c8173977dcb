+define+TB_ORBIT=20
+define+TB_ORBITS=400
-f dv/unit/timing/files.f
