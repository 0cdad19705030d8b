-f rtl/ck_icn.f
+incdir+dv/common
+incdir+dv/torus
dv/common/ck_ref_pkg.sv
dv/common/ck_phy_bfm.sv
dv/common/ck_axi_mem.sv
dv/common/ck_apb_host.sv
dv/common/ck_cmd_bfm.sv
dv/torus/ck_torus_pkg.sv
dv/torus/ck_torus_probe.sv
dv/torus/ck_torus_dut.sv
dv/torus/ck_torus_node.sv
dv/torus/ck_torus_tb.sv
