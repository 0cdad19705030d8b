-f rtl/ck_icn.f
syn/pnr_reduced.sv
+define+CK_REDUCED
dv/eject_unit/ck_eject_tb.sv
+incdir+dv/formal
dv/formal/ck_eject_sva_bind.sv
