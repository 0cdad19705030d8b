-f rtl/ck_icn.f
dv/common/ck_phy_bfm.sv
dv/link_unit/ck_link_unit_tb.sv
