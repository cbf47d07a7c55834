// Correlator roles used by the loop program and the tests
localparam int CorrPrompt = 0;  // tracking arm
localparam int CorrEarly = 1;
localparam int CorrLate = 2;
localparam int CorrGated = 3;
localparam int CorrDataPrompt = 4;
localparam int CorrDataEarly = 5;
localparam int CorrDataLate = 6;
localparam int CorrNoise = 7;  // two chips out, on the tracking arm

// Reads one correlator of a dump record
function automatic int dump_corr_i(bit [ML_RECORD_BITS-1:0] r, int k);
  bit [ML_ACC_BITS-1:0] v = r[DUMP_CORR_LSB+DUMP_CORR_STRIDE*k+:ML_ACC_BITS];
  return int'($signed(v));
endfunction

function automatic int dump_corr_q(bit [ML_RECORD_BITS-1:0] r, int k);
  bit [ML_ACC_BITS-1:0] v = r[DUMP_CORR_LSB+DUMP_CORR_STRIDE*k+ML_ACC_BITS+:ML_ACC_BITS];
  return int'($signed(v));
endfunction

// Standard correlator layout of a channel: E, P, L and gated on the tracking arm,
// E, P, L on the data arm and a noise correlator two chips early
function automatic void set_standard_layout(ml_loop_corr_channel c, int spacing, int gate);
  int track = (c.kind == SIGNAL_CA) ? ML_ARM_DATA : ML_ARM_PILOT;
  c.offset = '{0, spacing, -spacing, 0, 0, spacing, -spacing, 512};
  c.arm = '{track, track, track, track, ML_ARM_DATA, ML_ARM_DATA, ML_ARM_DATA, track};
  c.gated = '{0, 0, 0, 1, 0, 0, 0, 0};
  c.gate_half = gate;
endfunction

// LOOP THEORY
class ml_loop_theory;
  localparam real TwoPi = 6.283185307179586;

  // Thermal phase variance with the squaring-loss term of an arctangent
  // discriminator, rad^2
  static function real thermal_jitter(real bandwidth, real cn0_dbhz, real dump_s);
    real cn0 = $pow(10.0, cn0_dbhz / 10.0);
    return bandwidth / cn0 * (1.0 + 1.0 / (2.0 * dump_s * cn0));
  endfunction

  // Mean square phase error of the continuous third-order loop (a3 1.1, b3 2.4,
  // natural frequency bandwidth / 0.7845) over the trajectory from t0 to t1, rad^2.
  // Its steady state under a constant jerk is jerk / w0^3.
  static function real dynamic_mean_square(ml_loop_motion m, real bandwidth, real t0, real t1);
    real w0 = bandwidth / 0.7845;
    real dt = 1.0e-4;
    real p, f, a;
    real x1, x2, local_phase, e, sum;
    int count = 0;
    m.at(0.0, p, f, a);
    x1 = TwoPi * a;
    x2 = TwoPi * f;
    local_phase = TwoPi * p;
    sum = 0.0;
    for (real t = 0.0; t < t1; t += dt) begin
      m.at(t, p, f, a);
      e = TwoPi * p - local_phase;
      x1 += dt * w0 * w0 * w0 * e;
      x2 += dt * (x1 + 1.1 * w0 * w0 * e);
      local_phase += dt * (x2 + 2.4 * w0 * e);
      if (t >= t0) begin
        sum += e * e;
        count++;
      end
    end
    return sum / count;
  endfunction
endclass

// REAL-ARITHMETIC LOOP
// The loop program's filters in real arithmetic, for the model self-test
class ml_loop_ref;
  localparam real TwoPi = 6.283185307179586;

  // Settings
  real bandwidth;
  real a3;
  real b3;
  real fll_bandwidth;
  real dll_bandwidth;
  bit  costas;
  bit  fll_on;
  real spacing;  // chips between early and prompt
  real carrier_hz;
  real chip_rate;

  // State
  real accel_state;  // rad/s^2
  real freq_state;  // rad/s
  real code_freq;  // chips/s, besides carrier aiding
  real last_i;
  real last_q;
  bit  have_last;

  function new(real carrier, real chips);
    bandwidth = 8.0;
    a3 = 1.1;
    b3 = 2.4;
    fll_bandwidth = 0.0;
    dll_bandwidth = 1.0;
    costas = 1'b0;
    fll_on = 1'b0;
    spacing = 0.5;
    carrier_hz = carrier;
    chip_rate = chips;
    reset(0.0);
  endfunction

  function void reset(real freq_hz);
    accel_state = 0.0;
    freq_state  = TwoPi * freq_hz;
    code_freq   = 0.0;
    have_last   = 1'b0;
  endfunction

  // Phase discriminator, cycles
  function real phase_error(real i, real q);
    if (costas) return (i == 0.0) ? 0.0 : $atan(q / i) / TwoPi;
    return $atan2(q, i) / TwoPi;
  endfunction

  // One dump of T seconds. Returns the carrier frequency in Hz for the update.
  function real carrier_step(real i, real q, real dump_s);
    real w0 = bandwidth / 0.7845;
    real e = TwoPi * phase_error(i, q);
    real fe = 0.0;
    if (fll_on && have_last) begin
      real cross_product = last_i * q - last_q * i;
      real dot = last_i * i + last_q * q;
      fe = (costas ? $atan(cross_product / ((dot == 0.0) ? 1.0e-30 : dot)) :
            $atan2(cross_product, dot)) / dump_s;
    end
    last_i = i;
    last_q = q;
    have_last = 1'b1;
    if (fll_on) begin
      real wf = fll_bandwidth / 0.53;
      accel_state += dump_s * wf * wf * fe;
      freq_state += dump_s * (accel_state + 1.414 * wf * fe);
      return freq_state / TwoPi;
    end
    accel_state += dump_s * w0 * w0 * w0 * e;
    freq_state += dump_s * (accel_state + a3 * w0 * w0 * e);
    return (freq_state + b3 * w0 * e) / TwoPi;
  endfunction

  // Early minus late over early plus late, in chips
  function real code_error(real ei, real eq, real li, real lq);
    real e = $sqrt(ei * ei + eq * eq);
    real l = $sqrt(li * li + lq * lq);
    return (e + l == 0.0) ? 0.0 : (1.0 - spacing) * (e - l) / (e + l);
  endfunction

  // Carrier-aided first-order code loop. Returns the code rate in chips/s.
  function real code_step(real error_chips, real carrier_freq_hz);
    code_freq = 4.0 * dll_bandwidth * error_chips;
    return chip_rate + chip_rate / carrier_hz * carrier_freq_hz + code_freq;
  endfunction
endclass
