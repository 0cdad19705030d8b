rtl/pkg/ck_pkg.sv
rtl/common/ck_ram_1rw.sv
rtl/common/ck_fifo.sv
rtl/common/ck_rr_arb.sv
rtl/common/ck_clock_gate.sv
rtl/router/ck_credit.sv
rtl/ni/ck_inject_pkg.sv
rtl/ni/ck_inject_cmdq.sv
rtl/ni/ck_inject_msg.sv
rtl/ni/ck_inject_fetch.sv
rtl/ni/ck_inject_xfer.sv
rtl/ni/ck_inject_stage.sv
rtl/ni/ck_inject_send.sv
rtl/ni/ck_inject.sv
dv/inject_unit/ck_inject_tb.sv
