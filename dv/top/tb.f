-f rtl/ck_icn.f
+incdir+dv/common
dv/common/ck_ref_pkg.sv
dv/common/ck_phy_bfm.sv
dv/common/ck_axi_mem.sv
dv/common/ck_apb_host.sv
dv/common/ck_cmd_bfm.sv
dv/top/ck_top_node.sv
dv/top/ck_top_tb.sv
