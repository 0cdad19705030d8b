read_slang --top ck_inject_reduced -f rtl/ck_icn.f syn/pnr_reduced.sv -DSYNTHESIS
hierarchy -top ck_inject_reduced
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u w:*enable_latched %ci1:+[Q] %d
check -assert -noinit
write_rtlil build/elab/ck_inject_reduced.il

design -reset
read_slang --top ck_eject_reduced -f rtl/ck_icn.f syn/pnr_reduced.sv -DSYNTHESIS
hierarchy -top ck_eject_reduced
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u w:*enable_latched %ci1:+[Q] %d
check -assert -noinit
write_rtlil build/elab/ck_eject_reduced.il

design -reset
read_slang --top ck_csr_reduced -f rtl/ck_icn.f syn/pnr_reduced.sv -DSYNTHESIS
hierarchy -top ck_csr_reduced
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u w:*enable_latched %ci1:+[Q] %d
check -assert -noinit
write_rtlil build/elab/ck_csr_reduced.il

design -reset
read_slang --top ck_vcalloc_reduced -f rtl/ck_icn.f syn/pnr_reduced.sv -DSYNTHESIS
hierarchy -top ck_vcalloc_reduced
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u w:*enable_latched %ci1:+[Q] %d
check -assert -noinit
write_rtlil build/elab/ck_vcalloc_reduced.il
