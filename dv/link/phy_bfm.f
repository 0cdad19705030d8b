rtl/pkg/ck_pkg.sv
dv/common/ck_phy_bfm.sv
dv/link/ck_phy_bfm_tb.sv
