[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS --top ck_swalloc_bound_formal ck_pkg.sv ck_rr_arb.sv ck_age_arb.sv ck_swalloc.sv ck_swalloc_bound_formal.sv
prep -top ck_swalloc_bound_formal

[files]
rtl/pkg/ck_pkg.sv
rtl/common/ck_rr_arb.sv
rtl/common/ck_age_arb.sv
rtl/router/ck_swalloc.sv
dv/formal/ck_swalloc_bound_formal.sv
