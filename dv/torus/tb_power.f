-f dv/torus/tb.f
-GNODES=9
--trace-saif
+define+CK_TORUS_DUMP
