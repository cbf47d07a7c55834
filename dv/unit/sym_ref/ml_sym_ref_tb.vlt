`verilator_config

// Bench and model arithmetic is done in int, and fields are cut from it.
lint_off -rule WIDTHEXPAND -file "dv/unit/sym_ref/*"
lint_off -rule WIDTHTRUNC -file "dv/unit/sym_ref/*"
lint_off -rule WIDTHEXPAND -file "dv/model/ml_sym_ref.svh"
lint_off -rule WIDTHTRUNC -file "dv/model/ml_sym_ref.svh"
