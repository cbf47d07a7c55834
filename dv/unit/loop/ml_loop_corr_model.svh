// One dump with the truth it was made from
class ml_loop_dump;
  bit [ML_RECORD_BITS-1:0] record;
  int band;
  int channel;
  int generation;
  int unsigned block;  // epoch block, full width
  int position;
  int samples;
  real phase_error;  // cycles, mean over the integration, unwrapped
  real freq_error;  // Hz at the epoch
  real code_error;  // chips at the epoch
  int symbol_sent;  // data symbol at the middle of the integration
  real signal_i[ML_CORRELATORS];  // noise-free sums
  real signal_q[ML_CORRELATORS];
endclass

// Signal kinds of the correlation model
typedef enum int {
  SIGNAL_CA,
  SIGNAL_L2C,
  SIGNAL_L5,
  SIGNAL_L1C
} ml_loop_signal_e;

// Subcarriers of one chip, as the reference and the signal use them
typedef enum int {
  SUB_BPSK,
  SUB_BOC11,
  SUB_BOC61
} ml_loop_subcarrier_e;

// Arm modulations
typedef enum int {
  MODULATION_BPSK,
  MODULATION_BOC11,
  MODULATION_TMBOC
} ml_loop_modulation_e;

// Correlation-domain model of one channel: the true signal, the channel's NCOs as the
// engine runs them, and the dump records they produce
class ml_loop_corr_channel;
  localparam real SampleRate = 20.46e6;
  localparam real TwoPi = 6.283185307179586;
  localparam real NcoScale = 4294967296.0;
  // Mean signal gain of the 3-bit wipe-off phasors, whose magnitude is sqrt(5).
  localparam real WipeSignalGain = 2.1735;
  localparam real WipeNoiseGain = 2.2360680;
  // TMBOC puts BOC(6,1) on 4 of every 33 chips of the pilot.
  localparam real TmbocShare = 4.0 / 33.0;
  localparam int TableSteps = 3072;  // integration steps a chip, a multiple of 256 and 12

  // CONFIGURATION
  int band;
  int channel;
  int generation;
  ml_loop_signal_e kind;
  int dump_ms;
  int offset[ML_CORRELATORS];  // 1/256 chip
  int arm[ML_CORRELATORS];
  int gated[ML_CORRELATORS];
  int gate_half;  // 1/256 chip
  int boc11_only[ML_CORRELATORS];  // BOC(1,1) reference on a TMBOC arm
  real cn0_dbhz;
  real sample_sigma;  // input noise per component, in sample levels
  bit noise_on;
  int unsigned symbol_seed;

  // Signal facts of the kind
  real chip_rate;
  real carrier_hz;
  int ms_chips;
  real arm_amplitude[ML_ARMS];
  real arm_duty[ML_ARMS];
  real arm_phase[ML_ARMS];  // cycles
  int symbol_ms;  // data arm symbol length, 0 for none
  ml_loop_modulation_e arm_modulation[ML_ARMS];
  real code_period;  // chips, so code errors wrap, 0 for none

  // L1C PILOT OVERLAY
  // Before the install the wiped pilot takes the product of the true and the
  // local overlay bits, a sign that changes at random from period to period.
  bit overlay_modeled;
  bit overlay_aligned;
  bit overlay_pending;
  bit [15:0] overlay_epoch;
  int overlay_installs;
  int overlay_late;

  // Code moves taken at promotion
  int pend_move;
  int moves_ahead;
  int moves_back;
  int moves_lost;  // replaced before their promotion

  // TRUTH
  ml_loop_motion motion;
  real code_start;  // chips of the true code at sample 0
  real extra_code_rate;  // chips/s of code drift not carried by the carrier

  // Cross-correlation from a stronger C/A signal on the data arm. Each code lag
  // takes one of the three Gold cross-correlation values, and the lags drift at
  // the code Doppler difference.
  real cross_ratio_db;  // power of the strong signal over this one, 0 for none
  real cross_offset_hz;  // its carrier relative to this signal
  real cross_phase;  // cycles
  real cross_lag;  // chips
  real cross_lag_rate;  // chips/s

  // CHANNEL NCOS, IN 2^-32 CYCLES AND CHIPS
  longint carrier_phase;
  longint code_phase;
  int carrier_rate;
  bit [31:0] code_rate;
  bit pending;
  bit pending_replaced;
  int pend_carrier;
  bit [31:0] pend_code;
  bit [15:0] pend_block;

  // DUMP STATE
  bit active;
  bit started;
  bit late;
  bit replaced;
  bit [15:0] epoch;
  longint next_epoch_chip;  // 2^-32 chips
  real acc_i[ML_CORRELATORS];
  real acc_q[ML_CORRELATORS];
  int acc_samples;
  real phase_sum;

  // CL PHASE
  // With cl_modeled set, the CL arm correlates only while the local CL phase
  // matches the true one. Phases are those of the CM period starting at chip 0
  // of the true or of the local code.
  bit cl_modeled;
  int cl_true;
  int cl_local;
  bit cl_pending;
  int cl_request_phase;
  bit [15:0] cl_request_epoch;
  int cl_installs;
  int cl_late;
  int cl_busy;

  // Noise covariance factor, per sample, one row a correlator
  real chol[ML_CORRELATORS][ML_CORRELATORS];

  function new(int band_index, int channel_index, ml_loop_signal_e signal_kind);
    band = band_index;
    channel = channel_index;
    kind = signal_kind;
    generation = 1;
    dump_ms = 1;
    gate_half = 26;
    cn0_dbhz = 45.0;
    sample_sigma = 3.0;
    noise_on = 1'b1;
    symbol_seed = 32'h1234_5678 ^ {band_index[7:0], channel_index[7:0], 16'h0};
    motion = new();
    code_start = 0.0;
    extra_code_rate = 0.0;
    cross_ratio_db = 0.0;
    cross_offset_hz = 0.0;
    cross_phase = 0.0;
    cross_lag = 0.0;
    cross_lag_rate = 0.0;
    for (int k = 0; k < ML_CORRELATORS; k++) begin
      offset[k] = 0;
      arm[k] = ML_ARM_DATA;
      gated[k] = 0;
      boc11_only[k] = 0;
    end
    overlay_aligned = 1'b0;
    overlay_pending = 1'b0;
    overlay_installs = 0;
    overlay_late = 0;
    pend_move = 0;
    moves_ahead = 0;
    moves_back = 0;
    moves_lost = 0;
    build_tables();
    set_kind(signal_kind);
    active = 1'b0;
    cl_modeled = 1'b0;
    cl_true = 0;
    cl_local = 0;
    cl_pending = 1'b0;
    cl_installs = 0;
    cl_late = 0;
    cl_busy = 0;
  endfunction

  function void set_kind(ml_loop_signal_e signal_kind);
    kind = signal_kind;
    arm_phase[ML_ARM_DATA] = 0.0;
    arm_phase[ML_ARM_PILOT] = 0.0;
    arm_modulation[ML_ARM_DATA] = MODULATION_BPSK;
    arm_modulation[ML_ARM_PILOT] = MODULATION_BPSK;
    code_period = 0.0;
    overlay_modeled = 1'b0;
    case (kind)
      SIGNAL_CA: begin
        chip_rate = 1.023e6;
        carrier_hz = (band == ML_BAND_L2) ? 1227.60e6 : 1575.42e6;
        ms_chips = 1023;
        arm_amplitude[ML_ARM_DATA] = 1.0;
        arm_amplitude[ML_ARM_PILOT] = 0.0;
        arm_duty[ML_ARM_DATA] = 1.0;
        arm_duty[ML_ARM_PILOT] = 1.0;
        symbol_ms = 20;
      end
      SIGNAL_L2C: begin
        // CM and CL share the chips, so each arm has the full amplitude on half of them.
        chip_rate = 1.023e6;
        carrier_hz = 1227.60e6;
        ms_chips = 1023;
        arm_amplitude[ML_ARM_DATA] = 1.0;
        arm_amplitude[ML_ARM_PILOT] = 1.0;
        arm_duty[ML_ARM_DATA] = 0.5;
        arm_duty[ML_ARM_PILOT] = 0.5;
        symbol_ms = 20;
      end
      SIGNAL_L1C: begin
        // Pilot and data share the carrier phase, and the pilot has three
        // quarters of the power.
        chip_rate = 1.023e6;
        carrier_hz = 1575.42e6;
        ms_chips = 1023;
        arm_amplitude[ML_ARM_DATA] = 0.5;
        arm_amplitude[ML_ARM_PILOT] = 0.8660254;
        arm_duty[ML_ARM_DATA] = 1.0;
        arm_duty[ML_ARM_PILOT] = 1.0;
        arm_modulation[ML_ARM_DATA] = MODULATION_BOC11;
        arm_modulation[ML_ARM_PILOT] = MODULATION_TMBOC;
        code_period = 10230.0;
        overlay_modeled = 1'b1;
        symbol_ms = 10;
      end
      default: begin
        // Q5 leads I5 by a quarter cycle.
        chip_rate = 10.23e6;
        carrier_hz = 1176.45e6;
        ms_chips = 10230;
        arm_amplitude[ML_ARM_DATA] = 0.70710678;
        arm_amplitude[ML_ARM_PILOT] = 0.70710678;
        arm_duty[ML_ARM_DATA] = 1.0;
        arm_duty[ML_ARM_PILOT] = 1.0;
        arm_phase[ML_ARM_PILOT] = 0.25;
        symbol_ms = 10;
      end
    endcase
  endfunction

  // Nominal code rate word, composite chips per sample
  function bit [31:0] nominal_code_rate();
    return 32'(longint'(chip_rate / SampleRate * NcoScale + 0.5));
  endfunction

  static function int hz_to_rate(real hz);
    return int'(hz / SampleRate * NcoScale);
  endfunction

  static function real rate_to_hz(int rate);
    return real'(rate) * SampleRate / NcoScale;
  endfunction

  // ACTIVATION
  // The local code starts at a dump boundary with the given code error, and the
  // local carrier phase at the true phase minus the given phase error.
  function void activate(int unsigned block, real code_error_chips, real phase_error_cycles,
                         int initial_carrier_rate, bit [31:0] initial_code_rate);
    real t = real'(block) * ML_BLOCK_SAMPLES / SampleRate;
    real p, f, a;
    motion.at(t, p, f, a);
    code_phase = 0;
    code_start = code_error_chips - true_code_offset(t, p);
    carrier_phase = longint'((p - phase_error_cycles) * NcoScale);
    carrier_rate = initial_carrier_rate;
    code_rate = initial_code_rate;
    pending = 1'b0;
    pending_replaced = 1'b0;
    active = 1'b1;
    started = 1'b1;
    late = 1'b0;
    replaced = 1'b0;
    epoch = block[15:0];
    next_epoch_chip = longint'(ms_chips) * dump_ms * (64'd1 << 32);
    clear_integration();
    build_covariance();
  endfunction

  // True code position less the start offset, in chips
  function real true_code_offset(real t, real carrier_cycles);
    return chip_rate * t + chip_rate / carrier_hz * (carrier_cycles - motion.phase_at[0]) +
        extra_code_rate * t;
  endfunction

  function real true_code(real t, real carrier_cycles);
    return code_start + true_code_offset(t, carrier_cycles);
  endfunction

  // Code error within half a period of a periodic code
  function real wrap_code(real chips);
    if (code_period == 0.0) return chips;
    return chips - code_period * $floor(chips / code_period + 0.5);
  endfunction

  function void clear_integration();
    for (int k = 0; k < ML_CORRELATORS; k++) begin
      acc_i[k] = 0.0;
      acc_q[k] = 0.0;
    end
    acc_samples = 0;
    phase_sum   = 0.0;
  endfunction

  // NCO UPDATE, AS THE COMMAND WRITES IT
  // A move (1 ahead, 3 back) belongs to its update and applies to the block of
  // the promotion only.
  function void nco_update(int carrier, bit [31:0] code, bit [15:0] effective_block,
                           int move = 0);
    if (pending) pending_replaced = 1'b1;
    if (pending && pend_move != 0) moves_lost++;
    pending = 1'b1;
    pend_carrier = carrier;
    pend_code = code;
    pend_block = effective_block;
    pend_move = move;
  endfunction

  // OVERLAY PHASE REQUEST
  // Installed for the code period after the dump of epoch count E, late when
  // that dump has passed.
  function void overlay_request(bit [15:0] epoch_count);
    overlay_pending = 1'b1;
    overlay_epoch   = epoch_count;
  endfunction

  function void overlay_check_install();
    bit [15:0] past = epoch - overlay_epoch;
    if (!overlay_pending || started) return;
    if (epoch == overlay_epoch) begin
      overlay_aligned = 1'b1;
      overlay_installs++;
      overlay_pending = 1'b0;
    end else if (past != 0 && !past[15]) begin
      overlay_late++;
      overlay_pending = 1'b0;
    end
  endfunction

  // CL PHASE REQUEST, AS THE SLEW ENGINE AND THE ENGINE HANDLE IT
  // A second request while one waits is refused with BUSY.
  function void cl_request(int phase, bit [15:0] epoch_count);
    if (cl_pending) begin
      cl_busy++;
      return;
    end
    cl_pending = 1'b1;
    cl_request_phase = phase;
    cl_request_epoch = epoch_count;
  endfunction

  static function int mod75(longint value);
    longint r = value % 75;
    return int'((r < 0) ? r + 75 : r);
  endfunction

  // The install falls on the CM epoch that ends the integration of epoch count E.
  function void cl_check_install();
    bit [15:0] past = epoch - cl_request_epoch;
    longint chip = next_epoch_chip >>> 32;
    if (!cl_pending || started) return;
    if (epoch == cl_request_epoch && chip % 20460 == 0) begin
      cl_local = mod75(longint'(cl_request_phase) - chip / 20460);
      cl_installs++;
      cl_pending = 1'b0;
    end else if (epoch == cl_request_epoch || (past != 0 && !past[15])) begin
      cl_late++;
      cl_pending = 1'b0;
    end
  endfunction

  function bit cl_aligned();
    return !cl_modeled || cl_local == cl_true;
  endfunction

  // CORRELATOR LANE WRITE, USED FROM THE NEXT BLOCK
  function void write_lane(int lane, bit [31:0] value);
    for (int half = 0; half < 2; half++) begin
      int k = 2 * (lane - 4) + half;
      bit [15:0] field = value[16*half+:16];
      offset[k] = int'($signed(field[10:0]));
      arm[k] = field[11] ? ML_ARM_PILOT : ML_ARM_DATA;
      gated[k] = int'(field[12]);
      boc11_only[k] = int'(field[13]);
    end
    build_covariance();
  endfunction

  // CORRELATION SHAPES
  static function real triangle(real x);
    real m = (x < 0.0) ? -x : x;
    return (m < 1.0) ? 1.0 - m : 0.0;
  endfunction

  static function real clampr(real x, real low, real high);
    return (x < low) ? low : ((x > high) ? high : x);
  endfunction

  // SUBCARRIER CORRELATIONS
  // Correlation of a reference subcarrier r with a signal subcarrier s over one
  // chip of random code, for the reference delta chips ahead of the signal:
  // the integral of r(y + delta) s(y) over the part of the chip both cover.
  // Tabulated every 1/256 chip from -1 to 1 by exact sums on a grid of 1/3072
  // chip, which holds every edge, and interpolated between.
  static real sub_table[3][3][513];
  static bit tables_built = 1'b0;

  static function int subcarrier_sign(ml_loop_subcarrier_e kind, int step);
    case (kind)
      SUB_BOC11: return (step >= TableSteps / 2) ? -1 : 1;
      SUB_BOC61: return ((12 * step / TableSteps) % 2 == 1) ? -1 : 1;
      default: return 1;
    endcase
  endfunction

  static function void build_tables();
    if (tables_built) return;
    for (int r = 0; r < 3; r++)
    for (int s = 0; s < 3; s++)
    for (int i = -256; i <= 256; i++) begin
      int shift = i * (TableSteps / 256);
      int sum = 0;
      for (int m = 0; m < TableSteps; m++)
      if (m + shift >= 0 && m + shift < TableSteps)
        sum += subcarrier_sign(ml_loop_subcarrier_e'(r), m + shift) *
            subcarrier_sign(ml_loop_subcarrier_e'(s), m);
      sub_table[r][s][i+256] = real'(sum) / TableSteps;
    end
    tables_built = 1'b1;
  endfunction

  static function real sub_correlation(ml_loop_subcarrier_e r, ml_loop_subcarrier_e s,
                                       real delta);
    real x = delta * 256.0 + 256.0;
    int  i;
    if (r == SUB_BPSK && s == SUB_BPSK) return triangle(delta);
    if (x <= 0.0 || x >= 512.0) return 0.0;
    i = int'($floor(x));
    return sub_table[r][s][i] + (x - i) * (sub_table[r][s][i+1] - sub_table[r][s][i]);
  endfunction

  // Subcarrier of correlator k on a BOC(6,1) chip of its arm
  function ml_loop_subcarrier_e wide_reference(int k);
    return (boc11_only[k] != 0) ? SUB_BOC11 : SUB_BOC61;
  endfunction

  // Correlation of correlator k's reference with the signal of its arm
  function real reference_correlation(int k, real delta);
    case (arm_modulation[arm[k]])
      MODULATION_BOC11: return sub_correlation(SUB_BOC11, SUB_BOC11, delta);
      MODULATION_TMBOC:
      return (1.0 - TmbocShare) * sub_correlation(
          SUB_BOC11, SUB_BOC11, delta) + TmbocShare * sub_correlation(
          wide_reference(k), SUB_BOC61, delta);
      default: return triangle(delta);
    endcase
  endfunction

  // Mean reference x signal chip per sample for a code error tau (chips, signal ahead)
  function real shape(int k, real tau);
    if (gated[k] != 0)
      return clampr(2.0 * (256.0 * tau - offset[k]), -2.0 * gate_half, 2.0 * gate_half) / 256.0;
    return reference_correlation(k, offset[k] / 256.0 - tau);
  endfunction

  // Per-sample covariance of two correlators' references over random chips
  function real covariance(int j, int k);
    real d = real'(offset[j] - offset[k]);
    real duty = arm_duty[arm[j]];
    if (arm[j] != arm[k]) return 0.0;
    if (arm_modulation[arm[j]] == MODULATION_BOC11)
      return duty * sub_correlation(SUB_BOC11, SUB_BOC11, d / 256.0);
    if (arm_modulation[arm[j]] == MODULATION_TMBOC)
      return duty * ((1.0 - TmbocShare) * sub_correlation(
          SUB_BOC11, SUB_BOC11, d / 256.0) + TmbocShare * sub_correlation(
          wide_reference(j), wide_reference(k), d / 256.0));
    if (gated[j] == 0 && gated[k] == 0) return duty * triangle(d / 256.0);
    if (gated[j] == 0) return duty * clampr(2.0 * d, -2.0 * gate_half, 2.0 * gate_half) / 256.0;
    if (gated[k] == 0) return duty * clampr(-2.0 * d, -2.0 * gate_half, 2.0 * gate_half) / 256.0;
    return duty * 2.0 * ((2.0 * gate_half - (d < 0 ? -d : d)) > 0 ?
                         (2.0 * gate_half - (d < 0 ? -d : d)) : 0.0) / 256.0;
  endfunction

  // Cholesky factor with a small diagonal load, so repeated correlators stay valid
  function void build_covariance();
    real c[ML_CORRELATORS][ML_CORRELATORS];
    for (int j = 0; j < ML_CORRELATORS; j++)
    for (int k = 0; k < ML_CORRELATORS; k++) begin
      c[j][k] = covariance(j, k) + ((j == k) ? 1.0e-9 : 0.0);
      chol[j][k] = 0.0;
    end
    for (int j = 0; j < ML_CORRELATORS; j++) begin
      real sum = c[j][j];
      for (int m = 0; m < j; m++) sum -= chol[j][m] * chol[j][m];
      chol[j][j] = (sum > 0.0) ? $sqrt(sum) : 0.0;
      for (int i = j + 1; i < ML_CORRELATORS; i++) begin
        real s = c[i][j];
        for (int m = 0; m < j; m++) s -= chol[i][m] * chol[j][m];
        chol[i][j] = (chol[j][j] > 0.0) ? s / chol[j][j] : 0.0;
      end
    end
  endfunction

  static function real normal();
    real u1 = (real'($urandom) + 0.5) / 4294967296.0;
    real u2 = (real'($urandom) + 0.5) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TwoPi * u2);
  endfunction

  // Signal amplitude per component in sample levels
  function real amplitude();
    return $sqrt($pow(10.0, cn0_dbhz / 10.0) * 2.0 * sample_sigma * sample_sigma / SampleRate);
  endfunction

  // Data symbol of a given index, from a hash of the index
  function int symbol(longint index);
    bit [31:0] x = symbol_seed ^ 32'(index * 64'h9E37_79B9);
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x[7] ? -1 : 1;
  endfunction

  // Gold cross-correlation of one lag: 63/1023 and -65/1023 on a quarter of the
  // lags each, -1/1023 on the rest
  function real cross_value(longint lag);
    bit [31:0] x = 32'h51ED_270B ^ 32'(lag * 64'h85EB_CA6B);
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    case (x[9:8])
      2'd0: return 63.0 / 1023.0;
      2'd1: return -65.0 / 1023.0;
      default: return -1.0 / 1023.0;
    endcase
  endfunction

  // ONE SEGMENT OF SAMPLES AT CONSTANT RATES
  function void run_segment(longint first_sample, int length);
    real mid = real'(first_sample) + (length - 1) / 2.0;
    real t = mid / SampleRate;
    real p, f, a;
    real local_phase, local_freq, local_code, tau, dphi, dfreq, x, atten;
    real amp = amplitude() * WipeSignalGain * length;
    int  data = 1;
    int  overlay = 1;

    motion.at(t, p, f, a);
    local_phase = (real'(carrier_phase) + real'(carrier_rate) * (length - 1) / 2.0) / NcoScale;
    local_freq = rate_to_hz(carrier_rate);
    local_code = (real'(code_phase) + real'(code_rate) * (length - 1) / 2.0) / NcoScale;
    tau = wrap_code(true_code(t, p) - local_code);
    dphi = p - local_phase;
    dfreq = f - local_freq;
    x = 3.141592653589793 * dfreq * length / SampleRate;
    atten = (x > 1.0e-9 || x < -1.0e-9) ? $sin(x) / x : 1.0;
    if (symbol_ms > 0) data = symbol(longint'($floor(true_code(t, p) / (ms_chips * symbol_ms))));
    if (overlay_modeled)
      overlay = symbol(longint'($floor(true_code(t, p) / code_period)) + 64'd7777777);

    for (int k = 0; k < ML_CORRELATORS; k++) begin
      real s = amp * arm_amplitude[arm[k]] * arm_duty[arm[k]] * shape(k, tau) * atten;
      real angle = TwoPi * (dphi + arm_phase[arm[k]]);
      if (arm[k] == ML_ARM_PILOT && !cl_aligned()) s = 0.0;
      if (arm[k] == ML_ARM_DATA) s = s * data;
      if (arm[k] == ML_ARM_PILOT && overlay_modeled && !overlay_aligned) s = s * overlay;
      acc_i[k] += s * $cos(angle);
      acc_q[k] += s * $sin(angle);
      if (cross_ratio_db != 0.0 && arm[k] == ML_ARM_DATA) begin
        real cross_angle = angle + TwoPi * (cross_phase + cross_offset_hz * t);
        real cx = 3.141592653589793 * (dfreq + cross_offset_hz) * length / SampleRate;
        real cross_atten = (cx > 1.0e-9 || cx < -1.0e-9) ? $sin(cx) / cx : 1.0;
        longint lag = longint'($floor(offset[k] / 256.0 + cross_lag + cross_lag_rate * t));
        real c = amp * $pow(
            10.0, cross_ratio_db / 20.0
        ) * cross_value(
            lag
        ) * cross_atten * symbol(
            longint'($floor(t * 50.0 + 0.37)) + 64'd1000003
        );
        acc_i[k] += c * $cos(cross_angle);
        acc_q[k] += c * $sin(cross_angle);
      end
    end
    acc_samples += length;
    phase_sum += dphi * length;

    carrier_phase += longint'(carrier_rate) * length;
    code_phase += longint'({32'd0, code_rate}) * length;
  endfunction

  // Wraps a real sum to a 27-bit accumulator field
  static function bit [ML_ACC_BITS-1:0] to_field(real value);
    longint v = longint'(value);
    return v[ML_ACC_BITS-1:0];
  endfunction

  // DUMP
  function ml_loop_dump make_dump(int unsigned block, int position, longint epoch_sample);
    ml_loop_dump d = new();
    real t = real'(epoch_sample) / SampleRate;
    real p, f, a;
    real noise_scale = $sqrt(real'(acc_samples)) * WipeNoiseGain * sample_sigma;
    real z_i[ML_CORRELATORS];
    real z_q[ML_CORRELATORS];
    bit [ML_RECORD_BITS-1:0] r = '0;

    motion.at(t, p, f, a);
    for (int k = 0; k < ML_CORRELATORS; k++) begin
      z_i[k] = noise_on ? normal() : 0.0;
      z_q[k] = noise_on ? normal() : 0.0;
    end
    r[REC_TYPE_LSB+:REC_TYPE_BITS] = REC_DUMP;
    r[REC_BAND_LSB+:ML_BAND_BITS] = ML_BAND_BITS'(band);
    r[REC_CHANNEL_LSB+:ML_CHANNEL_BITS] = ML_CHANNEL_BITS'(channel);
    r[REC_GENERATION_LSB+:ML_GENERATION_BITS] = ML_GENERATION_BITS'(generation);
    r[DUMP_STARTED_BIT] = started;
    r[DUMP_LATE_BIT] = late;
    r[DUMP_REPLACED_BIT] = replaced;
    r[DUMP_EPOCH_LSB+:16] = epoch;
    r[DUMP_BLOCK_LSB+:16] = block[15:0];
    r[DUMP_SAMPLE_LSB+:ML_BLOCK_SAMPLE_BITS] = ML_BLOCK_SAMPLE_BITS'(position);
    for (int k = 0; k < ML_CORRELATORS; k++) begin
      real n_i = 0.0;
      real n_q = 0.0;
      for (int m = 0; m <= k; m++) begin
        n_i += chol[k][m] * z_i[m];
        n_q += chol[k][m] * z_q[m];
      end
      d.signal_i[k] = acc_i[k];
      d.signal_q[k] = acc_q[k];
      r[DUMP_CORR_LSB+DUMP_CORR_STRIDE*k+:ML_ACC_BITS] = to_field(acc_i[k] + noise_scale * n_i);
      r[DUMP_CORR_LSB+DUMP_CORR_STRIDE*k+ML_ACC_BITS+:ML_ACC_BITS] =
          to_field(acc_q[k] + noise_scale * n_q);
    end

    cl_check_install();
    overlay_check_install();
    d.record = r;
    d.band = band;
    d.channel = channel;
    d.generation = generation;
    d.block = block;
    d.position = position;
    d.samples = acc_samples;
    d.phase_error = phase_sum / acc_samples;
    d.freq_error = f - rate_to_hz(carrier_rate);
    d.code_error = wrap_code(true_code(t, p) - real'(code_phase) / NcoScale);
    d.symbol_sent = 1;
    if (symbol_ms > 0) begin
      real middle = (real'(epoch_sample) - acc_samples / 2.0) / SampleRate;
      motion.at(middle, p, f, a);
      d.symbol_sent = symbol(longint'($floor(true_code(middle, p) / (ms_chips * symbol_ms))));
    end

    clear_integration();
    epoch = started ? 16'd1 : epoch + 16'd1;
    started = 1'b0;
    late = 1'b0;
    replaced = 1'b0;
    next_epoch_chip += longint'(ms_chips) * dump_ms * (64'd1 << 32);
    return d;
  endfunction

  // ONE BLOCK
  // Promotes a due update, integrates the block and appends a dump when an epoch
  // falls in it or on the first sample of the next block.
  function void run_block(int unsigned block, ref ml_loop_dump dumps[$]);
    longint first = longint'(block) * ML_BLOCK_SAMPLES;
    longint needed;
    longint epoch_offset;
    bit [15:0] distance = block[15:0] - pend_block;
    bit [31:0] stored_rate;

    if (!active) return;
    if (pending && !distance[15]) begin
      carrier_rate = pend_carrier;
      code_rate = pend_code;
      if (block[15:0] != pend_block) late = 1'b1;
      if (pending_replaced) replaced = 1'b1;
      pending = 1'b0;
      pending_replaced = 1'b0;
    end

    // A move runs at the rate plus or minus 2^22 for this block alone.
    stored_rate = code_rate;
    if (pend_move == 1 || pend_move == 3) begin
      if (!pending) begin
        code_rate = code_rate + ((pend_move == 1) ? 32'd1 << 22 : -(32'd1 << 22));
        if (pend_move == 1) moves_ahead++;
        else moves_back++;
        pend_move = 0;
      end
    end

    // The epoch sample follows the advance that carries the prompt into the
    // millisecond that ends the dump period.
    needed = next_epoch_chip - code_phase;
    epoch_offset = (code_rate == 0) ? 64'd1 << 40 :
        (needed + longint'({32'd0, code_rate}) - 1) / longint'({32'd0, code_rate});
    if (epoch_offset < 1) epoch_offset = 1;
    if (epoch_offset < ML_BLOCK_SAMPLES) begin
      run_segment(first, int'(epoch_offset));
      dumps.push_back(make_dump(block, int'(epoch_offset), first + epoch_offset));
      run_segment(first + epoch_offset, ML_BLOCK_SAMPLES - int'(epoch_offset));
    end else begin
      run_segment(first, ML_BLOCK_SAMPLES);
      if (epoch_offset == ML_BLOCK_SAMPLES)
        dumps.push_back(make_dump(block + 1, 0, first + ML_BLOCK_SAMPLES));
    end
    code_rate = stored_rate;
  endfunction
endclass
