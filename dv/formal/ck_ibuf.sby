[tasks]
slots
flits
cover

[options]
slots: mode bmc
slots: depth 8
flits: mode bmc
flits: depth 9
cover: mode cover
cover: depth 10

[engines]
smtbmc yices

[script]
slots: read_slang -DSYNTHESIS -G FLITS=0 --top ck_ibuf_formal ck_pkg.sv ck_ram_1rw.sv ck_route.sv ck_credit.sv ck_ibuf.sv ck_ibuf_formal.sv
~slots: read_slang -DSYNTHESIS --top ck_ibuf_formal ck_pkg.sv ck_ram_1rw.sv ck_route.sv ck_credit.sv ck_ibuf.sv ck_ibuf_formal.sv
prep -top ck_ibuf_formal

[files]
rtl/pkg/ck_pkg.sv
rtl/common/ck_ram_1rw.sv
rtl/router/ck_route.sv
rtl/router/ck_credit.sv
rtl/router/ck_ibuf.sv
dv/formal/ck_ibuf_formal.sv
