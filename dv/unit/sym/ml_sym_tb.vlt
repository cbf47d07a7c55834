`verilator_config

// Testbench and model arithmetic mixes widths freely.
lint_off -rule WIDTHEXPAND -file "dv/*"
lint_off -rule WIDTHTRUNC -file "dv/*"
lint_off -rule WIDTHEXPAND -file "rtl/include/*"
lint_off -rule WIDTHTRUNC -file "rtl/include/*"
