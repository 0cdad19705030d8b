dv/cover/testbench.vlt
dv/cover/ck_cover_router.sv
dv/cover/ck_cover_link.sv
dv/cover/ck_cover_link_rx.sv
dv/cover/ck_cover_pwr.sv
dv/cover/ck_cover_inject.sv
dv/cover/ck_cover_eject.sv
dv/cover/ck_cover_tracker.sv
dv/cover/ck_cover_csr.sv
dv/cover/ck_cover_bind.sv
