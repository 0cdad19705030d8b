-f dv/router/tb.f
