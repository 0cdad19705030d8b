rtl/pkg/ck_pkg.sv
rtl/common/ck_ram_1rw.sv
rtl/common/ck_clock_gate.sv
rtl/common/ck_sync.sv
rtl/common/ck_reset_sync.sv
rtl/common/ck_fifo.sv
rtl/common/ck_rr_arb.sv
rtl/common/ck_age_arb.sv
rtl/router/ck_router.sv
rtl/link/ck_link.sv
rtl/ni/ck_csr.sv
rtl/ni/ck_inject.sv
rtl/ni/ck_eject.sv
rtl/top/ck_icn.sv
