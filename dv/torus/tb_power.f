-f dv/torus/tb.f
-GNODES=9
--trace
+define+CK_TORUS_DUMP
