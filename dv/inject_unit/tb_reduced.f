-f rtl/ck_icn.f
syn/pnr_reduced.sv
+define+CK_REDUCED
dv/inject_unit/ck_inject_tb.sv
