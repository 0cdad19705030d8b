[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top ck_link_formal ck_pkg.sv ck_link_pkg.sv ck_link_crc_zero.sv ck_ram_1rw.sv ck_link_credit.sv ck_link_tx.sv ck_link_rx.sv ck_link_formal.sv
prep -top ck_link_formal

[files]
rtl/pkg/ck_pkg.sv
rtl/link/ck_link_pkg.sv
dv/formal/ck_link_crc_zero.sv
rtl/common/ck_ram_1rw.sv
rtl/link/ck_link_credit.sv
rtl/link/ck_link_tx.sv
rtl/link/ck_link_rx.sv
dv/formal/ck_link_formal.sv
