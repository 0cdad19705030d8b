-f rtl/ck_icn.f
syn/pnr_reduced.sv
+define+CK_REDUCED
dv/eject_unit/ck_csr_tb.sv
