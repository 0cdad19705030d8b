[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top ck_vcalloc_formal ck_pkg.sv ck_route.sv ck_credit.sv ck_vcalloc.sv ck_vcalloc_formal.sv
prep -top ck_vcalloc_formal

[files]
rtl/pkg/ck_pkg.sv
rtl/router/ck_route.sv
rtl/router/ck_credit.sv
rtl/router/ck_vcalloc.sv
dv/formal/ck_vcalloc_formal.sv
