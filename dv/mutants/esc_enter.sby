# Planted fault M06 is equivalent. ck_vcalloc is the only reader of esc_enter, so ck_route
# is checked for every bid and arriving header of a router together with ck_vcalloc behind
# them. Both copies start with every register at zero and reset may come at any time, so
# every run from reset is covered. Undefined bits of out-of-range reads are zero in both.
# The faulty ck_route.sv is written by `python3 scripts/mutants.py apply M06 build/formal/M06`.
[options]
mode prove
depth 1

[engines]
abc &get; &scorr; &put; pdr

[script]
read_slang -DSYNTHESIS --top ck_esc_enter_top ck_pkg.sv ck_route_gate.sv ck_vcalloc.sv ck_route_bank.sv ck_esc_enter_top.sv
rename ck_esc_enter_top gate
read_slang -DSYNTHESIS --top ck_esc_enter_top ck_pkg.sv ck_route.sv ck_vcalloc.sv ck_route_bank.sv ck_esc_enter_top.sv
rename ck_esc_enter_top gold
proc
techmap t:$shiftx t:$shift
setundef -zero
setundef -init -zero
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[files]
rtl/pkg/ck_pkg.sv
rtl/router/ck_route.sv
rtl/router/ck_vcalloc.sv
ck_route_gate.sv build/formal/M06/rtl/router/ck_route.sv
dv/mutants/ck_route_bank.sv
dv/mutants/ck_esc_enter_top.sv
