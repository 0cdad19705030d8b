-f rtl/ck_icn.f
dv/common/ck_phy_bfm.sv
dv/link/ck_link_tb_source.sv
dv/link/ck_link_tb_sink.sv
dv/link/ck_link_tb.sv
+incdir+dv/formal
dv/formal/ck_link_sva_bind.sv
