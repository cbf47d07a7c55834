`verilator_config

// The scrambler shifts in 32 random bits a cycle, so its top bits are never
// read. It exists only in simulation.
lint_off -rule UNUSEDSIGNAL -file "rtl/lib/ml_ram_*.v" -match "*'scramble_word'*"

// Every module includes the constant files whole, so most of their constants
// are unused in any one module. Verilator files such a warning under the
// including module, so the waiver has to cover every RTL file.
lint_off -rule UNUSEDPARAM -file "rtl/*"

// The event input and the loop processor's command results wait for the time
// base and the loop processor, which are not built yet.
lint_off -rule UNUSEDSIGNAL -file "rtl/top/ml_baseband.v" -match "*'event_in'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/top/ml_baseband.v" -match "*'loop_*'*"
