`verilator_config

// Model and testbench arithmetic mixes widths freely, and the include files are
// pulled into the testbench packages.
lint_off -rule WIDTHEXPAND -file "dv/*"
lint_off -rule WIDTHTRUNC -file "dv/*"
lint_off -rule WIDTHEXPAND -file "rtl/include/*"
lint_off -rule WIDTHTRUNC -file "rtl/include/*"
