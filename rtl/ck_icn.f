rtl/pkg/ck_pkg.sv
rtl/common/ck_ram_1rw.sv
rtl/common/ck_clock_gate.sv
rtl/common/ck_sync.sv
rtl/common/ck_reset_sync.sv
rtl/common/ck_fifo.sv
rtl/common/ck_rr_arb.sv
rtl/common/ck_age_arb.sv
rtl/router/ck_route.sv
rtl/router/ck_ibuf.sv
rtl/router/ck_xbar.sv
rtl/router/ck_credit.sv
rtl/router/ck_vcalloc.sv
rtl/router/ck_swalloc.sv
rtl/router/ck_obuf.sv
rtl/router/ck_router.sv
rtl/link/ck_link_pkg.sv
rtl/link/ck_link_crc.sv
rtl/link/ck_link_rx.sv
rtl/link/ck_link_train.sv
rtl/link/ck_link_credit.sv
rtl/link/ck_link_lp.sv
rtl/link/ck_link_tx.sv
rtl/link/ck_link.sv
rtl/pwr/ck_pwr.sv
rtl/ni/ck_csr_counter.sv
rtl/ni/ck_csr_conn.sv
rtl/ni/ck_csr_count.sv
rtl/ni/ck_csr.sv
rtl/ni/ck_inject_pkg.sv
rtl/ni/ck_inject_cmdq.sv
rtl/ni/ck_inject_msg.sv
rtl/ni/ck_inject_xfer.sv
rtl/ni/ck_inject_fetch.sv
rtl/ni/ck_inject_stage.sv
rtl/ni/ck_inject_send.sv
rtl/ni/ck_inject.sv
rtl/ni/ck_eject_rx.sv
rtl/ni/ck_eject_trk.sv
rtl/ni/ck_eject_wr.sv
rtl/ni/ck_eject_acct.sv
rtl/ni/ck_eject_release.sv
rtl/ni/ck_eject_resp.sv
rtl/ni/ck_eject_msg.sv
rtl/ni/ck_eject.sv
rtl/top/ck_icn.sv
