`verilator_config

// The netlist and the platform's cell models are not written to our lint rules
lint_off -file "*/1_2_yosys.v"
lint_off -file "*/cells_verilator.v"
lint_off -file "*/dff.v"
