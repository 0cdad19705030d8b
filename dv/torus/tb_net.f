-f rtl/ck_icn.f
+incdir+dv/common
+incdir+dv/torus
dv/common/ck_ref_pkg.sv
dv/common/ck_phy_bfm.sv
dv/torus/ck_net_node.sv
dv/torus/ck_net_tb.sv
-GNODES=32
