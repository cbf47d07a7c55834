`verilator_config

// Testbench arithmetic mixes widths freely; the shared include files are pulled into the
// testbench packages as well.
lint_off -rule WIDTHEXPAND -file "dv/*"
lint_off -rule WIDTHTRUNC -file "dv/*"
lint_off -rule WIDTHEXPAND -file "rtl/include/*"
lint_off -rule WIDTHTRUNC -file "rtl/include/*"

// The sample clock phase is a run-time delay by design.
lint_off -rule ZERODLY -file "dv/tb/ml_tb_top.sv"
