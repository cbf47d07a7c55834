typedef bit [ML_RECORD_BITS-1:0] ml_record_t;

class ml_slot_info;
  int channel;
  bit [31:0] block;
  bit activate;
  bit pending;
  bit replaced;
  bit overrun;
  bit [ML_GENERATION_BITS-1:0] generation;
  bit cl_valid;  // CL entry sent with the slot
  bit [15:0] cl_epoch;
  bit [ML_LFSR_BITS-1:0] cl_state;
  bit [19:0] cl_count;
  bit [OVERLAY_BITS-1:0] cl_state1;  // overlay entry only
endclass

class ml_dump;
  ml_record_t record;
  bit raw_log;
  int channel;
  bit [31:0] block;  // block of the slot that emitted it
endclass

class ml_capture;
  int channel;
  bit [ML_GENERATION_BITS-1:0] generation;
  bit [CAPTURE_BITS-1:0] data;
  bit [31:0] block;
  int position;
endclass

class ml_engine_model;
  int band;
  ml_profile profiles[ML_PROFILES];
  ml_code_table code_table;  // read only in Weil mode
  bit [31:0] move_rate;  // code rate offset of a code move, this slot only

  // MEASUREMENT LATCH
  // A slot over latch_block while latch_armed captures the state that the
  // sample at latch_position uses, before its advance.
  bit latch_armed;
  bit [31:0] latch_block;
  int latch_position;
  ml_capture captures[$];

  function new(int band_index);
    band  = band_index;
    code_table = new();
    for (int p = 0; p < ML_PROFILES; p++) profiles[p] = new();
  endfunction

  function void set_profile_bus(bit [ML_PROFILES*PBUS_BITS-1:0] bus);
    for (int p = 0; p < ML_PROFILES; p++) profiles[p].from_bus(bus[PBUS_BITS*p+:PBUS_BITS]);
  endfunction

  function bit [ML_PROFILES*PBUS_BITS-1:0] profile_bus();
    bit [ML_PROFILES*PBUS_BITS-1:0] bus;
    for (int p = 0; p < ML_PROFILES; p++) bus[PBUS_BITS*p+:PBUS_BITS] = profiles[p].to_bus();
    return bus;
  endfunction

  // SAMPLE HELPERS
  static function int sample_i(bit [7:0] sample);
    return int'(signed'(sample[7:4]));
  endfunction

  static function int sample_q(bit [7:0] sample);
    return int'(signed'(sample[3:0]));
  endfunction

  static function bit is_gap(bit [7:0] sample);
    return sample == 8'h81;
  endfunction

  static function bit is_blank(bit [7:0] sample);
    return sample == 8'h80;
  endfunction

  static function bit [31:0] dither_step(bit [31:0] x);
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  static function int dither_value(bit [31:0] x, int k);
    int u = int'(x[31:24]);
    if (k == 0) return 0;
    return 2 * (u >> (9 - k)) - ((1 << (k - 1)) - 1);
  endfunction

  static function int floor256(int value);
    return value >>> 8;
  endfunction

  static function int clamp(int value, int low, int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  // Reference of correlator j for replica position p (1/256 chip from the prompt start)
  static function int reference(ml_ctx c, int j, int p);
    int arm = c.corr_arm(j);
    if (!c.corr_gated(j)) begin
      return ml_cgen_model::window_reference(c, clamp(floor256(p), -2, 2) + 2, arm);
    end else begin
      int e = clamp(floor256(p + 128), -1, 2);
      int t = p - 256 * e;
      int g = c.gate();
      if (t >= -g && t < g)
        return ml_cgen_model::window_reference(
            c, e + 2, arm
        ) - ml_cgen_model::window_reference(
            c, e + 1, arm
        );
      return 0;
    end
  endfunction

  // SUBCARRIERS
  // q is the position inside the chip in 1/256 chip.
  static function int boc11_sign(int q);
    return q[7] ? -1 : 1;
  endfunction

  static function int boc61_sign(int q);
    return ((3 * q) / 64) % 2 != 0 ? -1 : 1;
  endfunction

  static function int subcarrier(ml_ctx c, ml_profile p, int j, int e, int position);
    int arm = c.corr_arm(j);
    int q = position & 255;
    case (p.modulation[arm])
      MOD_BOC11: return boc11_sign(q);
      MOD_TMBOC: begin
        if (ml_cgen_model::tmboc_flag(c, p, e) && !c.corr_boc11(j)) return boc61_sign(q);
        return boc11_sign(q);
      end
      default: return 1;
    endcase
  endfunction

  // Reference of window entry e of an arm, through the table in Weil mode
  function int entry_reference(ml_ctx c, ml_profile p, int e, int arm);
    if (p.weil_mode()) return ml_cgen_model::weil_reference(c, p, code_table, e, arm);
    return ml_cgen_model::window_reference(c, e, arm);
  endfunction

  // Reference of correlator j with its subcarrier. Only the L1 engine forms
  // subcarriers, and on L2 and L5 every modulation acts as BPSK.
  function int correlator_reference(ml_ctx c, ml_profile p, int j, int position);
    int arm = c.corr_arm(j);
    if (!c.corr_gated(j)) begin
      int e = clamp(floor256(position), -2, 2) + 2;
      if (band != ML_BAND_L1) return entry_reference(c, p, e, arm);
      return entry_reference(c, p, e, arm) * subcarrier(c, p, j, e, position);
    end else begin
      int e = clamp(floor256(position + 128), -1, 2);
      int t = position - 256 * e;
      int g = c.gate();
      if (t >= -g && t < g)
        return entry_reference(c, p, e + 2, arm) - entry_reference(c, p, e + 1, arm);
      return 0;
    end
  endfunction

  // References the next sample would use, without changing the context
  static function void peek_references(ml_ctx c, output int refs[ML_CORRELATORS]);
    int d = dither_value(dither_step(c.dither), c.dither_shift());
    int f = int'(c.code_fraction[31:24]);
    for (int j = 0; j < ML_CORRELATORS; j++) refs[j] = reference(c, j, f + c.corr_offset(j) + d);
  endfunction

  static function void wipe(bit [31:0] phase, int i, int q, output int y_i, output int y_q);
    int cos_table[8] = '{2, 1, -1, -2, -2, -1, 1, 2};
    int sin_table[8] = '{1, 2, 2, 1, -1, -2, -2, -1};
    int index = int'(phase[31:29]);
    y_i = i * cos_table[index] + q * sin_table[index];
    y_q = q * cos_table[index] - i * sin_table[index];
  endfunction

  // DUMP RECORD
  function ml_dump make_dump(ml_ctx c, ml_slot_info s, bit [15:0] block, int position);
    ml_dump dump = new();
    ml_record_t r = '0;
    r[REC_TYPE_LSB+:REC_TYPE_BITS] = REC_DUMP;
    r[REC_BAND_LSB+:ML_BAND_BITS] = ML_BAND_BITS'(band);
    r[REC_CHANNEL_LSB+:ML_CHANNEL_BITS] = ML_CHANNEL_BITS'(s.channel);
    r[REC_GENERATION_LSB+:ML_GENERATION_BITS] = s.generation;
    r[DUMP_STARTED_BIT] = c.started;
    r[DUMP_LATE_BIT] = c.late;
    r[DUMP_REPLACED_BIT] = c.replaced;
    r[DUMP_OVERRUN_BIT] = c.overrun;
    r[DUMP_EPOCH_LSB+:16] = c.epoch;
    r[DUMP_BLOCK_LSB+:16] = block;
    r[DUMP_SAMPLE_LSB+:ML_BLOCK_SAMPLE_BITS] = ML_BLOCK_SAMPLE_BITS'(position);
    r[DUMP_GAP_LSB+:ML_COUNT_SAT_BITS] = c.gap_count;
    r[DUMP_BLANK_LSB+:ML_COUNT_SAT_BITS] = c.blank_count;
    for (int k = 0; k < ML_CORRELATORS; k++) begin
      r[DUMP_CORR_LSB+DUMP_CORR_STRIDE*k+:ML_ACC_BITS] = c.acc_i[k];
      r[DUMP_CORR_LSB+DUMP_CORR_STRIDE*k+ML_ACC_BITS+:ML_ACC_BITS] = c.acc_q[k];
    end
    dump.record  = r;
    dump.raw_log = c.raw_log();
    dump.channel = s.channel;
    dump.block   = s.block;

    // Clear after the record is made. The started dump carries the start block,
    // and the dumps after it are numbered from 1.
    for (int k = 0; k < ML_CORRELATORS; k++) begin
      c.acc_i[k] = '0;
      c.acc_q[k] = '0;
    end
    c.gap_count = '0;
    c.blank_count = '0;
    c.epoch = c.started ? 16'd1 : c.epoch + 16'd1;
    c.started = 1'b0;
    c.late = 1'b0;
    c.replaced = 1'b0;
    c.overrun = 1'b0;
    return dump;
  endfunction

  function ml_capture make_capture(ml_ctx c, ml_slot_info s, int position);
    ml_capture capture = new();
    capture.channel = s.channel;
    capture.generation = s.generation;
    capture.block = s.block;
    capture.position = position;
    capture.data[CAPTURE_CHIPS_LSB+:32] = c.chip_count;
    capture.data[CAPTURE_FRACTION_LSB+:32] = c.code_fraction;
    capture.data[CAPTURE_WHOLE_LSB+:32] = c.carrier_cycles;
    capture.data[CAPTURE_PHASE_LSB+:32] = c.carrier_phase;
    return capture;
  endfunction

  // SLOT START
  // Activation also clears the late, replaced and overrun flags, because they
  // report events of the integration that activation begins. The flags of
  // this slot's promotion and overrun are set after it. Returns 1 when the
  // pending rates are promoted.
  function bit start_slot(ml_ctx c, ml_slot_info s);
    bit promoted = 1'b0;
    bit [15:0] block_tag = s.block[15:0];
    bit [15:0] effective = c.lane[CTX_LANE_PEND_BLOCK][15:0];
    bit [15:0] distance = block_tag - effective;

    if (s.activate) begin
      for (int k = 0; k < ML_CORRELATORS; k++) begin
        c.acc_i[k] = '0;
        c.acc_q[k] = '0;
      end
      c.gap_count = '0;
      c.blank_count = '0;
      c.late = 1'b0;
      c.replaced = 1'b0;
      c.overrun = 1'b0;
      c.started = 1'b1;
      c.epoch = block_tag;
    end
    move_rate = '0;
    if (s.pending && !distance[15]) begin
      bit [1:0] move = c.lane[CTX_LANE_PEND_BLOCK][NCO_MOVE_LSB+:2];
      c.carrier_rate = c.lane[CTX_LANE_PEND_CARRIER];
      c.code_rate = c.lane[CTX_LANE_PEND_CODE];
      if (move == MOVE_AHEAD) move_rate = 32'd1 << MOVE_RATE_SHIFT;
      if (move == MOVE_BACK) move_rate = -(32'd1 << MOVE_RATE_SHIFT);
      if (block_tag != effective) c.late = 1'b1;
      if (s.replaced) c.replaced = 1'b1;
      promoted = 1'b1;
    end
    if (s.overrun) c.overrun = 1'b1;
    c.last_block = s.block[CTX_LAST_BLOCK_BITS-1:0];
    c.cl_mark = 1'b0;
    c.cl_armed = s.cl_valid && c.epoch == s.cl_epoch;
    c.cl_state = s.cl_state;
    c.cl_count = s.cl_count;
    c.cl_state1 = s.cl_state1;
    return promoted;
  endfunction

  // ONE SAMPLE
  // Returns 1 when the advance makes the next sample a dump epoch.
  function bit run_sample(ml_ctx c, bit [7:0] sample);
    ml_profile p = profiles[c.profile()];
    int d;
    int f;
    bit [32:0] sum;

    c.dither = dither_step(c.dither);
    d = dither_value(c.dither, c.dither_shift());

    if (is_gap(sample)) begin
      if (c.gap_count != '1) c.gap_count = c.gap_count + 1'b1;
    end else if (is_blank(sample)) begin
      if (c.blank_count != '1) c.blank_count = c.blank_count + 1'b1;
    end else begin
      int y_i;
      int y_q;
      wipe(c.carrier_phase, sample_i(sample), sample_q(sample), y_i, y_q);
      f = int'(c.code_fraction[31:24]);
      for (int j = 0; j < ML_CORRELATORS; j++) begin
        int r = correlator_reference(c, p, j, f + c.corr_offset(j) + d);
        c.acc_i[j] = c.acc_i[j] + ML_ACC_BITS'(r * y_i);
        c.acc_q[j] = c.acc_q[j] + ML_ACC_BITS'(r * y_q);
      end
    end

    sum = {1'b0, c.carrier_phase} + {1'b0, c.carrier_rate};
    c.carrier_phase = sum[31:0];
    if (!c.carrier_rate[31] && sum[32]) c.carrier_cycles = c.carrier_cycles + 1;
    if (c.carrier_rate[31] && !sum[32]) c.carrier_cycles = c.carrier_cycles - 1;

    sum = {1'b0, c.code_fraction} + {1'b0, c.code_rate + move_rate};
    c.code_fraction = sum[31:0];
    if (sum[32]) return ml_cgen_model::prompt_advance(c, p);
    return 1'b0;
  endfunction

  // ONE SLOT
  // Runs the block for one channel, appends its dumps and returns 1 on a promotion.
  function bit run_slot(ml_ctx c, ml_slot_info s, bit [7:0] samples[ML_BLOCK_SAMPLES],
                        ref ml_dump dumps[$]);
    bit promoted = start_slot(c, s);
    bit epoch_due = 1'b0;
    for (int n = 0; n < ML_BLOCK_SAMPLES; n++) begin
      if (epoch_due) dumps.push_back(make_dump(c, s, s.block[15:0], n));
      if (latch_armed && s.block == latch_block && n == latch_position)
        captures.push_back(make_capture(c, s, n));
      epoch_due = run_sample(c, samples[n]);
    end
    if (epoch_due) dumps.push_back(make_dump(c, s, s.block[15:0] + 16'd1, 0));
    c.cl_armed = 1'b0;
    move_rate  = '0;
    return promoted;
  endfunction
endclass
