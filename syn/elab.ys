read_slang --top ck_icn -f rtl/ck_icn.f -DSYNTHESIS
hierarchy -top ck_icn
proc
opt_clean
# The clock gate's latch is the one intended latch.
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u ck_clock_gate %d
check -assert -noinit
write_rtlil build/elab/ck_icn.il
