`verilator_config

// Only rtl/ is measured. The cover properties of the checkers are user points
// and stay in.
coverage_off -file "dv/*"
