+incdir+dv/common
rtl/pkg/ck_pkg.sv
rtl/common/ck_ram_1rw.sv
rtl/router/ck_route.sv
rtl/router/ck_ibuf.sv
dv/router_unit/ck_ibuf_tb.sv
