`verilator_config

// The scrambler shifts in 32 random bits a cycle, so its top bits are never
// read. It exists only in simulation.
lint_off -rule UNUSEDSIGNAL -file "rtl/lib/ml_ram_*.v" -match "*'scramble_word'*"

// Every module includes the constant files whole, so most of their constants
// are unused in any one module. Verilator files such a warning under the
// including module, so the waiver has to cover every RTL file.
lint_off -rule UNUSEDPARAM -file "rtl/*"

// The input FIFO's entry address and entry writes take the write-side reset as
// data, so that the reset closes the writes before the address can move.
lint_off -rule SYNCASYNCNET -file "rtl/lib/ml_reset_sync.v" -match "*u_fe_input.u_write_reset_sync.reset_last*"
