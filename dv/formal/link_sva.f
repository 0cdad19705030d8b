+incdir+dv/formal
-f dv/link/tb.f
dv/formal/ck_link_sva_bind.sv
