`verilator_config

// A unit netlist has no parameters, so the configuration and the port types its parent passes
// are dropped. A port of the RTL that the netlist lacks still stops the build.
lint_off -rule PINNOTFOUND -file "*" -match "Parameter not found: 'CFG'"
lint_off -rule PINNOTFOUND -file "*" -match "Parameter not found: '*_req_t'"
lint_off -rule PINNOTFOUND -file "*" -match "Parameter not found: '*_rsp_t'"
