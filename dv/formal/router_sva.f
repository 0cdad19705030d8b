+incdir+dv/formal
-f dv/router/tb.f
dv/formal/ck_ibuf_sva_bind.sv
dv/formal/ck_alloc_sva_bind.sv
