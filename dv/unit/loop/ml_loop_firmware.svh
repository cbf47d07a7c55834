// Loop program settings as firmware writes them to the data RAM
class ml_loop_firmware;
  localparam real SampleRate = 20.46e6;
  localparam real FreqScale = 1099511627776.0 / SampleRate;  // W_FREQ units a Hz
  localparam real CodeScale = 4294967296.0 / SampleRate;  // code rate units a chip/s

  // Channel words and mode bits of the program
  localparam int WordMode = 0;
  localparam int WordFreq = 1;
  localparam int WordAccel = 2;
  localparam int WordCodeNominal = 3;
  localparam int WordAid = 4;
  localparam int WordPower = 7;
  localparam int WordNoise = 8;
  localparam int WordNbd = 9;
  localparam int WordCn0 = 10;
  localparam int WordXfreq = 11;
  localparam int WordDllGain = 12;
  localparam int WordCodeError = 13;
  localparam int WordCarrier = 14;
  localparam int ModeDataQ = 'h10;
  localparam int ModeGated = 'h20;
  localparam int ModeJobWanted = 'h80;
  localparam int ModeXcorrFlag = 'h800;
  localparam int ModeJobPosted = 'h1000;
  localparam int ModeXcorrCheck = 'h2000;
  localparam int ModeSoft = 'h4000;
  localparam int ModeSource = 'h8000;
  localparam int FlagPhase = 1;
  localparam int FlagSignal = 2;
  localparam int FlagFll = 4;
  localparam int FlagXcorr = 8;
  localparam int RoutinePll = 0;
  localparam int RoutineCostas = 1;
  localparam int RoutineIdle = 2;
  localparam int RoutineClSearch = 3;
  localparam int RoutineAided = 4;
  localparam int RoutinePllInverted = 5;
  localparam int RoutineL2Detect = 6;
  localparam int RoutineL1cCostas = 7;
  localparam int RoutineL1cPll = 8;
  localparam int RoutineL1cInverted = 9;
  localparam int RoutineL1cHandover = 10;
  localparam int NextRoutineLsb = 28;
  localparam int ParamBase = 'h600;
  localparam int JobBase = 'h680;

  // Handover areas
  localparam int ExtensionBase = 384;
  localparam int AidedBase = 'h6A0;
  localparam int ClLayout = 'h6D0;
  localparam int SourceBase = 'h6E0;
  localparam int WordSource = 5;
  localparam int WordInit0 = 6;
  localparam int WordInit1 = 7;
  localparam int WordInit2 = 8;
  localparam int RatioL2 = 102135;  // 1200 / 1540 x 2^17
  localparam int RatioL5 = 97879;  // 1150 / 1540 x 2^17

  // L1C areas
  localparam int L1cBase = 'h700;
  localparam int SourceEpoch = 'h740;
  localparam int ExtensionOverlay = 3;  // X3, written by firmware
  localparam int SideDumps = 8;

  // Parameter set indices
  localparam int SetCl = 0;  // pure PLL, 10 ms
  localparam int SetCa = 1;  // Costas, 1 ms
  localparam int SetPilotPullIn = 2;  // PLL with FLL pull-in, 1 ms
  localparam int SetL1c = 3;  // L1C pilot, 10 ms, FLL first

  // Register writes of a parameter set
  typedef struct {
    real natural_frequency;  // w0, rad/s
    real a3;
    real b3;
    real dump_s;
    real fll_bandwidth;
    int  fll_dumps;
    int  scale;
    int  avg_shift;
    int  record_mask;
    int  soft_shift;
    int  loss_dumps;
    real cn0_threshold;  // dB-Hz
  } loop_settings_t;

  static function int round_int(real x);
    return (x < 0.0) ? -int'(-x + 0.5) : int'(x + 0.5);
  endfunction

  // The filter gains follow the shifts in the program: K1 >> 14, K2 >> 16 and
  // K3 >> 7 on a phase error of 2^-18 cycle.
  static function void param_words(loop_settings_t s, output bit [31:0] w[16]);
    real w0 = s.natural_frequency;
    real wf = s.fll_bandwidth / 0.53;
    w[0]  = 32'(round_int(s.b3 * w0 * FreqScale / 16.0));
    w[1]  = 32'(round_int(s.dump_s * s.a3 * w0 * w0 * FreqScale / 4.0));
    w[2]  = 32'(round_int(s.dump_s * s.dump_s * w0 * w0 * w0 * FreqScale * 8.0));
    w[3]  = 32'(round_int(1.414 * wf * FreqScale / 16.0));
    w[4]  = 32'(round_int(s.dump_s * wf * wf * FreqScale * 8.0));
    w[5]  = 32'(s.fll_dumps);
    w[6]  = 32'(s.scale);
    w[7]  = 32'(round_int(-10.0 * $log10(s.dump_s) * 256.0));
    w[8]  = 32'(32768);  // phase lock at a mean cos(2 phi) of 0.5
    w[9]  = 32'(round_int(s.cn0_threshold * 256.0));
    w[10] = 32'(15 * 256);  // cross-correlation margin
    w[11] = 32'(round_int(5.0 * 2097.152));  // 5 Hz in 2^21 a kHz
    w[12] = 32'(s.avg_shift);
    w[13] = 32'(s.record_mask);
    w[14] = 32'(s.soft_shift);
    w[15] = 32'(s.loss_dumps);
  endfunction

  static function loop_settings_t cl_settings();
    loop_settings_t s;
    s.natural_frequency = 9.63;  // 8.3 Hz noise bandwidth with the update delay
    s.a3 = 0.85;
    s.b3 = 1.95;
    s.dump_s = 0.010;
    s.fll_bandwidth = 4.0;
    s.fll_dumps = 0;
    s.scale = 0;
    s.avg_shift = 4;
    s.record_mask = 15;
    s.soft_shift = 3;
    s.loss_dumps = 50;
    s.cn0_threshold = 20.0;
    return s;
  endfunction

  static function loop_settings_t ca_settings();
    loop_settings_t s;
    s.natural_frequency = 10.0 / 0.7845;
    s.a3 = 1.1;
    s.b3 = 2.4;
    s.dump_s = 0.001;
    s.fll_bandwidth = 8.0;
    s.fll_dumps = 0;
    s.scale = 0;
    s.avg_shift = 6;
    s.record_mask = 63;
    s.soft_shift = 2;
    s.loss_dumps = 200;
    s.cn0_threshold = 25.0;
    return s;
  endfunction

  // The CL gains with an FLL of 4 Hz over the first 20 dumps after the handover
  static function loop_settings_t l1c_settings();
    loop_settings_t s = cl_settings();
    s.fll_bandwidth = 4.0;
    s.fll_dumps = 20;
    void'($value$plusargs("l1c_w0=%f", s.natural_frequency));
    return s;
  endfunction

  static function loop_settings_t pull_in_settings();
    loop_settings_t s = ca_settings();
    s.fll_dumps = 400;
    return s;
  endfunction

  // Code loop gain for a noise bandwidth in Hz, applied as K x D >> 24 to the
  // discriminator D x 2^16. The E-L power discriminator gives 2 tau / (1 - d)
  // with d = 0.5, the gated one 2 tau.
  static function int dll_gain(real bandwidth, bit gated);
    real chips_per_unit = gated ? 0.5 : 0.25;
    return round_int(4.0 * bandwidth * chips_per_unit * CodeScale * 256.0);
  endfunction

  static function int aid_gain(ml_loop_corr_channel c);
    return round_int(8388608.0 * c.chip_rate / c.carrier_hz);
  endfunction

  static function int mode_word(int routine, int param_set, int flags);
    return routine | (param_set << 8) | flags;
  endfunction

  static function int address(int band, int channel, int word);
    return 512 * band + 16 * channel + word;
  endfunction

  static function int extension(int band, int channel, int word);
    return 512 * band + ExtensionBase + 4 * channel + word;
  endfunction

  // AIDED JOB SETTINGS OF A BAND
  // Aided CM: 5 bins of 19.5 Hz over 20 ms, snapshot named 10,240 samples before a
  // CM epoch and replica starting at that epoch, so the window holds one CM period.
  // Aided L5: 5 bins of 195 Hz over 1 ms, ten such milliseconds summed in power,
  // each snapshot 1,024 samples before an epoch and replica one period ahead, so
  // that epoch is expected at lag 1,024 and no millisecond holds a secondary code
  // edge.
  static function void aided_words(int band, output bit [31:0] w[16]);
    bit cm = (band == ML_BAND_L2);
    foreach (w[i]) w[i] = '0;
    w[0]  = cm ? (32'd1 | 32'd1 << 2 | 32'd1 << 4 | 32'd0 << 6 | 32'd1 << 25) :
                 (32'd2 | 32'd2 << 2 | 32'd2 << 4 | 32'd1 << 6 | 32'd10 << 25);
    w[1]  = cm ? 32'd20 << 27 : 32'd1 << 27;
    w[2]  = 32'd10 << 20;
    w[3]  = 32'd5 << 24;
    w[4]  = cm ? 32'd194360 : 32'd19436;
    w[5]  = cm ? 32'd5115 : 32'd10230;
    w[6]  = cm ? 32'd10 : 32'd1;
    w[7]  = cm ? 32'd10230 : 32'd0;
    w[8]  = 32'd320;
    w[9]  = cm ? 32'd4096 : 32'd40960;
    w[10] = 32'd2;
    w[11] = cm ? 32'd1023 : 32'd10230;
    w[12] = cm ? 32'd204600 : 32'd20460;
    w[13] = cm ? 32'd3 : 32'd2;
    w[14] = cm ? 32'd8 : 32'd40;
  endfunction

  // Lanes 4 to 7 of CL tracking: E, P, L and gated on the pilot, E, P, L on the
  // data arm and the pilot noise correlator
  static function void cl_layout_words(output bit [31:0] w[4]);
    w[0] = 32'h0880_0800;
    w[1] = 32'h1800_0F80;
    w[2] = 32'h0080_0000;
    w[3] = 32'h0A00_0780;
  endfunction

  // L1C LAYOUT, LANES 4 TO 7
  // Pilot prompt, early and late at 1/16 chip, a BOC(1,1)-only pilot prompt,
  // the data prompt, very early and very late at half a chip and the pilot
  // noise correlator two chips off
  static function void l1c_layout_words(output bit [31:0] w[4]);
    w[0] = 32'h0810_0800;
    w[1] = 32'h2800_0FF0;
    w[2] = 32'h0880_0000;
    w[3] = 32'h0A00_0F80;
  endfunction

  // Code loop gain from the slope of the early-late power discriminator of the
  // channel's own correlation shape at zero error
  static function int shape_dll_gain(ml_loop_corr_channel c, real bandwidth);
    real step = 0.002;
    real d[2];
    for (int i = 0; i < 2; i++) begin
      real tau = (i == 0) ? step : -step;
      real e = c.shape(1, tau);
      real l = c.shape(2, tau);
      d[i] = (e * e - l * l) / (e * e + l * l);
    end
    return round_int(4.0 * bandwidth * (2.0 * step / (d[0] - d[1])) * CodeScale * 256.0);
  endfunction

  // Channel words for a channel starting at a carrier estimate in Hz
  static function void channel_words(ml_loop_corr_channel c, int routine, int param_set, int flags,
                                     real carrier_hz, real dll_bandwidth, output bit [31:0] w[16]);
    foreach (w[i]) w[i] = '0;
    w[WordMode] = 32'(mode_word(routine, param_set, flags));
    w[WordFreq] = 32'(round_int(carrier_hz * FreqScale));
    begin
      real exact = c.chip_rate / SampleRate * 4294967296.0;
      longint whole = longint'($floor(exact));
      int fraction = round_int((exact - real'(whole)) * 256.0);
      if (fraction == 256) begin
        whole++;
        fraction = 0;
      end
      w[WordCodeNominal] = 32'(whole);
      w[WordAid] = 32'(aid_gain(c)) | (32'(fraction) << 24);
    end
    w[WordDllGain] = 32'(dll_gain(dll_bandwidth, (flags & ModeGated) != 0));
  endfunction

  // Job template of a band: a C/A search of 41 bins of 250 Hz
  static function void job_words(int band, output bit [31:0] w[6]);
    w[0] = 32'(band) | (32'd10 << 25);
    w[1] = 32'h0000_03FF;
    w[2] = 32'h0000_03FF;
    w[3] = 32'h0000_0000;
    w[4] = {12'(250), 20'hFB1E0};
    w[5] = {1'b0, 7'd41, 24'd0};
  endfunction
endclass
