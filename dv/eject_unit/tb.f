-f rtl/ck_icn.f
dv/eject_unit/ck_eject_tb.sv
+incdir+dv/formal
dv/formal/ck_eject_sva_bind.sv
