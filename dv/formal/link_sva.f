-f dv/link/tb.f
