class ml_multipath_loop;
  // LOOP KINDS
  localparam int KindWide = 0;
  localparam int KindGated = 1;
  localparam int KindFlanks = 2;

  // CORRELATOR SETTINGS
  // A negative offset reads the replica at an earlier code phase, so the
  // correlator at -128 is the late one of the wide pair.
  localparam int CorrLate = 0;  // point, -0.5 chip
  localparam int CorrPrompt = 1;  // point, 0
  localparam int CorrEarly = 2;  // point, +0.5 chip
  localparam int CorrGate = 3;  // gated, centred on the edge
  localparam int CorrGateAfter = 4;  // gated, -2g
  localparam int CorrGateBefore = 5;  // gated, +2g
  localparam int CorrNarrowLate = 6;  // point, -g
  localparam int CorrNarrowEarly = 7;  // point, +g
  localparam int WideOffset = 128;

  localparam real SampleRate = 20.46e6;

  string name;
  int kind;
  real gain;  // first-order loop gain, 4 Bn
  real aid_rate;  // code rate of the direct path, 2^32 chips a sample

  // LOOP STATE
  bit [31:0] code_rate;
  int last_dump_block;

  // MEASUREMENT
  real error_sum;
  real error_min;
  real error_max;
  int error_count;
  real estimate_sum;
  int estimate_count;
  real worst_error;  // over the whole run, including settling

  function new(string loop_name, int loop_kind, real bandwidth_hz);
    name = loop_name;
    kind = loop_kind;
    gain = 4.0 * bandwidth_hz;
    last_dump_block = -1;
    clear();
  endfunction

  // Offsets and kinds of the eight correlators for gate half width g
  static function void configure(ml_ctx c, int gate_half);
    c.set_corr(CorrLate, -WideOffset, ML_ARM_DATA, 1'b0);
    c.set_corr(CorrPrompt, 0, ML_ARM_DATA, 1'b0);
    c.set_corr(CorrEarly, WideOffset, ML_ARM_DATA, 1'b0);
    c.set_corr(CorrGate, 0, ML_ARM_DATA, 1'b1);
    c.set_corr(CorrGateAfter, -2 * gate_half, ML_ARM_DATA, 1'b1);
    c.set_corr(CorrGateBefore, 2 * gate_half, ML_ARM_DATA, 1'b1);
    c.set_corr(CorrNarrowLate, -gate_half, ML_ARM_DATA, 1'b0);
    c.set_corr(CorrNarrowEarly, gate_half, ML_ARM_DATA, 1'b0);
  endfunction

  function void clear();
    error_sum = 0.0;
    error_min = 1.0e9;
    error_max = -1.0e9;
    error_count = 0;
    estimate_sum = 0.0;
    estimate_count = 0;
  endfunction

  function void set_aid(real rate);
    aid_rate  = rate;
    code_rate = 32'($rtoi(rate + 0.5));
  endfunction

  static function real field(bit [ML_RECORD_BITS-1:0] record, int lsb);
    return real'(int'(signed'(record[lsb+:ML_ACC_BITS])));
  endfunction

  static function real corr_i(bit [ML_RECORD_BITS-1:0] record, int k);
    return field(record, DUMP_CORR_LSB + DUMP_CORR_STRIDE * k);
  endfunction

  static function real corr_q(bit [ML_RECORD_BITS-1:0] record, int k);
    return field(record, DUMP_CORR_LSB + DUMP_CORR_STRIDE * k + ML_ACC_BITS);
  endfunction

  static function real magnitude(bit [ML_RECORD_BITS-1:0] record, int k);
    return $sqrt(corr_i(record, k) ** 2 + corr_q(record, k) ** 2);
  endfunction

  // Gated sum projected on the prompt, over prompt power
  static function real gate_ratio(bit [ML_RECORD_BITS-1:0] record, real gate_i, real gate_q);
    real prompt_i = corr_i(record, CorrPrompt);
    real prompt_q = corr_q(record, CorrPrompt);
    real power = prompt_i ** 2 + prompt_q ** 2;
    if (power == 0.0) return 0.0;
    return (gate_i * prompt_i + gate_q * prompt_q) / power;
  endfunction

  // DISCRIMINATORS
  // Code error in chips, positive when the replica is ahead of the signal.
  // Both are scaled for the ideal triangle, whose slope is 2 for the wide
  // pair over its sum and -2 for a gate over the prompt.
  function real discriminate(bit [ML_RECORD_BITS-1:0] record);
    case (kind)
      KindWide: begin
        real late = magnitude(record, CorrLate);
        real early = magnitude(record, CorrEarly);
        if (late + early == 0.0) return 0.0;
        return 0.5 * (late - early) / (late + early);
      end
      KindGated: begin
        return -0.5 * gate_ratio(record, corr_i(record, CorrGate), corr_q(record, CorrGate));
      end
      default: begin
        real centre_i = corr_i(record, CorrGate);
        real centre_q = corr_q(record, CorrGate);
        real flank_i = corr_i(record, CorrGateAfter) + corr_i(record, CorrGateBefore);
        real flank_q = corr_q(record, CorrGateAfter) + corr_q(record, CorrGateBefore);
        return -0.5 * gate_ratio(record, centre_i - 0.5 * flank_i, centre_q - 0.5 * flank_q);
      end
    endcase
  endfunction

  // First-order, carrier-aided: the rate is the aid less the gain times the
  // latest estimate.
  function void update(real code_error);
    real rate = aid_rate - gain * code_error / SampleRate * 4294967296.0;
    code_rate = 32'($rtoi(rate + 0.5));
  endfunction

  function void add_error(real code_error, bit measuring);
    if (code_error > worst_error || -code_error > worst_error)
      worst_error = code_error < 0.0 ? -code_error : code_error;
    if (!measuring) return;
    error_sum += code_error;
    error_count++;
    if (code_error < error_min) error_min = code_error;
    if (code_error > error_max) error_max = code_error;
  endfunction

  function void add_estimate(real code_error, bit measuring);
    if (!measuring) return;
    estimate_sum += code_error;
    estimate_count++;
  endfunction

  function real mean_error();
    return error_count == 0 ? 0.0 : error_sum / real'(error_count);
  endfunction

  function real mean_estimate();
    return estimate_count == 0 ? 0.0 : estimate_sum / real'(estimate_count);
  endfunction
endclass
