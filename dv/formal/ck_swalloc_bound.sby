[tasks]
prove
tight
stalls
cover

[options]
prove: mode prove
tight: mode prove
stalls: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
tight: abc pdr
stalls: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS --top ck_swalloc_bound_formal ck_pkg.sv ck_rr_arb.sv ck_age_arb.sv ck_swalloc.sv ck_swalloc_bound_formal.sv
tight: read_slang -DSYNTHESIS -G BOUND=14 --top ck_swalloc_bound_formal ck_pkg.sv ck_rr_arb.sv ck_age_arb.sv ck_swalloc.sv ck_swalloc_bound_formal.sv
stalls: read_slang -DSYNTHESIS -G STALLS=1 --top ck_swalloc_bound_formal ck_pkg.sv ck_rr_arb.sv ck_age_arb.sv ck_swalloc.sv ck_swalloc_bound_formal.sv
cover: read_slang -DSYNTHESIS --top ck_swalloc_bound_formal ck_pkg.sv ck_rr_arb.sv ck_age_arb.sv ck_swalloc.sv ck_swalloc_bound_formal.sv
prep -top ck_swalloc_bound_formal

[files]
rtl/pkg/ck_pkg.sv
rtl/common/ck_rr_arb.sv
rtl/common/ck_age_arb.sv
rtl/router/ck_swalloc.sv
dv/formal/ck_swalloc_bound_formal.sv
