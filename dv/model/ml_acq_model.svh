typedef bit [ML_ACQ_JOB_BITS-1:0] ml_acq_job_t;
typedef bit [ML_RECORD_BITS-1:0] ml_acq_record_t;

// One job as six words, with its decoded fields
class ml_acq_job;
  bit [31:0] word[ML_ACQ_JOB_WORDS];
  bit from_loop;

  function void from_bits(ml_acq_job_t bits);
    for (int w = 0; w < ML_ACQ_JOB_WORDS; w++) word[w] = bits[32*w+:32];
  endfunction

  function void set(int index, int lsb, int bits, longint value);
    for (int b = 0; b < bits; b++) word[index][lsb+b] = value[b];
  endfunction

  function ml_acq_job_t to_bits();
    ml_acq_job_t bits;
    for (int w = 0; w < ML_ACQ_JOB_WORDS; w++) bits[32*w+:32] = word[w];
    return bits;
  endfunction

  function int band();
    return int'(word[0][ACQ_BAND_LSB+:2]);
  endfunction

  function int mode();
    return int'(word[0][ACQ_MODE_LSB+:ACQ_MODE_BITS]);
  endfunction

  function int profile();
    return int'(word[0][ACQ_PROFILE_LSB+:2]);
  endfunction

  function int arm();
    return int'(word[0][ACQ_ARM_BIT]);
  endfunction

  function bit now();
    return word[0][ACQ_NOW_BIT];
  endfunction

  function int tag();
    return int'(word[0][ACQ_TAG_JOB_LSB+:ACQ_TAG_JOB_BITS]);
  endfunction

  function int channel();
    return int'(word[0][ACQ_TAG_CHANNEL_LSB+:5]);
  endfunction

  function int generation();
    return int'(word[0][ACQ_TAG_GENERATION_LSB+:4]);
  endfunction

  function int noncoherent();
    return int'(word[0][ACQ_NONCOHERENT_LSB+:ACQ_NONCOHERENT_BITS]);
  endfunction

  function int coherent();
    return int'(word[1][ACQ_COHERENT_LSB+:ACQ_COHERENT_BITS]);
  endfunction

  function int drift();
    return int'(signed'(word[3][ACQ_DRIFT_LSB+:ACQ_DRIFT_BITS]));
  endfunction

  // Milliseconds searched one after the other, more than one in mode 2 only
  function int milliseconds();
    return (mode() == ACQ_MODE_L5) ? noncoherent() : 1;
  endfunction

  // Samples from the start of millisecond 0 to that of millisecond n, drift rounded with
  // halves up
  function int millisecond_offset(int n);
    if (n == 0) return 0;
    return ACQ_L5_SPACING * n + int'((longint'(n) * longint'(drift()) + 16) >>> 5);
  endfunction

  function int unsigned millisecond_start(int unsigned first_start, int n);
    return int'((longint'(first_start) + longint'(millisecond_offset(n))) &
                ((longint'(1) << ACQ_START_BITS) - 1));
  endfunction

  // Stream samples from the first of millisecond 0 to the last of the last millisecond
  function int span_samples();
    return millisecond_offset(milliseconds() - 1) + snapshot_samples();
  endfunction

  // Position u of a waiting sample, in tracking samples for mode 1
  function int unsigned position(int unsigned index);
    int unsigned tens = (mode() == ACQ_MODE_CM) ? ACQ_CM_START_SPAN : 1;
    return int'((longint'(tens) * longint'(index)) & ((longint'(1) << ACQ_START_BITS) - 1));
  endfunction

  // 0 if a sample of this index starts the snapshot, 1 if it ends the job as LATE and
  // 2 if the job goes on waiting, with now clear
  function int start_match(int unsigned index, int unsigned start_index);
    int unsigned window = (mode() == ACQ_MODE_CM) ? ACQ_CM_START_SPAN : 1;
    int unsigned distance = (position(index) - start_index) & ((1 << ACQ_START_BITS) - 1);
    if (distance < window) return 0;
    if (distance < (1 << (ACQ_START_BITS - 1))) return 1;
    return 2;
  endfunction

  function bit [ML_LFSR_BITS-1:0] init_state(int k);
    case (k)
      0: return word[1][ML_LFSR_BITS-1:0];
      1: return word[2][ML_LFSR_BITS-1:0];
      default: return ML_LFSR_BITS'(word[3][ACQ_INIT2_BITS-1:0]);
    endcase
  endfunction

  function int code_phase();
    return int'(word[3][ACQ_PHASE_LSB+:ACQ_PHASE_BITS]);
  endfunction

  function int first_bin();
    return int'(signed'(word[4][ACQ_FIRST_BIN_LSB+:ACQ_FIRST_BIN_BITS]));
  endfunction

  function int spacing();
    return int'(signed'(word[4][ACQ_SPACING_LSB+:ACQ_SPACING_BITS]));
  endfunction

  function int unsigned start();
    return int'(word[5][ACQ_START_LSB+:ACQ_START_BITS]);
  endfunction

  function int bin_count();
    return int'(word[5][ACQ_BINS_LSB+:ACQ_BINS_BITS]);
  endfunction

  // Carrier rate of bin k in 2^-32 cycles a sample
  function bit [31:0] rate(int k);
    return 32'(first_bin() <<< ACQ_FIRST_BIN_SHIFT) + 32'((k * spacing()) <<< ACQ_SPACING_SHIFT);
  endfunction

  // Segments G and the samples S the snapshot holds for this job
  function int segments();
    case (mode())
      ACQ_MODE_CM: return ACQ_CM_SEGMENTS;
      ACQ_MODE_L5: return ACQ_L5_SEGMENTS;
      default: return noncoherent();
    endcase
  endfunction

  function int snapshot_samples();
    return ACQ_SEGMENT_SAMPLES * (segments() - 1) + ACQ_FFT_POINTS;
  endfunction
endclass

class ml_acq_model;
  localparam int WipeTable[8] = '{64, 61, 56, 49, 41, 30, 19, 6};
  localparam longint unsigned PowerLimit = 64'hFFFF_FFFF;
  localparam longint SumHigh = (longint'(1) << (ACQ_SUM_BITS - 1)) - 1;
  localparam longint SumLow = -(longint'(1) << (ACQ_SUM_BITS - 1));
  localparam int ShiftCap = 40;  // beyond it an aligned product is 0, -1 or clamped anyway

  bit [ML_PROFILES*PBUS_BITS-1:0] profile_bus;
  ml_fft_model fft = new();

  // Code spectrum of the current job
  int code_re[ACQ_FFT_POINTS];
  int code_im[ACQ_FFT_POINTS];
  int code_exponent;
  int code_shift;

  // Code spectra and code scales of the segments of an aided job
  int segment_code_re[][ACQ_FFT_POINTS];
  int segment_code_im[][ACQ_FFT_POINTS];
  int code_scale[];

  // Accumulated powers of the last search, bin-major
  longint unsigned power[];
  int exponent_zero;
  bit saturated;
  int replica[ACQ_FFT_POINTS];

  // Frequency-domain sum of the current bin
  longint sum_re[ACQ_FFT_POINTS];
  longint sum_im[ACQ_FFT_POINTS];

  // JOB CHECKS
  function ml_profile job_profile(ml_acq_job job);
    ml_profile profile = new();
    profile.from_bus(profile_bus[PBUS_BITS*job.profile()+:PBUS_BITS]);
    return profile;
  endfunction

  function bit [3:0] check(ml_acq_job job);
    ml_profile profile = job_profile(job);
    int mode = job.mode();
    int bins_max = (mode == ACQ_MODE_CA) ? ACQ_BINS_MAX : ACQ_AIDED_BINS_MAX;
    int ms_chips = (mode == ACQ_MODE_L5) ? ACQ_L5_MS_CHIPS : ACQ_CA_MS_CHIPS;
    bit length_ok;

    if (job.band() == 3) return ACQ_STATUS_BAD_BAND;
    if (mode == 3 || (mode == ACQ_MODE_CM && job.band() != 1) ||
        (mode == ACQ_MODE_L5 && job.band() != 2))
      return ACQ_STATUS_BAD_MODE;
    if (job.bin_count() == 0 || job.bin_count() > bins_max) return ACQ_STATUS_BAD_BINS;

    case (mode)
      ACQ_MODE_CA:
      length_ok = job.coherent() == 1 && job.noncoherent() != 0 &&
          job.noncoherent() <= ACQ_NONCOHERENT_MAX;
      ACQ_MODE_CM: length_ok = job.coherent() == ACQ_CM_COHERENT && job.noncoherent() == 1;
      default:
      length_ok = job.coherent() == 1 && job.noncoherent() != 0 &&
          job.noncoherent() <= ACQ_L5_NONCOHERENT_MAX;
    endcase
    if (!length_ok) return ACQ_STATUS_BAD_LENGTH;

    if (profile.ms_chips != ms_chips || profile.arm_slots[job.arm()] == 0)
      return ACQ_STATUS_BAD_PROFILE;
    return ACQ_STATUS_OK;
  endfunction

  // RECORD
  function ml_acq_record_t header(ml_acq_job job, bit [3:0] status);
    ml_acq_record_t record = '0;
    record[REC_TYPE_LSB+:REC_TYPE_BITS] = REC_ACQUISITION;
    record[REC_BAND_LSB+:2] = 2'(job.band());
    record[REC_CHANNEL_LSB+:5] = 5'(job.channel());
    record[REC_GENERATION_LSB+:4] = 4'(job.generation());
    record[ACQ_REC_SOURCE_BIT] = job.from_loop;
    record[ACQ_JOB_LSB+:8] = 8'(job.tag());
    record[ACQ_STATUS_LSB+:4] = status;
    return record;
  endfunction

  function ml_acq_record_t rejected(ml_acq_job job, bit [3:0] status);
    return header(job, status);
  endfunction

  // REPLICA AND CODE SPECTRUM
  // Replica of segment 0 from a fresh generator, or of the next segment from the
  // generator state left by the previous call
  ml_ctx generator;

  function void make_replica(ml_acq_job job, bit continue_stream = 0);
    ml_profile profile = job_profile(job);
    ml_ctx state = generator;

    if (!continue_stream) state = new();
    for (int a = 0; a < ML_ARMS; a++) profile.sec_length[a] = '0;
    state.lane[CTX_LANE_INIT0] = 32'(job.init_state(0));
    state.lane[CTX_LANE_INIT1] = 32'(job.init_state(1));
    state.lane[CTX_LANE_INIT2] = 32'(job.init_state(2));
    if (!continue_stream) begin
      for (int k = 0; k < ML_LFSRS; k++) begin
        state.lfsr[k]  = job.init_state(k);
        state.count[k] = '0;
      end
      state.gen_ms = '0;
      state.parity = 1'b0;
      state.sec_index = '{default: '0};
      for (int i = 0; i < job.code_phase(); i++) ml_cgen_model::gen_chip(state, profile);
    end
    generator = state;
    for (int j = 0; j < ACQ_FFT_POINTS; j++) replica[j] = 0;
    for (int i = 0; i < ACQ_CA_MS_CHIPS; i++) begin
      int reference;
      ml_cgen_model::gen_chip(state, profile);
      reference = ml_cgen_model::window_reference(state, 4, job.arm());
      replica[2*i] = ACQ_REPLICA_LEVEL * reference;
      replica[2*i+1] = ACQ_REPLICA_LEVEL * reference;
    end
  endfunction

  function void make_code_spectrum(ml_acq_job job, bit continue_stream = 0);
    bit [15:0] spread = '0;
    int top = -1;

    make_replica(job, continue_stream);
    foreach (replica[j]) begin
      fft.re[j] = replica[j];
      fft.im[j] = 0;
    end
    fft.transform(1'b0, fft.peak());
    code_exponent = fft.exponent;

    for (int j = 0; j < ACQ_FFT_POINTS; j++) begin
      bit [15:0] part_re = 16'(fft.re[j]);
      bit [15:0] part_im = 16'(fft.im[j]);
      spread |= part_re ^ 16'($signed(part_re) >>> 15);
      spread |= part_im ^ 16'($signed(part_im) >>> 15);
    end
    for (int b = 0; b < 16; b++) if (spread[b]) top = b;
    code_shift = (top - ACQ_CODE_TOP > 0) ? top - ACQ_CODE_TOP : 0;

    for (int j = 0; j < ACQ_FFT_POINTS; j++) begin
      code_re[j] = code_round(fft.re[j]);
      code_im[j] = code_round(fft.im[j]);
    end
  endfunction

  function int code_round(int value);
    int half = (code_shift > 0) ? (1 << (code_shift - 1)) : 0;
    int result = (value + half) >>> code_shift;
    if (result > ACQ_CODE_LIMIT) result = ACQ_CODE_LIMIT;
    if (result < -ACQ_CODE_LIMIT) result = -ACQ_CODE_LIMIT;
    return result;
  endfunction

  // WIPE-OFF
  // Acquisition samples carry levels, like tracking samples
  static function int level(bit [3:0] code);
    return int'(signed'(code));
  endfunction

  // The phase of point j is (origin + j) r, origin 0 in mode 0
  function void wipe(ref byte unsigned snapshot[], input int first, input bit [31:0] rate,
                     input int origin = 0);
    for (int j = 0; j < ACQ_FFT_POINTS; j++) begin
      bit [7:0] sample = snapshot[first+j];
      bit [31:0] phase = 32'(origin + j) * rate;
      int q = int'(phase[31:27]);
      int a = q % 8;
      int quadrant = q >> 3;
      int c = WipeTable[a];
      int s = WipeTable[7-a];
      int cos_value, sin_value, i_level, q_level;
      case (quadrant)
        0: begin
          cos_value = c;
          sin_value = s;
        end
        1: begin
          cos_value = -s;
          sin_value = c;
        end
        2: begin
          cos_value = -c;
          sin_value = -s;
        end
        default: begin
          cos_value = s;
          sin_value = -c;
        end
      endcase
      if (sample[7:4] == 4'b1000) begin
        i_level = 0;
        q_level = 0;
      end else begin
        i_level = level(sample[7:4]);
        q_level = level(sample[3:0]);
      end
      fft.re[j] = 16 * (i_level * cos_value + q_level * sin_value);
      fft.im[j] = 16 * (q_level * cos_value - i_level * sin_value);
    end
  endfunction

  // SEARCH
  // snapshot[0] is snapshot sample 0, start its index (low 24 bits). For an aided L5 job
  // of several milliseconds the array holds the stream from the first sample of
  // millisecond 0 on, span_samples() in all, and millisecond n begins at entry
  // millisecond_offset(n).
  function ml_acq_record_t search(ml_acq_job job, ref byte unsigned snapshot[],
                                  input int unsigned start);
    int bin_total = job.bin_count();
    int segments = job.noncoherent();

    if (job.mode() != ACQ_MODE_CA) return search_aided(job, snapshot, start);

    make_code_spectrum(job);
    power = new[bin_total * ACQ_LAGS];
    saturated = 0;

    for (int k = 0; k < bin_total; k++) begin
      bit [31:0] rate = job.rate(k);
      for (int m = 0; m < segments; m++) begin
        int forward_exponent, segment_exponent, shift;

        wipe(snapshot, ACQ_SEGMENT_SAMPLES * m, rate);
        fft.transform(1'b0, fft.peak());
        forward_exponent = fft.exponent;

        for (int j = 0; j < ACQ_FFT_POINTS; j++) begin
          int x_re = fft.re[j];
          int x_im = fft.im[j];
          fft.re[j] = (x_re * code_re[j] + x_im * code_im[j] + 128) >>> ACQ_PRODUCT_SHIFT;
          fft.im[j] = (x_im * code_re[j] - x_re * code_im[j] + 128) >>> ACQ_PRODUCT_SHIFT;
        end
        fft.transform(1'b1, fft.peak());

        segment_exponent = forward_exponent + fft.exponent;
        if (k == 0 && m == 0) exponent_zero = segment_exponent;
        shift = 2 * (segment_exponent - exponent_zero) - ACQ_POWER_GUARD;

        for (int t = 0; t < ACQ_LAGS; t++) begin
          longint unsigned p = longint'(fft.re[t]) * longint'(fft.re[t]) +
              longint'(fft.im[t]) * longint'(fft.im[t]);
          longint unsigned w = aligned_power(p, shift);
          if (m == 0) begin
            power[k*ACQ_LAGS+t] = w;
          end else begin
            longint unsigned sum = power[k*ACQ_LAGS+t] + w;
            if (sum > PowerLimit) begin
              sum = PowerLimit;
              saturated = 1;
            end
            power[k*ACQ_LAGS+t] = sum;
          end
        end
      end
    end
    return result(job, start);
  endfunction

  // Power of one lag shifted by 2 (e - e0) - guard
  function longint unsigned aligned_power(longint unsigned p, int shift);
    longint unsigned w;
    if (shift >= 0) begin
      if (p != 0 && shift >= 32) w = PowerLimit + 1;
      else w = p << shift;
      if (w > PowerLimit) begin
        w = PowerLimit;
        saturated = 1;
      end
    end else begin
      w = (-shift >= 32) ? 0 : (p >> (-shift));
    end
    return w;
  endfunction

  function longint clamp_sum(longint value);
    if (value > SumHigh) begin
      saturated = 1;
      return SumHigh;
    end
    if (value < SumLow) begin
      saturated = 1;
      return SumLow;
    end
    return value;
  endfunction

  // Product component aligned by d = f - F, floor division for d below 0
  static function longint aligned_product(int value, int d);
    if (d > ShiftCap) d = ShiftCap;
    if (d < -ShiftCap) d = -ShiftCap;
    if (d >= 0) return longint'(value) <<< d;
    return longint'(value) >>> (-d);
  endfunction

  // AIDED SEARCH
  function ml_acq_record_t search_aided(ml_acq_job job, ref byte unsigned snapshot[],
                                        input int unsigned start);
    int bin_total = job.bin_count();
    int segments = job.segments();

    // One generator run, the replica of each segment continuing the previous one. Every
    // millisecond makes the same replicas again.
    segment_code_re = new[segments];
    segment_code_im = new[segments];
    code_scale = new[segments];
    for (int m = 0; m < segments; m++) begin
      make_code_spectrum(job, m > 0);
      segment_code_re[m] = code_re;
      segment_code_im[m] = code_im;
      code_scale[m] = code_exponent + code_shift;
    end

    power = new[bin_total * ACQ_LAGS];
    saturated = 0;
    for (int n = 0; n < job.milliseconds(); n++)
      search_millisecond(job, snapshot, job.millisecond_offset(n), n);
    return result(job, start);
  endfunction

  // Frequency-domain sums, inverse transform and powers of one millisecond, whose
  // snapshot begins at snapshot[base]
  function void search_millisecond(ml_acq_job job, ref byte unsigned snapshot[],
                                   input int base, input int n);
    int bin_total = job.bin_count();
    int segments = job.segments();
    int reference_exponent = 0;

    for (int k = 0; k < bin_total; k++) begin
      bit [31:0] rate = job.rate(k);
      int spread = 0;
      int top = -1;
      int scale, bin_exponent, shift;

      for (int m = 0; m < segments; m++) begin
        int product_exponent, d;

        wipe(snapshot, base + ACQ_SEGMENT_SAMPLES * m, rate, ACQ_SEGMENT_SAMPLES * m);
        fft.transform(1'b0, fft.peak());
        product_exponent = fft.exponent + code_scale[m];
        if (k == 0 && m == 0) reference_exponent = product_exponent;
        d = product_exponent - reference_exponent;

        for (int j = 0; j < ACQ_FFT_POINTS; j++) begin
          int x_re = fft.re[j];
          int x_im = fft.im[j];
          int p_re = (x_re * segment_code_re[m][j] + x_im * segment_code_im[m][j] + 128) >>>
              ACQ_PRODUCT_SHIFT;
          int p_im = (x_im * segment_code_re[m][j] - x_re * segment_code_im[m][j] + 128) >>>
              ACQ_PRODUCT_SHIFT;
          longint w_re = aligned_product(p_re, d);
          longint w_im = aligned_product(p_im, d);
          if (m == 0) begin
            sum_re[j] = clamp_sum(w_re);
            sum_im[j] = clamp_sum(w_im);
          end else begin
            sum_re[j] = clamp_sum(sum_re[j] + w_re);
            sum_im[j] = clamp_sum(sum_im[j] + w_im);
          end
        end
      end

      // Scale the sum into 16 bits for the inverse transform
      for (int j = 0; j < ACQ_FFT_POINTS; j++) begin
        int v_re = int'(sum_re[j]);
        int v_im = int'(sum_im[j]);
        spread |= v_re ^ (v_re >>> (ACQ_SUM_BITS - 1));
        spread |= v_im ^ (v_im >>> (ACQ_SUM_BITS - 1));
      end
      for (int b = 0; b < ACQ_SUM_BITS; b++) if (spread[b]) top = b;
      scale = (top - ACQ_SUM_TOP > 0) ? top - ACQ_SUM_TOP : 0;
      for (int j = 0; j < ACQ_FFT_POINTS; j++) begin
        fft.re[j] = int'(sum_re[j] >>> scale);
        fft.im[j] = int'(sum_im[j] >>> scale);
      end
      fft.transform(1'b1, fft.peak());

      // Powers aligned to bin 0 of millisecond 0, added to the earlier milliseconds
      bin_exponent = reference_exponent + scale + fft.exponent;
      if (k == 0 && n == 0) exponent_zero = bin_exponent;
      shift = 2 * (bin_exponent - exponent_zero) - ACQ_POWER_GUARD;
      for (int t = 0; t < ACQ_LAGS; t++) begin
        longint unsigned p = longint'(fft.re[t]) * longint'(fft.re[t]) +
            longint'(fft.im[t]) * longint'(fft.im[t]);
        longint unsigned w = aligned_power(p, shift);
        if (n == 0) begin
          power[k*ACQ_LAGS+t] = w;
        end else begin
          longint unsigned sum = power[k*ACQ_LAGS+t] + w;
          if (sum > PowerLimit) begin
            sum = PowerLimit;
            saturated = 1;
          end
          power[k*ACQ_LAGS+t] = sum;
        end
      end
    end
  endfunction

  // PEAKS, NOISE AND THE RECORD
  function ml_acq_record_t result(ml_acq_job job, int unsigned start);
    ml_acq_record_t record = header(job, ACQ_STATUS_OK);
    int bin_total = job.bin_count();
    longint unsigned peak_power[ACQ_PEAKS];
    int peak_lag[ACQ_PEAKS];
    int peak_bin[ACQ_PEAKS];
    longint unsigned total = 0;

    // Peaks in scan order, ties keep the earlier position
    for (int i = 0; i < ACQ_PEAKS; i++) begin
      peak_power[i] = 0;
      peak_lag[i]   = 0;
      peak_bin[i]   = 0;
    end
    for (int position = 0; position < bin_total * ACQ_LAGS; position++) begin
      longint unsigned value = power[position];
      total += value;
      if (value > peak_power[ACQ_PEAKS-1]) begin
        int place = ACQ_PEAKS - 1;
        while (place > 0 && peak_power[place-1] < value) begin
          peak_power[place] = peak_power[place-1];
          peak_lag[place]   = peak_lag[place-1];
          peak_bin[place]   = peak_bin[place-1];
          place--;
        end
        peak_power[place] = value;
        peak_lag[place]   = position % ACQ_LAGS;
        peak_bin[place]   = position / ACQ_LAGS;
      end
    end

    record[ACQ_EXPONENT_LSB+:6] = 6'((exponent_zero > 63) ? 63 : exponent_zero);
    record[ACQ_REC_SATURATED_BIT] = saturated;
    record[ACQ_REC_START_LSB+:ACQ_START_BITS] = ACQ_START_BITS'(start);
    record[ACQ_NOISE_LSB+:32] = 32'(total / longint'(ACQ_LAGS * bin_total));
    for (int i = 0; i < ACQ_PEAKS; i++) begin
      record[ACQ_PEAK_LSB+ACQ_PEAK_BITS*i+ACQ_PEAK_LAG_LSB+:16]   = 16'(peak_lag[i]);
      record[ACQ_PEAK_LSB+ACQ_PEAK_BITS*i+ACQ_PEAK_BIN_LSB+:16]   = 16'(peak_bin[i]);
      record[ACQ_PEAK_LSB+ACQ_PEAK_BITS*i+ACQ_PEAK_POWER_LSB+:32] = 32'(peak_power[i]);
    end
    return record;
  endfunction

  // FIELDS OF A RECORD
  static function int record_status(ml_acq_record_t record);
    return int'(record[ACQ_STATUS_LSB+:4]);
  endfunction

  static function int unsigned record_start(ml_acq_record_t record);
    return int'(record[ACQ_REC_START_LSB+:ACQ_START_BITS]);
  endfunction

  static function int peak_lag(ml_acq_record_t record, int i);
    return int'(record[ACQ_PEAK_LSB+ACQ_PEAK_BITS*i+ACQ_PEAK_LAG_LSB+:16]);
  endfunction

  static function int peak_bin(ml_acq_record_t record, int i);
    return int'(record[ACQ_PEAK_LSB+ACQ_PEAK_BITS*i+ACQ_PEAK_BIN_LSB+:16]);
  endfunction

  static function longint unsigned peak_power(ml_acq_record_t record, int i);
    return longint'(record[ACQ_PEAK_LSB+ACQ_PEAK_BITS*i+ACQ_PEAK_POWER_LSB+:32]);
  endfunction

  static function longint unsigned noise_mean(ml_acq_record_t record);
    return longint'(record[ACQ_NOISE_LSB+:32]);
  endfunction
endclass
