rtl/pkg/ck_pkg.sv
rtl/common/ck_fifo.sv
rtl/common/ck_rr_arb.sv
rtl/common/ck_age_arb.sv
rtl/router/ck_credit.sv
rtl/router/ck_vcalloc.sv
rtl/router/ck_swalloc.sv
rtl/router/ck_obuf.sv
dv/router_alloc/ck_alloc_tb.sv
