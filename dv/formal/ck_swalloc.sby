[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top ck_swalloc_formal ck_pkg.sv ck_rr_arb.sv ck_age_arb.sv ck_swalloc.sv ck_swalloc_formal.sv
prep -top ck_swalloc_formal

[files]
rtl/pkg/ck_pkg.sv
rtl/common/ck_rr_arb.sv
rtl/common/ck_age_arb.sv
rtl/router/ck_swalloc.sv
dv/formal/ck_swalloc_formal.sv
