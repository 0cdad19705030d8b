`verilator_config
// Only the RTL and the cover points of this folder are measured, so the testbenches carry no
// line counters. The top bench's test block alone had 21,000 of them.
coverage_off -file "dv/common/*"
coverage_off -file "dv/crc/*"
coverage_off -file "dv/eject_unit/*"
coverage_off -file "dv/formal/*"
coverage_off -file "dv/inject_unit/*"
coverage_off -file "dv/link/*"
coverage_off -file "dv/link_unit/*"
coverage_off -file "dv/mutants/*"
coverage_off -file "dv/router/*"
coverage_off -file "dv/router_alloc/*"
coverage_off -file "dv/router_unit/*"
coverage_off -file "dv/top/*"
coverage_off -file "dv/torus/*"
