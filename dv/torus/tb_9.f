-f dv/torus/tb.f
-GNODES=9
