`verilator_config

// Bench and model arithmetic mixes widths freely
lint_off -rule WIDTHEXPAND -file "dv/*"
lint_off -rule WIDTHTRUNC -file "dv/*"
