-f rtl/ck_icn.f
dv/link_unit/ck_pwr_tb.sv
