+define+MATRIX_SMALL
-f dv/unit/matrix/files.f
