-f rtl/ck_icn.f
dv/eject_unit/ck_csr_tb.sv
