`verilator_config
// Package constants and helpers serve every unit and the testbenches, not each top.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ck_pkg.sv"
// Reserved header and descriptor fields are carried through without being read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/ck_pkg.sv"
// The injection side drives only the AXI read channels and the ejection side only the writes.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ck_icn.sv" -match "*axi_req_inject*"
// Host inputs are fed by the interface, which needs no occupancy for training words.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ck_icn.sv" -match "*in_occupancy*"
// The synchronizer's last stage is the block's asynchronous reset, as intended.
lint_off -rule SYNCASYNCNET -file "*rtl/common/ck_reset_sync.sv"
// Hard macro and cell declarations have ports and no body.
lint_off -file "*syn/asap7_blackbox.sv"
