`verilator_config

// The channel strides in the register include are integers set from 16-bit
// literals. The values are exact, so the width warning is waived here.
lint_off -rule WIDTHEXPAND -file "*" -match "*CHANNEL_*STRIDE*"
