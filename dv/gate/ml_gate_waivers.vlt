`verilator_config

// The netlist that Yosys writes is not written to our lint rules
lint_off -file "*/netlist_logic.v"
