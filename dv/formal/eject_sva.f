+incdir+dv/formal
-f dv/eject_unit/tb.f
dv/formal/ck_eject_sva_bind.sv
