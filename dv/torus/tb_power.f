-f dv/torus/tb.f
-GNODES=9
--trace-saif
--trace-max-array 4096
--trace-max-width 8192
+define+CK_TORUS_DUMP
