`verilator_config

// A unit netlist has no parameters, so the configuration its parent passes is dropped. A port
// of the RTL that the netlist lacks still stops the build.
lint_off -rule PINNOTFOUND -file "*" -match "Parameter not found: 'CFG'"
