localparam real TwoPi = 6.283185307179586;

// Initial LFSR states of satellite prn for a test profile
function automatic void satellite_states(int profile_index, int prn,
                                         output bit [ML_LFSR_BITS-1:0] states[ML_LFSRS]);
  bit [ML_LFSR_BITS-1:0] g2 = 27'h3FF;
  bit [ML_LFSR_BITS-1:0] xb_i = 27'h1FFF;
  bit [ML_LFSR_BITS-1:0] xb_q;
  bit [ML_LFSR_BITS-1:0] cm = 27'(32'h0123_4567 * prn + 32'h9E37_79B9) | 27'h1;
  bit [ML_LFSR_BITS-1:0] cl = 27'(32'h89AB_CDEF * prn + 32'h7F4A_7C15) | 27'h2;

  for (int step = 0; step < 31 * prn; step++)
  g2 = ml_cgen_model::galois_step(g2, ml_test_profiles::g2_taps());
  for (int step = 0; step < 113 * prn; step++)
  xb_i = ml_cgen_model::galois_step(xb_i, ml_test_profiles::xb_taps());
  xb_q = xb_i;
  for (int step = 0; step < 4001; step++)
  xb_q = ml_cgen_model::galois_step(xb_q, ml_test_profiles::xb_taps());

  case (profile_index)
    ml_test_profiles::ProfileCa: states = '{27'h3FF, g2, 27'h0};
    ml_test_profiles::ProfileL2c: states = '{cl, cm, 27'h0};
    ml_test_profiles::ProfileL2Detect: states = '{27'h3FF, cm, g2};
    default: states = '{27'h1FFF, xb_i, xb_q};
  endcase
endfunction

// Composite chip source of one satellite, written from the code generator
// rules, kept apart from the model so that a shared slip cannot hide
class ml_acq_chips;
  ml_profile profile;
  bit [ML_LFSR_BITS-1:0] init[ML_LFSRS];
  bit [ML_LFSR_BITS-1:0] state[ML_LFSRS];
  int unsigned counter[ML_LFSRS];
  int unsigned ms_count;
  int unsigned sec_index[ML_ARMS];
  bit parity;

  function new(ml_profile profile, bit [ML_LFSR_BITS-1:0] init[ML_LFSRS]);
    this.profile = profile;
    this.init = init;
    for (int k = 0; k < ML_LFSRS; k++) begin
      state[k]   = init[k];
      counter[k] = 0;
    end
    ms_count = 0;
    sec_index = '{0, 0};
    parity = 0;
  endfunction

  function void next(output int references[ML_ARMS]);
    for (int a = 0; a < ML_ARMS; a++) begin
      bit chip = 0;
      references[a] = 0;
      if (profile.arm_slots[a][parity]) begin
        for (int k = 0; k < ML_LFSRS; k++) if (profile.arm_select[a][k]) chip ^= state[k][0];
        if (profile.sec_length[a] != 0 && profile.sec_code[a][sec_index[a]]) chip = !chip;
        references[a] = chip ? -1 : 1;
      end
    end

    for (int k = 0; k < ML_LFSRS; k++) begin
      if (!profile.lfsr_slots[k][parity]) continue;
      if (profile.short_count[k] != 0 && counter[k] + 1 == profile.short_count[k]) begin
        state[k]   = init[k];
        counter[k] = 0;
      end else begin
        state[k] = state[k][0] ? (state[k] >> 1) ^ profile.taps[k] : state[k] >> 1;
        counter[k]++;
      end
    end

    ms_count++;
    if (ms_count == profile.ms_chips) begin
      ms_count = 0;
      for (int k = 0; k < ML_LFSRS; k++) begin
        if (profile.restart[k]) begin
          state[k]   = init[k];
          counter[k] = 0;
        end
      end
      for (int a = 0; a < ML_ARMS; a++)
      if (profile.sec_length[a] != 0) sec_index[a] = (sec_index[a] + 1) % profile.sec_length[a];
    end
    parity = !parity;
  endfunction
endclass

// SIGNAL GENERATOR
// One satellite in complex Gaussian noise, quantized to 4-bit codes. BPSK
// signals put both arms on I, L5 puts the pilot on Q.
class ml_acq_signal;
  ml_profile profile;
  int profile_index;
  bit [ML_LFSR_BITS-1:0] states[ML_LFSRS];
  ml_random random;

  real sample_rate = 2.046e6;
  real carrier_frequency = 1575.42e6;
  real doppler = 0.0;  // Hz
  real cn0_dbhz = 38.0;
  real noise_sigma = 3.0;  // levels, each of I and Q
  real code_delay = 0.0;  // composite chips into the code at sample 0
  real carrier_phase = 0.0;  // cycles at sample 0
  bit data_on = 1;
  int unsigned symbol_chips;  // composite chips a data symbol
  int unsigned symbol_offset;  // chips from the code start to a symbol edge

  function new(int profile_index, int prn, longint unsigned seed);
    this.profile_index = profile_index;
    profile = ml_test_profiles::by_index(profile_index);
    satellite_states(profile_index, prn, states);
    random = new(seed);
    if (profile_index == ml_test_profiles::ProfileL5) begin
      carrier_frequency = 1176.45e6;
      symbol_chips = 10 * 10230;
    end else if (profile_index == ml_test_profiles::ProfileCa) begin
      symbol_chips = 20 * 1023;
    end else begin
      carrier_frequency = 1227.60e6;
      symbol_chips = 20 * 1023;
    end
    symbol_offset = period_chips() * random.range(0, symbol_chips / period_chips() - 1);
  endfunction

  function int unsigned period_chips();
    return profile.ms_chips * profile.period_ms;
  endfunction

  function real chip_rate();
    return real'(profile.ms_chips) * 1000.0 * (1.0 + doppler / carrier_frequency);
  endfunction

  function real amplitude();
    return noise_sigma * $sqrt(2.0 * (10.0 ** (cn0_dbhz / 10.0)) / sample_rate);
  endfunction

  // Code phase in composite chips at sample k, modulo the code period
  function real code_phase(longint k);
    real phase = code_delay + chip_rate() * real'(k) / sample_rate;
    real period = real'(period_chips());
    return phase - period * $floor(phase / period);
  endfunction

  // Nearest level in -7 to 7, so that noise never forms the marked code
  static function bit [3:0] quantize(real level);
    int code = int'($floor(level + 0.5));
    if (code > 7) code = 7;
    if (code < -7) code = -7;
    return 4'(code);
  endfunction

  // Samples 0 to count-1, I code in bits 7:4 and Q code in bits 3:0
  function void fill(int unsigned count, ref byte unsigned samples[]);
    ml_acq_chips chips = new(profile, states);
    int references[ML_ARMS];
    longint chip_index = 0;
    real chip_step = chip_rate() / sample_rate;
    real scale = amplitude();
    real arm_scale = (profile_index == ml_test_profiles::ProfileL5) ? scale / $sqrt(2.0) : scale;
    real start = code_delay;
    int data_sign = 1;

    // Chips from the code start up to the whole delay
    chips.next(references);
    for (longint i = 0; i < longint'($floor(start)); i++) begin
      chips.next(references);
      chip_index++;
    end

    samples = new[count];
    for (int unsigned k = 0; k < count; k++) begin
      real position = start + chip_step * real'(k);
      real phase = TwoPi * (carrier_phase + doppler * real'(k) / sample_rate);
      real base_i, base_q, level_i, level_q;

      while (real'(chip_index + 1) <= position) begin
        chips.next(references);
        chip_index++;
        if (data_on && (chip_index % symbol_chips) == symbol_offset)
          data_sign = random.chance(50) ? 1 : -1;
      end

      if (profile_index == ml_test_profiles::ProfileL5) begin
        base_i = arm_scale * real'(references[ML_ARM_DATA] * data_sign);
        base_q = arm_scale * real'(references[ML_ARM_PILOT]);
      end else begin
        base_i = arm_scale * real'(references[ML_ARM_DATA] * data_sign + references[ML_ARM_PILOT]);
        base_q = 0.0;
      end

      level_i = base_i * $cos(phase) - base_q * $sin(phase) + noise_sigma * random.gaussian();
      level_q = base_i * $sin(phase) + base_q * $cos(phase) + noise_sigma * random.gaussian();
      samples[k] = {quantize(level_i), quantize(level_q)};
    end
  endfunction
endclass
