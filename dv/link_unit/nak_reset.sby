[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 4

[engines]
smtbmc boolector

[script]
read_slang -DSYNTHESIS --top ck_link_rx_reset_miter ck_pkg.sv ck_link_pkg.sv ck_link_crc.sv ck_link_rx.sv ck_link_rx_reset_miter.sv
prep -top ck_link_rx_reset_miter
flatten
cd ck_link_rx_reset_miter
select -assert-count 1 $driver$u_gate.nak_request
connect -port $driver$u_gate.nak_request AD 1'1
cd ..

[files]
rtl/pkg/ck_pkg.sv
rtl/link/ck_link_pkg.sv
rtl/link/ck_link_crc.sv
rtl/link/ck_link_rx.sv
dv/link_unit/ck_link_rx_reset_miter.sv
