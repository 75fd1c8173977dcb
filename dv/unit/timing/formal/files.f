+define+TB_ORBIT=12
+define+TB_PARTS=2
+define+TB_TW_PORTS=2
+define+TB_ORBITS=600
-f dv/unit/timing/files.f
