class ml_multipath_signal;
  // Code phase is kept in 1/2^24 of a nominal sample, so that a chip is exactly
  // 20 x 2^24 units at 20.46 Msps and zero code Doppler has no rounding.
  localparam longint SampleUnits = 64'd1 << 24;
  localparam longint ChipUnits = 20 * SampleUnits;
  localparam int CodeChips = 1023;
  localparam longint PeriodUnits = CodeChips * ChipUnits;
  localparam real SampleRate = 20.46e6;
  localparam real ChipRate = 1.023e6;
  localparam real TwoPi = 6.283185307179586;

  int code[CodeChips];

  // DIRECT PATH
  longint phase;  // code phase of the next sample
  longint rate;  // units a sample
  bit [31:0] carrier_phase;
  bit [31:0] carrier_rate;
  real amplitude = 2.5;
  real sigma = 1.5;
  bit filter = 1'b1;  // average over the sample interval

  // REFLECTION
  longint reflection_delay;
  real reflection_gain;
  real reflection_amplitude = 0.5;

  // TABLES
  // Carrier and noise come from tables to keep the generator cheap per sample.
  localparam int CarrierBits = 12;
  localparam int NoiseEntries = 1 << 16;
  real cosine[1 << CarrierBits];
  real sine[1 << CarrierBits];
  real noise[NoiseEntries];

  // The code is built here from the test taps, apart from the model's
  // generator, with bit 0 of each Galois state as the output.
  function new(bit [ML_LFSR_BITS-1:0] g1_init, bit [ML_LFSR_BITS-1:0] g2_init);
    bit [ML_LFSR_BITS-1:0] g1 = g1_init;
    bit [ML_LFSR_BITS-1:0] g2 = g2_init;
    bit [ML_LFSR_BITS-1:0] g1_taps = ml_test_profiles::g1_taps();
    bit [ML_LFSR_BITS-1:0] g2_taps = ml_test_profiles::g2_taps();

    for (int n = 0; n < CodeChips; n++) begin
      code[n] = (g1[0] ^ g2[0]) ? -1 : 1;
      g1 = (g1 >> 1) ^ (g1[0] ? g1_taps : '0);
      g2 = (g2 >> 1) ^ (g2[0] ? g2_taps : '0);
    end
    for (int k = 0; k < (1 << CarrierBits); k++) begin
      real angle = (real'(k) + 0.5) / real'(1 << CarrierBits) * TwoPi;
      cosine[k] = $cos(angle);
      sine[k]   = $sin(angle);
    end
    for (int k = 0; k < NoiseEntries; k++) noise[k] = gaussian();
  endfunction

  // Code Doppler in chips a second, returned as the rate actually used
  function real set_doppler(real chips_per_second);
    rate = longint'($rtoi(real'(SampleUnits) * (1.0 + chips_per_second / ChipRate) + 0.5));
    return (real'(rate) / real'(SampleUnits) - 1.0) * ChipRate;
  endfunction

  function void set_carrier(real hertz);
    carrier_rate = 32'($rtoi(hertz / SampleRate * 4294967296.0));
  endfunction

  // Reflection in phase or in antiphase
  function void set_reflection(real delay_chips, bit antiphase);
    reflection_delay = longint'($rtoi(delay_chips * real'(ChipUnits) + 0.5));
    reflection_gain  = antiphase ? -reflection_amplitude : reflection_amplitude;
  endfunction

  // Engine code rate that follows the direct path exactly, 2^32 chips a sample
  function real engine_rate();
    return real'(rate) * 4294967296.0 / real'(ChipUnits);
  endfunction

  // Direct-path phase in chips, within the code period
  function real phase_chips();
    return real'(phase) / real'(ChipUnits);
  endfunction

  // Places the direct path on the engine's chip and code fraction
  function void align(int chip, bit [31:0] fraction);
    phase = longint'(chip) * ChipUnits + ((longint'(fraction) * 20) >> 8);
  endfunction

  static function real gaussian();
    real u1 = (real'($urandom) + 1.0) / 4294967297.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TwoPi * u2);
  endfunction

  static function bit [3:0] level(real value);
    real top = real'(ML_TRACK_LEVEL_MAX);
    real limited = value > top ? top : (value < -top ? -top : value);
    return 4'($rtoi($floor(limited + 0.5)));
  endfunction

  // Code of one ray at a sample. With the filter on, the code is averaged
  // over the sample interval, so a sample that straddles a chip edge carries
  // the edge position in its level.
  function real ray(longint centre);
    longint start = centre - rate / 2;
    longint stop;
    int first;
    int last;

    if (start < 0) start += PeriodUnits;
    if (!filter) return real'(code[int'(centre/ChipUnits)]);
    stop  = start + rate;
    first = int'(start / ChipUnits);
    last  = int'(stop / ChipUnits);
    if (first == last) return real'(code[first]);
    return (real'(code[first]) * real'(longint'(last) * ChipUnits - start) +
            real'(code[last % CodeChips]) * real'(stop - longint'(last) * ChipUnits)) /
        real'(rate);
  endfunction

  function bit [7:0] next_sample();
    longint reflected = phase - reflection_delay;
    real chip_sum;
    int angle = int'(carrier_phase >> (32 - CarrierBits));
    real i;
    real q;

    if (reflected < 0) reflected += PeriodUnits;
    chip_sum = ray(phase) + reflection_gain * ray(reflected);
    i = amplitude * chip_sum * cosine[angle];
    q = amplitude * chip_sum * sine[angle];
    if (sigma > 0.0) begin
      i += sigma * noise[$urandom_range(NoiseEntries-1)];
      q += sigma * noise[$urandom_range(NoiseEntries-1)];
    end

    phase += rate;
    if (phase >= PeriodUnits) phase -= PeriodUnits;
    carrier_phase += carrier_rate;
    return {level(i), level(q)};
  endfunction

  function void fill(ref bit [7:0] samples[ML_BLOCK_SAMPLES]);
    for (int n = 0; n < ML_BLOCK_SAMPLES; n++) samples[n] = next_sample();
  endfunction
endclass
