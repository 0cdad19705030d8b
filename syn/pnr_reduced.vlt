`verilator_config
// The layout tops share one file with their configuration package.
lint_off -rule DECLFILENAME -file "*syn/pnr_reduced.sv"
// A top's reset is a port here, where the block has its reset synchronizer.
lint_off -rule SYNCASYNCNET -file "*syn/pnr_reduced.sv"
// Each top takes one configuration of the package and leaves the others.
lint_off -rule UNUSEDPARAM -file "*syn/pnr_reduced.sv" -match "*_REDUCED_CFG'"
// The link package serves the link only, which no reduced top contains.
lint_off -rule UNUSEDPARAM -file "*rtl/link/ck_link_pkg.sv"
// Connection and tracker indexes keep their full-size widths when a table shrinks, so their
// upper bits select nothing.
lint_off -rule WIDTHTRUNC -file "*rtl/ni/ck_*.sv" -match "*bit index, not*"
lint_off -rule WIDTHTRUNC -file "*rtl/ni/ck_eject_release.sv" -match "*'grant_idx'*"
lint_off -rule WIDTHTRUNC -file "*rtl/ni/ck_eject_msg.sv" -match "*'ram_addr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ni/ck_eject_*.sv" -match "Bits of signal are not used*"
