[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top ck_eject_formal ck_pkg.sv ck_ram_1rw.sv ck_fifo.sv ck_rr_arb.sv ck_eject_rx.sv ck_eject_trk.sv ck_eject_wr.sv ck_eject_acct.sv ck_eject_release.sv ck_eject_resp.sv ck_eject_msg.sv ck_eject.sv ck_eject_formal.sv
prep -top ck_eject_formal

[files]
rtl/pkg/ck_pkg.sv
rtl/common/ck_ram_1rw.sv
rtl/common/ck_fifo.sv
rtl/common/ck_rr_arb.sv
rtl/ni/ck_eject_rx.sv
rtl/ni/ck_eject_trk.sv
rtl/ni/ck_eject_wr.sv
rtl/ni/ck_eject_acct.sv
rtl/ni/ck_eject_release.sv
rtl/ni/ck_eject_resp.sv
rtl/ni/ck_eject_msg.sv
rtl/ni/ck_eject.sv
dv/formal/ck_eject_formal.sv
