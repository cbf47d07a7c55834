`verilator_config

// The netlist that Yosys writes is not written to our lint rules
lint_off -file "*/netlist_logic.v"

// In the netlist some bits of a unit's output bus feed logic inside the unit that drives
// other bits of the same bus, which Verilator reports as a loop of the whole bus
// (acq_loop_data of ml_acq). It evaluates such a bus until it settles, so only speed is
// lost.
lint_off -rule UNOPTFLAT -file "*/netlist_logic.v"
