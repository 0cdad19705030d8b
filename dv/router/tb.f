-f rtl/ck_icn.f
+incdir+dv/common
+incdir+dv/router
dv/router/ck_router_tb_pkg.sv
dv/router/ck_router_src.sv
dv/router/ck_router_sink.sv
dv/router/ck_router_tb.sv
+incdir+dv/formal
dv/formal/ck_ibuf_sva_bind.sv
dv/formal/ck_alloc_sva_bind.sv
