read_slang --top ck_icn -f rtl/ck_icn.f -DSYNTHESIS
hierarchy -top ck_icn
proc
opt_clean
# The clock gates' enable latches are the only intended latches.
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u w:*enable_latched %ci1:+[Q] %d
check -assert -noinit
write_rtlil build/elab/ck_icn.il
