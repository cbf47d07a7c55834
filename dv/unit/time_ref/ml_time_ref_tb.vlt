`verilator_config

// Event edges and resets are placed at computed times inside the clock period.
lint_off -rule ZERODLY -file "dv/unit/time_ref/*"
