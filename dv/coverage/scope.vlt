`verilator_config

// Only rtl/ is measured. The cover properties of the checkers are user points
// and stay in.
coverage_off -file "dv/*"

// The twiddle ROM is a generated constant table of 512 nested selects. Its
// branch counters made a coverage build of the FFT testbench take over twenty
// minutes, and every FFT mutant rebuilds it, so it is left out. The FFT tests
// compare every transform bit exactly with the model.
coverage_off -file "rtl/fft/ml_fft_twiddle_rom.v"
