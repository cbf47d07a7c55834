localparam real SAMPLE_RATE = 40.92e6;
localparam real TWO_PI = 6.283185307179586;
localparam real BAND_CARRIER[ML_BANDS] = '{1575.42e6, 1227.60e6, 1176.45e6};

class ml_satellite;
  ml_kind_e    kind;
  int          prn;
  ml_code_gen  code;
  real         amplitude                    = 1.0;  // level units before quantization
  real         doppler                      = 0.0;  // Hz
  real         doppler_rate                 = 0.0;  // Hz/s
  real         doppler_jerk                 = 0.0;  // Hz/s^2
  real         carrier_cycles               = 0.0;
  real         chip_fraction                = 0.0;
  real         carrier_frequency;
  real         chip_rate;
  int          references        [ML_ARMS];
  bit          ms_start;
  int          data_sign                    = 1;
  int unsigned chips_per_symbol;
  int unsigned symbol_chips                 = 0;
  ml_random    random;
  real         pilot_share                  = L1C_PILOT_SHARE;  // power of the L1C pilot

  // NAVIGATION DATA
  // Off by default, when every symbol takes a random sign. A code symbol or bit 1 is sent
  // as a negative sign, and the bits are drawn from the satellite's own generator. The FEC
  // is rate 1/2 with constraint length 7 (The New L2 Civil Signal, section New Signal
  // Availability). That document does not give the generators, so the customary pair of
  // that code, 171 and 133 octal, is the default.
  bit          navigation                   = 0;
  bit          coded                        = 0;
  bit   [6:0]  generator         [2]        = '{7'o171, 7'o133};
  bit          data_bits         [$];  // bits sent, oldest first
  bit          symbols           [$];  // signs sent, oldest first, 1 for negative
  bit   [5:0]  encoder                      = '0;  // previous six bits, newest in bit 5
  bit          second_symbol                = 0;
  longint unsigned chips_sent               = 0;

  // Code change at the next millisecond start, such as C/A appearing on L2
  bit          switch_pending               = 0;
  ml_kind_e    switch_kind;
  int          switch_prn;

  function new(ml_kind_e kind, int prn, int band, longint unsigned seed);
    bit [26:0] init[ML_LFSRS];
    ml_profile profile = new(kind);
    this.kind = kind;
    this.prn  = prn;
    satellite_init(kind, prn, init);
    code = new(profile, init);
    if (kind == KIND_L1C) code.set_weil(l1c_code(prn));
    carrier_frequency = BAND_CARRIER[band];
    chip_rate = real'(profile.ms_chips) * 1000.0;
    chips_per_symbol = symbol_length(kind, profile);
    random = new(seed);
    next_chip();
  endfunction

  static function int unsigned symbol_length(ml_kind_e kind, ml_profile profile);
    case (kind)
      KIND_L5: return profile.ms_chips * 10;
      KIND_L1C: return L1C_CHIPS;
      default: return profile.ms_chips * 20;
    endcase
  endfunction

  // Another L1C code or overlay phase for this satellite, from its next chip 0 on.
  // The symbols sent restart with it, so symbol k belongs to code period k.
  function void set_l1c_code(ml_l1c_code_t weil);
    code.set_weil(weil);
    symbol_chips = 0;
    symbols.delete();
    data_bits.delete();
    next_chip();
  endfunction

  // SUBCARRIERS
  // Signs at the position of the present sample inside its chip.
  function int boc11_sign();
    return chip_fraction < 0.5 ? 1 : -1;
  endfunction

  function int boc61_sign();
    return int'($floor(12.0 * chip_fraction)) % 2 == 1 ? -1 : 1;
  endfunction

  function void next_chip();
    if (switch_pending && code.ms_count == 0) switch_code();
    code.next_chip(references, ms_start);
    if (symbol_chips == 0) data_sign = navigation ? next_symbol() : random.chance(50) ? 1 : -1;
    symbol_chips = (symbol_chips + 1) % chips_per_symbol;
    chips_sent++;
  endfunction

  // Uncoded, each symbol is one bit. Coded, each bit u gives the symbols parity(r & G1)
  // and parity(r & G2) of the register r = 64 u + state, in that order.
  function int next_symbol();
    bit value;
    if (!coded) begin
      value = random.chance(50);
      data_bits.push_back(value);
    end else if (symbols.size() % 2 == 0) begin
      bit [6:0] register = {random.chance(50) ? 1'b1 : 1'b0, encoder};
      data_bits.push_back(register[6]);
      value = ^(register & generator[0]);
      second_symbol = ^(register & generator[1]);
      encoder = register[6:1];
    end else begin
      value = second_symbol;
    end
    symbols.push_back(value);
    return value ? -1 : 1;
  endfunction

  // The new code starts at chip 0 of the millisecond and the symbol count restarts with it.
  function void switch_code();
    bit [26:0] init[ML_LFSRS];
    ml_profile profile = new(switch_kind);
    kind = switch_kind;
    prn = switch_prn;
    satellite_init(kind, prn, init);
    code = new(profile, init);
    if (kind == KIND_L1C) code.set_weil(l1c_code(prn));
    chips_per_symbol = symbol_length(kind, profile);
    symbol_chips = 0;
    switch_pending = 0;
  endfunction

  function void switch_at_next_ms(ml_kind_e kind, int prn);
    switch_kind = kind;
    switch_prn = prn;
    switch_pending = 1;
  endfunction

  // Start later in the code, by whole chips
  function void delay_chips(int unsigned chips);
    repeat (chips) next_chip();
  endfunction

  function void contribute(ref real sum_i, ref real sum_q);
    real data, pilot, base_i, base_q, angle, cosine, sine;
    data  = real'(references[ML_ARM_DATA] * data_sign);
    pilot = real'(references[ML_ARM_PILOT]);
    if (kind == KIND_L5) begin
      base_i = data;
      base_q = pilot;
    end else if (kind == KIND_L1C) begin
      // Both components on the same carrier phase, the data one BOC(1,1) and the pilot
      // TMBOC, with three quarters of the power in the pilot.
      base_i = $sqrt(1.0 - pilot_share) * data * real'(boc11_sign()) +
          $sqrt(pilot_share) * pilot * real'(code.tmboc ? boc61_sign() : boc11_sign());
      base_q = 0.0;
    end else begin
      base_i = data + pilot;
      base_q = 0.0;
    end
    angle  = TWO_PI * carrier_cycles;
    cosine = $cos(angle);
    sine   = $sin(angle);
    sum_i += amplitude * (base_i * cosine - base_q * sine);
    sum_q += amplitude * (base_i * sine + base_q * cosine);
  endfunction

  function void advance(real dt);
    carrier_cycles += doppler * dt;
    carrier_cycles -= $floor(carrier_cycles);
    chip_fraction += chip_rate * (1.0 + doppler / carrier_frequency) * dt;
    while (chip_fraction >= 1.0) begin
      chip_fraction -= 1.0;
      next_chip();
    end
    doppler += doppler_rate * dt;
    doppler_rate += doppler_jerk * dt;
  endfunction
endclass

class ml_rf_gen;
  ml_satellite satellites     [ML_BANDS][$];
  real         noise_sigma    [ML_BANDS]     = '{3.0, 3.0, 3.0};
  real         dc_offset      [ML_BANDS]     = '{0.0, 0.0, 0.0};
  ml_random    random;
  int unsigned samples                       = 0;
  bit          identical_bands               = 0;  // L1 samples copied to L2 and L5

  // Pulsed interference, pulse_length samples at the start of every pulse_period
  int unsigned pulse_period   [ML_BANDS]     = '{0, 0, 0};
  int unsigned pulse_length   [ML_BANDS]     = '{0, 0, 0};
  real         pulse_level    [ML_BANDS]     = '{0.0, 0.0, 0.0};

  function new(longint unsigned seed);
    random = new(seed);
  endfunction

  function void add(int band, ml_satellite satellite);
    satellites[band].push_back(satellite);
  endfunction

  static function bit [3:0] quantize(real level);
    int code = int'($floor(level / 2.0));
    if (code > 7) code = 7;
    if (code < -8) code = -8;
    return 4'(code);
  endfunction

  // Codes of the next sample, band b in codes[2b] (I) and codes[2b+1] (Q)
  function void next(output bit [3:0] codes[2*ML_BANDS]);
    real noise_i, noise_q;
    for (int band = 0; band < ML_BANDS; band++) begin
      real sum_i = dc_offset[band], sum_q = dc_offset[band];
      if (band > 0 && identical_bands) begin
        codes[2*band]   = codes[0];
        codes[2*band+1] = codes[1];
        continue;
      end
      noise_i = noise_sigma[band] * random.gaussian();
      noise_q = noise_sigma[band] * random.gaussian();
      foreach (satellites[band][index]) satellites[band][index].contribute(sum_i, sum_q);
      if (pulse_period[band] != 0 && samples % pulse_period[band] < pulse_length[band]) begin
        sum_i += pulse_level[band];
        sum_q -= pulse_level[band];
      end
      codes[2*band]   = quantize(sum_i + noise_i);
      codes[2*band+1] = quantize(sum_q + noise_q);
      foreach (satellites[band][index]) satellites[band][index].advance(1.0 / SAMPLE_RATE);
    end
    samples++;
  endfunction
endclass
