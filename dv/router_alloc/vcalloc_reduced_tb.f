+incdir+dv/common
-f rtl/ck_icn.f
syn/pnr_reduced.sv
dv/router_alloc/ck_vcalloc_reduced_tb.sv
