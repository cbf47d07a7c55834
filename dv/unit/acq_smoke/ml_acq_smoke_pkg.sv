// Reference model of an acquisition job and stimulus for the bring-up bench.
package ml_acq_smoke_pkg;

  localparam int POINTS = 4096;
  localparam int SEGMENT = 2046;
  localparam int LAGS = 2048;
  localparam int CHIPS = 1023;

  // JOB
  typedef struct {
    int band;
    int mode;
    int profile;
    int arm;
    int now;
    int tag;
    int channel;
    int generation;
    int noncoherent;
    int coherent;
    int init0;
    int init1;
    int init2;
    int phase;
    int first_bin;
    int spacing;
    int start;
    int bin_count;
  } job_t;

  function automatic logic [191:0] job_words(job_t job);
    logic [31:0] word[6];
    word[0] = 32'(job.band) | 32'(job.mode) << 2 | 32'(job.profile) << 4 | 32'(job.arm) << 6 |
        32'(job.now) << 7 | 32'(job.tag) << 8 | 32'(job.channel) << 16 |
        32'(job.generation) << 21 | 32'(job.noncoherent) << 25;
    word[1] = 32'(job.init0) | 32'(job.coherent) << 27;
    word[2] = 32'(job.init1);
    word[3] = 32'(job.init2) | 32'(job.phase) << 13;
    word[4] = (32'(job.first_bin) & 32'hF_FFFF) | (32'(job.spacing) & 32'hFFF) << 20;
    word[5] = (32'(job.start) & 32'hFF_FFFF) | 32'(job.bin_count) << 24;
    return {word[5], word[4], word[3], word[2], word[1], word[0]};
  endfunction

  // PROFILE
  typedef struct {
    int taps[3];
    int short_cycle[3];
    int lfsr_slots[3];
    int restart[3];
    int select[2];
    int arm_slots[2];
    int ms_chips;
    int period_ms;
  } profile_t;

  function automatic logic [215:0] profile_bits(profile_t profile);
    logic [215:0] bits;
    bits = '0;
    bits[0+:27] = 27'(profile.taps[0]);
    bits[27+:27] = 27'(profile.taps[1]);
    bits[54+:27] = 27'(profile.taps[2]);
    bits[81+:20] = 20'(profile.short_cycle[0]);
    bits[101+:14] = 14'(profile.short_cycle[1]);
    bits[115+:13] = 13'(profile.short_cycle[2]);
    for (int k = 0; k < 3; k++) begin
      bits[128+2*k+:2] = 2'(profile.lfsr_slots[k]);
      bits[134+k] = 1'(profile.restart[k]);
    end
    bits[137+:3] = 3'(profile.select[0]);
    bits[140+:2] = 2'(profile.arm_slots[0]);
    bits[142+:3] = 3'(profile.select[1]);
    bits[145+:2] = 2'(profile.arm_slots[1]);
    bits[147+:14] = 14'(profile.ms_chips);
    bits[161+:5] = 5'(profile.period_ms);
    return bits;
  endfunction

  function automatic void make_chips(profile_t profile, job_t job, output int chips[CHIPS]);
    int stream[];
    make_stream(profile, job, CHIPS, stream);
    for (int chip = 0; chip < CHIPS; chip++) chips[chip] = stream[chip];
  endfunction

  // Composite chips of one arm from the profile, as +1, -1 or 0, after
  // skipping the first chips of the code phase.
  function automatic void make_stream(profile_t profile, job_t job, int length, output int chips[]);
    /* verilator no_inline_task */
    int state[3];
    int init[3];
    int count[3];
    int ms_chip;
    int parity;
    int total;
    int reference_value;
    init[0] = job.init0;
    init[1] = job.init1;
    init[2] = job.init2;
    state = init;
    count = '{0, 0, 0};
    ms_chip = 0;
    parity = 0;
    chips = new[length];
    total = job.phase + length;
    for (int chip = 0; chip < total; chip++) begin
      int arm_bit = 0;
      bit ms_end;
      for (int k = 0; k < 3; k++) begin
        if (((profile.select[job.arm] >> k) & 1) != 0) arm_bit ^= state[k] & 1;
      end
      reference_value = (((profile.arm_slots[job.arm] >> parity) & 1) != 0) ? (arm_bit != 0 ? -1 : 1) : 0;
      if (chip >= job.phase) chips[chip-job.phase] = reference_value;
      ms_end = ms_chip == profile.ms_chips - 1;
      for (int k = 0; k < 3; k++) begin
        bit clocked = ((profile.lfsr_slots[k] >> parity) & 1) != 0;
        if (ms_end && profile.restart[k] != 0) begin
          state[k] = init[k];
          count[k] = 0;
        end else if (clocked && profile.short_cycle[k] != 0 && count[k] + 1 == profile.short_cycle[k]) begin
          state[k] = init[k];
          count[k] = 0;
        end else if (clocked) begin
          state[k] = ((state[k] & 1) != 0) ? ((state[k] >> 1) ^ profile.taps[k]) : (state[k] >> 1);
          count[k]++;
        end
      end
      ms_chip = ms_end ? 0 : ms_chip + 1;
      parity ^= 1;
    end
  endfunction

  // TRANSFORM
  // Radix-4 decimation in frequency with a block exponent, bit exact to the
  // transform specification, returned in natural bin order. The model
  // functions are kept out of line, because inlining them at every call
  // makes the bench take many times longer to compile.
  function automatic int peak_shift(longint peak);
    if (peak < 4096) return 0;
    if (peak < 8192) return 1;
    if (peak < 16384) return 2;
    return 3;
  endfunction

  function automatic void transform(ref longint re[POINTS], ref longint im[POINTS], input bit inverse,
                                    output int exponent);
    /* verilator no_inline_task */
    longint x_re[POINTS];
    longint x_im[POINTS];
    longint peak;
    int twiddle_cos[POINTS];
    int twiddle_sin[POINTS];
    exponent = 0;
    for (int e = 0; e < POINTS; e++) begin
      twiddle_cos[e] = int'($floor(16384.0 * $cos(2.0 * 3.14159265358979323846 * e / POINTS) + 0.5));
      twiddle_sin[e] = int'($floor(16384.0 * $sin(2.0 * 3.14159265358979323846 * e / POINTS) + 0.5));
    end
    peak = 0;
    for (int n = 0; n < POINTS; n++) begin
      if ((re[n] < 0 ? -re[n] : re[n]) > peak) peak = re[n] < 0 ? -re[n] : re[n];
      if ((im[n] < 0 ? -im[n] : im[n]) > peak) peak = im[n] < 0 ? -im[n] : im[n];
    end
    x_re = re;
    x_im = im;
    for (int pass = 0; pass < 6; pass++) begin
      int stride = 1 << (2 * (5 - pass));
      int shift = peak_shift(peak);
      longint next_peak = 0;
      exponent += shift;
      for (int group = 0; group < POINTS; group += 4 * stride) begin
        for (int r = 0; r < stride; r++) begin
          longint a_re[4];
          longint a_im[4];
          longint y_re[4];
          longint y_im[4];
          for (int l = 0; l < 4; l++) begin
            a_re[l] = x_re[group+r+l*stride];
            a_im[l] = x_im[group+r+l*stride];
          end
          if (shift > 0) begin
            a_re[0] += 1 << (shift - 1);
            a_im[0] += 1 << (shift - 1);
          end
          y_re[0] = a_re[0] + a_re[1] + a_re[2] + a_re[3];
          y_im[0] = a_im[0] + a_im[1] + a_im[2] + a_im[3];
          y_re[2] = a_re[0] - a_re[1] + a_re[2] - a_re[3];
          y_im[2] = a_im[0] - a_im[1] + a_im[2] - a_im[3];
          // a0 - j a1 - a2 + j a3 and a0 + j a1 - a2 - j a3
          y_re[1] = a_re[0] + a_im[1] - a_re[2] - a_im[3];
          y_im[1] = a_im[0] - a_re[1] - a_im[2] + a_re[3];
          y_re[3] = a_re[0] - a_im[1] - a_re[2] + a_im[3];
          y_im[3] = a_im[0] + a_re[1] - a_im[2] - a_re[3];
          if (inverse) begin
            longint swap_re = y_re[1];
            longint swap_im = y_im[1];
            y_re[1] = y_re[3];
            y_im[1] = y_im[3];
            y_re[3] = swap_re;
            y_im[3] = swap_im;
          end
          for (int m = 0; m < 4; m++) begin
            int e = m * r * (1 << (2 * pass));
            longint w_re = longint'(twiddle_cos[e]);
            longint w_im = inverse ? longint'(twiddle_sin[e]) : -longint'(twiddle_sin[e]);
            longint s_re = y_re[m] >>> shift;
            longint s_im = y_im[m] >>> shift;
            longint p_re = s_re * w_re - s_im * w_im;
            longint p_im = s_re * w_im + s_im * w_re;
            longint z_re = (p_re + 8192) >>> 14;
            longint z_im = (p_im + 8192) >>> 14;
            x_re[group+r+m*stride] = z_re;
            x_im[group+r+m*stride] = z_im;
            if ((z_re < 0 ? -z_re : z_re) > next_peak) next_peak = z_re < 0 ? -z_re : z_re;
            if ((z_im < 0 ? -z_im : z_im) > next_peak) next_peak = z_im < 0 ? -z_im : z_im;
          end
        end
      end
      peak = next_peak;
    end
    for (int n = 0; n < POINTS; n++) begin
      int k = 0;
      for (int digit = 0; digit < 6; digit++) k |= ((n >> (2 * digit)) & 3) << (2 * (5 - digit));
      re[k] = x_re[n];
      im[k] = x_im[n];
    end
  endfunction

  // SEARCH
  typedef struct {
    int status;
    int exponent;
    bit saturated;
    longint noise;
    int lag[4];
    int bin[4];
    longint power[4];
  } result_t;

  function automatic int wipe_table(int entry);
    int table_values[8] = '{64, 61, 56, 49, 41, 30, 19, 6};
    return table_values[entry];
  endfunction

  function automatic int level(logic [3:0] code);
    return int'($signed(code));
  endfunction

  function automatic void search(profile_t profile, job_t job, ref logic [7:0] snapshot[],
                                 output result_t result);
    /* verilator no_inline_task */
    int chips[CHIPS];
    longint re[POINTS];
    longint im[POINTS];
    longint code_re[POINTS];
    longint code_im[POINTS];
    longint accumulated[LAGS];
    longint magnitude_or;
    longint sum;
    int top;
    int shift;
    int exponent;
    int forward_exponent;
    int reference_value;
    bit first = 1;

    result.status = 0;
    result.exponent = 0;
    result.saturated = 0;
    result.noise = 0;
    for (int i = 0; i < 4; i++) begin
      result.lag[i] = 0;
      result.bin[i] = 0;
      result.power[i] = 0;
    end

    // Code spectrum
    make_chips(profile, job, chips);
    for (int j = 0; j < POINTS; j++) begin
      re[j] = j < 2 * CHIPS ? 16384 * chips[j>>1] : 0;
      im[j] = 0;
    end
    transform(re, im, 0, exponent);
    magnitude_or = 0;
    for (int j = 0; j < POINTS; j++) begin
      magnitude_or |= (re[j] ^ (re[j] >>> 15)) & 64'h7FFF;
      magnitude_or |= (im[j] ^ (im[j] >>> 15)) & 64'h7FFF;
    end
    top = -1;
    for (int b = 0; b < 15; b++) if (((magnitude_or >> b) & 1) != 0) top = b;
    shift = top > 6 ? top - 6 : 0;
    for (int j = 0; j < POINTS; j++) begin
      longint half = shift > 0 ? 1 << (shift - 1) : 0;
      code_re[j] = (re[j] + half) >>> shift;
      code_im[j] = (im[j] + half) >>> shift;
      if (code_re[j] > 127) code_re[j] = 127;
      if (code_re[j] < -127) code_re[j] = -127;
      if (code_im[j] > 127) code_im[j] = 127;
      if (code_im[j] < -127) code_im[j] = -127;
    end

    // Bins and segments
    sum = 0;
    reference_value = 0;
    for (int bin = 0; bin < job.bin_count; bin++) begin
      logic [31:0] rate = 32'(job.first_bin) * 256 + 32'(bin) * 32'(job.spacing) * 4096;
      for (int segment = 0; segment < job.noncoherent; segment++) begin
        longint inv_re[POINTS];
        longint inv_im[POINTS];
        int inverse_exponent;
        int d;
        for (int j = 0; j < POINTS; j++) begin
          logic [7:0] code = snapshot[SEGMENT*segment+j];
          int i_level = level(code[7:4]);
          int q_level = level(code[3:0]);
          logic [31:0] phase = 32'(j) * rate;
          int q = int'(phase[31:27]);
          int a = q % 8;
          int c = wipe_table(a);
          int s = wipe_table(7 - a);
          int cosine;
          int sine;
          if (i_level == -8) begin
            i_level = 0;
            q_level = 0;
          end
          case (q >> 3)
            0: begin cosine = c; sine = s; end
            1: begin cosine = -s; sine = c; end
            2: begin cosine = -c; sine = -s; end
            default: begin cosine = s; sine = -c; end
          endcase
          re[j] = 16 * (i_level * cosine + q_level * sine);
          im[j] = 16 * (q_level * cosine - i_level * sine);
        end
        transform(re, im, 0, forward_exponent);
        for (int j = 0; j < POINTS; j++) begin
          inv_re[j] = (re[j] * code_re[j] + im[j] * code_im[j] + 128) >>> 8;
          inv_im[j] = (im[j] * code_re[j] - re[j] * code_im[j] + 128) >>> 8;
        end
        transform(inv_re, inv_im, 1, inverse_exponent);
        exponent = forward_exponent + inverse_exponent;
        if (first) begin
          reference_value = exponent;
          first = 0;
        end
        d = 2 * (exponent - reference_value) - 10;
        for (int t = 0; t < LAGS; t++) begin
          longint p = inv_re[t] * inv_re[t] + inv_im[t] * inv_im[t];
          longint w;
          if (d >= 0) begin
            w = d >= 32 ? (p != 0 ? 64'h1_0000_0000 : 0) : p << d;
            if (w > 64'hFFFF_FFFF) begin
              w = 64'hFFFF_FFFF;
              result.saturated = 1;
            end
          end else begin
            w = -d >= 32 ? 0 : p >> -d;
          end
          if (segment == 0) accumulated[t] = w;
          else accumulated[t] += w;
          if (accumulated[t] > 64'hFFFF_FFFF) begin
            accumulated[t] = 64'hFFFF_FFFF;
            result.saturated = 1;
          end
        end
      end
      for (int t = 0; t < LAGS; t++) begin
        int place;
        sum += accumulated[t];
        if (accumulated[t] > result.power[3]) begin
          place = 0;
          while (result.power[place] >= accumulated[t]) place++;
          for (int i = 3; i > place; i--) begin
            result.power[i] = result.power[i-1];
            result.lag[i] = result.lag[i-1];
            result.bin[i] = result.bin[i-1];
          end
          result.power[place] = accumulated[t];
          result.lag[place] = t;
          result.bin[place] = bin;
        end
      end
    end
    result.exponent = reference_value > 63 ? 63 : reference_value;
    result.noise = sum / (longint'(LAGS) * job.bin_count);
  endfunction

  // AIDED SEARCH
  // Segment-outer order: each segment's code spectrum is made once and every
  // bin's product is added into that bin's frequency-domain sum.
  function automatic void search_aided(profile_t profile, job_t job, ref logic [7:0] snapshot[],
                                       output result_t result);
    /* verilator no_inline_task */
    int segments = job.mode == 1 ? 20 : 10;
    int stream[];
    longint sum_re[];
    longint sum_im[];
    longint re[POINTS];
    longint im[POINTS];
    longint code_re[POINTS];
    longint code_im[POINTS];
    longint total;
    int sum_reference;
    int power_reference;

    result.status = 0;
    result.exponent = 0;
    result.saturated = 0;
    result.noise = 0;
    for (int i = 0; i < 4; i++) begin
      result.lag[i] = 0;
      result.bin[i] = 0;
      result.power[i] = 0;
    end
    make_stream(profile, job, CHIPS * segments, stream);
    sum_re = new[job.bin_count * POINTS];
    sum_im = new[job.bin_count * POINTS];
    sum_reference = 0;

    for (int segment = 0; segment < segments; segment++) begin
      int code_exponent;
      int code_scale;
      longint magnitude_or = 0;
      int top = -1;
      int shift;
      for (int j = 0; j < POINTS; j++) begin
        re[j] = j < 2 * CHIPS ? 16384 * stream[CHIPS*segment+(j>>1)] : 0;
        im[j] = 0;
      end
      transform(re, im, 0, code_exponent);
      for (int j = 0; j < POINTS; j++) begin
        magnitude_or |= (re[j] ^ (re[j] >>> 15)) & 64'h7FFF;
        magnitude_or |= (im[j] ^ (im[j] >>> 15)) & 64'h7FFF;
      end
      for (int b = 0; b < 15; b++) if (((magnitude_or >> b) & 1) != 0) top = b;
      shift = top > 6 ? top - 6 : 0;
      for (int j = 0; j < POINTS; j++) begin
        longint half = shift > 0 ? 1 << (shift - 1) : 0;
        code_re[j] = (re[j] + half) >>> shift;
        code_im[j] = (im[j] + half) >>> shift;
        if (code_re[j] > 127) code_re[j] = 127;
        if (code_re[j] < -127) code_re[j] = -127;
        if (code_im[j] > 127) code_im[j] = 127;
        if (code_im[j] < -127) code_im[j] = -127;
      end
      code_scale = code_exponent + shift;

      for (int bin = 0; bin < job.bin_count; bin++) begin
        logic [31:0] rate = 32'(job.first_bin) * 256 + 32'(bin) * 32'(job.spacing) * 4096;
        int forward_exponent;
        int d;
        for (int j = 0; j < POINTS; j++) begin
          logic [7:0] code = snapshot[SEGMENT*segment+j];
          int i_level = level(code[7:4]);
          int q_level = level(code[3:0]);
          logic [31:0] phase = 32'(SEGMENT * segment + j) * rate;
          int q = int'(phase[31:27]);
          int a = q % 8;
          int c = wipe_table(a);
          int s = wipe_table(7 - a);
          int cosine;
          int sine;
          if (i_level == -8) begin
            i_level = 0;
            q_level = 0;
          end
          case (q >> 3)
            0: begin cosine = c; sine = s; end
            1: begin cosine = -s; sine = c; end
            2: begin cosine = -c; sine = -s; end
            default: begin cosine = s; sine = -c; end
          endcase
          re[j] = 16 * (i_level * cosine + q_level * sine);
          im[j] = 16 * (q_level * cosine - i_level * sine);
        end
        transform(re, im, 0, forward_exponent);
        if (segment == 0 && bin == 0) sum_reference = forward_exponent + code_scale;
        d = forward_exponent + code_scale - sum_reference;
        for (int j = 0; j < POINTS; j++) begin
          longint product[2];
          product[0] = (re[j] * code_re[j] + im[j] * code_im[j] + 128) >>> 8;
          product[1] = (im[j] * code_re[j] - re[j] * code_im[j] + 128) >>> 8;
          for (int part = 0; part < 2; part++) begin
            longint w = d >= 0 ? product[part] <<< d : product[part] >>> -d;
            longint previous = part == 0 ? sum_re[bin*POINTS+j] : sum_im[bin*POINTS+j];
            longint value = segment == 0 ? w : previous + w;
            if (value > 262143) begin
              value = 262143;
              result.saturated = 1;
            end
            if (value < -262144) begin
              value = -262144;
              result.saturated = 1;
            end
            if (part == 0) sum_re[bin*POINTS+j] = value;
            else sum_im[bin*POINTS+j] = value;
          end
        end
      end
    end

    total = 0;
    power_reference = 0;
    for (int bin = 0; bin < job.bin_count; bin++) begin
      longint magnitude_or = 0;
      int top = -1;
      int scale;
      int inverse_exponent;
      int exponent;
      int d;
      for (int j = 0; j < POINTS; j++) begin
        magnitude_or |= (sum_re[bin*POINTS+j] ^ (sum_re[bin*POINTS+j] >>> 18)) & 64'h3_FFFF;
        magnitude_or |= (sum_im[bin*POINTS+j] ^ (sum_im[bin*POINTS+j] >>> 18)) & 64'h3_FFFF;
      end
      for (int b = 0; b < 18; b++) if (((magnitude_or >> b) & 1) != 0) top = b;
      scale = top > 14 ? top - 14 : 0;
      for (int j = 0; j < POINTS; j++) begin
        re[j] = sum_re[bin*POINTS+j] >>> scale;
        im[j] = sum_im[bin*POINTS+j] >>> scale;
      end
      transform(re, im, 1, inverse_exponent);
      exponent = sum_reference + scale + inverse_exponent;
      if (bin == 0) power_reference = exponent;
      d = 2 * (exponent - power_reference) - 10;
      for (int t = 0; t < LAGS; t++) begin
        longint p = re[t] * re[t] + im[t] * im[t];
        longint w;
        int place;
        if (d >= 0) begin
          w = d >= 32 ? (p != 0 ? 64'h1_0000_0000 : 0) : p << d;
          if (w > 64'hFFFF_FFFF) begin
            w = 64'hFFFF_FFFF;
            result.saturated = 1;
          end
        end else begin
          w = -d >= 32 ? 0 : p >> -d;
        end
        total += w;
        if (w > result.power[3]) begin
          place = 0;
          while (result.power[place] >= w) place++;
          for (int i = 3; i > place; i--) begin
            result.power[i] = result.power[i-1];
            result.lag[i] = result.lag[i-1];
            result.bin[i] = result.bin[i-1];
          end
          result.power[place] = w;
          result.lag[place] = t;
          result.bin[place] = bin;
        end
      end
    end
    result.exponent = power_reference > 63 ? 63 : power_reference;
    result.noise = total / (longint'(LAGS) * job.bin_count);
  endfunction

  function automatic logic [511:0] record_bits(job_t job, bit source, result_t result, int start_index);
    logic [511:0] bits;
    bits = '0;
    bits[3:0] = 4'd6;
    bits[5:4] = 2'(job.band);
    bits[10:6] = 5'(job.channel);
    bits[14:11] = 4'(job.generation);
    bits[15] = source;
    bits[23:16] = 8'(job.tag);
    bits[27:24] = 4'(result.status);
    bits[33:28] = 6'(result.exponent);
    bits[34] = result.saturated;
    bits[63:40] = 24'(start_index);
    bits[95:64] = 32'(result.noise);
    for (int i = 0; i < 4; i++) begin
      bits[96+64*i+:16] = 16'(result.lag[i]);
      bits[112+64*i+:16] = 16'(result.bin[i]);
      bits[128+64*i+:32] = 32'(result.power[i]);
    end
    return bits;
  endfunction

endpackage
