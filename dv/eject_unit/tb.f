-f rtl/ck_icn.f
dv/eject_unit/ck_eject_tb.sv
