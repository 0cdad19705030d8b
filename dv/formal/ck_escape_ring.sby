[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top ck_escape_ring_formal ck_pkg.sv ck_credit.sv ck_escape_ring_formal.sv
prep -top ck_escape_ring_formal

[files]
rtl/pkg/ck_pkg.sv
rtl/router/ck_credit.sv
dv/formal/ck_escape_ring_formal.sv
