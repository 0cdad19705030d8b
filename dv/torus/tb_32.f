-f dv/torus/tb.f
-GNODES=32
