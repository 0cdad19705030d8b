-f dv/torus/tb_32.f
