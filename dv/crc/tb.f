rtl/pkg/ck_pkg.sv
dv/crc/ck_crc_distance_tb.sv
