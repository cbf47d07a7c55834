`verilator_config

// The bench passes register offsets and words through int arguments and
// compares every value as a longint, so width changes there are intended.
lint_off -rule WIDTHEXPAND -file "dv/unit/loop_smoke/*"
lint_off -rule WIDTHTRUNC -file "dv/unit/loop_smoke/*"
