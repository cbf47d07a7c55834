`include "ml_fe.vh"

class ml_fe_notch_model;
  static int sine[256];
  static bit sine_ready = 1'b0;

  bit enable;
  bit [3:0] rate;
  bit [9:0] start;
  int t[2];
  bit [19:0] theta;
  int depth;

  function new();
    if (!sine_ready) begin
      for (int i = 0; i < 256; i++)
        sine[i] = int'($floor(2047.0 * $sin(2.0 * 3.141592653589793 * (real'(i) + 0.5) / 1024.0)
                   + 0.5));
      sine_ready = 1'b1;
    end
    t = '{0, 0};
    theta = '0;
    depth = 0;
  endfunction

  static function int wrap16(longint value);
    return int'(signed'(value[15:0]));
  endfunction

  function void zero(bit [19:0] phase, output int c, output int s);
    int i = int'(phase[17:10]);
    case (phase[19:18])
      2'd0: begin
        c = sine[255-i];
        s = sine[i];
      end
      2'd1: begin
        c = -sine[i];
        s = sine[255-i];
      end
      2'd2: begin
        c = -sine[255-i];
        s = -sine[i];
      end
      default: begin
        c = sine[i];
        s = -sine[255-i];
      end
    endcase
  endfunction

  // State of a disabled section
  function void hold(bit [9:0] value);
    t = '{0, 0};
    depth = 0;
    theta = {value, 10'd0};
  endfunction

  // One input in y units, returns the section output
  function void step(int x[2], bit marked, output int y[2]);
    int e[2];
    int s[2];
    int g;
    int c;
    int sn;
    int a;
    if (!enable) begin
      hold(start);
      y = x;
      return;
    end
    for (int k = 0; k < 2; k++) begin
      e[k] = x[k] - (t[k] >>> 5);
      s[k] = wrap16(longint'(e[k]) + longint'(t[k]));
      y[k] = marked ? 0 : (e[k] > 511 ? 511 : (e[k] < -511 ? -511 : e[k]));
    end
    if (!marked) begin
      g = (e[0] >= 0 ? s[1] : -s[1]) - (e[1] >= 0 ? s[0] : -s[0]);
      if (g > 0) theta = theta - (20'd1 << rate);
      else if (g < 0) theta = theta + (20'd1 << rate);
      a = ((s[0] < 0 ? -s[0] : s[0]) + (s[1] < 0 ? -s[1] : s[1])) >>> 1;
      depth = depth + ((a - depth) >>> 6);
    end
    zero(theta, c, sn);
    t[0] = wrap16((longint'(c) * s[0] - longint'(sn) * s[1]) >>> 11);
    t[1] = wrap16((longint'(c) * s[1] + longint'(sn) * s[0]) >>> 11);
  endfunction
endclass

class ml_fe_band_model;
  localparam int Taps = 11;
  static const int h[Taps] = '{3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3};

  bit dc_enable = 1'b1;
  bit [3:0] dc_shift = 4'(FE_DC_SHIFT_RESET);
  bit [7:0] gain = 8'(FE_GAIN_RESET);
  int dc[2];  // I and Q, 24-bit values held sign-extended
  int y_history[2][Taps];  // newest first
  bit even_gap;

  // Settings waiting for their input or tracking index
  bit dc_due;
  longint unsigned dc_at;
  bit next_dc_enable;
  bit [3:0] next_dc_shift;
  bit gain_due;
  longint unsigned gain_at;
  bit [7:0] next_gain;

  // Front-end unit page, active copies
  bit [31:0] unit_regs[4];  // BLANK_CTRL, NOTCH0_CTRL, NOTCH1_CTRL, HIST_CTRL
  bit unit_due;
  longint unsigned unit_at;
  bit [31:0] next_unit_regs[4];

  // Blanking
  int hold_count;
  int blank_age = FE_HB_WINDOW;

  // Notch
  ml_fe_notch_model notch[2];

  // Histograms
  int hist_counts[2][16];
  int hist_snapshot[2][16];
  int hist_position;
  int hist_windows;
  bit hist_event;

  // CIC
  int cic_position;
  int cic_sum[2];
  bit cic_gap;
  bit cic_all_blank;
  longint unsigned cic_index;
  bit acq_formed;
  bit [7:0] acq_sample;
  longint unsigned acq_index;

  function new();
    foreach (notch[section]) notch[section] = new();
    foreach (unit_regs[k]) unit_regs[k] = '0;
    cic_all_blank = 1'b1;
  endfunction

  function void set_unit_at(longint unsigned input_index, bit [31:0] regs[4]);
    unit_due = 1'b1;
    unit_at = input_index;
    next_unit_regs = regs;
  endfunction

  function void apply_unit(bit [31:0] regs[4]);
    bit [4:0] old_hist = {unit_regs[3][11:8], unit_regs[3][0]};
    bit [4:0] new_hist = {regs[3][11:8], regs[3][0]};
    unit_regs = regs;
    // A section enabled by this commit starts from the start value committed with it, and
    // one that stays enabled runs on from its own state.
    for (int section = 0; section < 2; section++) begin
      if (!notch[section].enable) notch[section].hold(regs[1+section][25:16]);
      notch[section].enable = regs[1+section][0];
      notch[section].rate = regs[1+section][7:4];
      notch[section].start = regs[1+section][25:16];
    end
    if (old_hist != new_hist) begin
      foreach (hist_counts[part, level]) hist_counts[part][level] = 0;
      hist_position = 0;
    end
  endfunction

  static function int magnitude(bit [3:0] code);
    int level = 2 * int'(signed'(code)) + 1;
    return level < 0 ? -level : level;
  endfunction

  function void count_levels(bit gap, bit [7:0] sample);
    int length;
    hist_event = 1'b0;
    if (gap || !unit_regs[3][0]) return;
    length = int'(unit_regs[3][11:8]);
    if (length > FE_HIST_LENGTH_MAX) length = FE_HIST_LENGTH_MAX;
    hist_counts[0][sample[7:4]]++;
    hist_counts[1][sample[3:0]]++;
    hist_position++;
    if (hist_position == (1 << (FE_HIST_WINDOW_MIN_BITS + length))) begin
      hist_snapshot = hist_counts;
      foreach (hist_counts[part, level]) hist_counts[part][level] = 0;
      hist_position = 0;
      hist_windows = (hist_windows + 1) % (1 << FE_HIST_STATUS_BITS);
      hist_event = 1'b1;
    end
  endfunction

  function void decimate(bit [7:0] track);
    acq_formed = 1'b0;
    if (track == 8'h81) cic_gap = 1'b1;
    if (track != 8'h80) cic_all_blank = 1'b0;
    if (track[7:4] != 4'h8) begin
      cic_sum[0] += int'(signed'(track[7:4]));
      cic_sum[1] += int'(signed'(track[3:0]));
    end
    cic_position++;
    if (cic_position < FE_CIC_RATIO) return;
    acq_formed = 1'b1;
    acq_index  = cic_index;
    if (cic_gap) begin
      acq_sample = 8'h81;
    end else if (cic_all_blank) begin
      acq_sample = 8'h80;
    end else begin
      for (int part = 0; part < 2; part++) begin
        int v = (5 * cic_sum[part] + FE_CIC_ROUND) >>> FE_CIC_SHIFT;
        if (v > ML_TRACK_LEVEL_MAX) v = ML_TRACK_LEVEL_MAX;
        if (v < -ML_TRACK_LEVEL_MAX) v = -ML_TRACK_LEVEL_MAX;
        acq_sample[4*(1-part)+:4] = 4'(v);
      end
    end
    cic_index++;
    cic_position = 0;
    cic_sum = '{0, 0};
    cic_gap = 1'b0;
    cic_all_blank = 1'b1;
  endfunction

  static function int wrap24(int value);
    return int'(signed'(value[23:0]));
  endfunction

  function void set_dc_at(longint unsigned input_index, bit enable, bit [3:0] shift);
    dc_due = 1'b1;
    dc_at = input_index;
    next_dc_enable = enable;
    next_dc_shift = shift;
  endfunction

  function void set_gain_at(longint unsigned track_index, bit [7:0] value);
    gain_due  = 1'b1;
    gain_at   = track_index;
    next_gain = value;
  endfunction

  // Input sample n, returns 1 with the tracking sample after an odd n
  function bit push(longint unsigned n, bit gap, bit [7:0] sample, output bit [7:0] track);
    int x;
    longint z;
    longint v;
    bit [3:0] code[2];

    bit pulse;
    bit blanked;
    int y_pair[2];

    if (dc_due && n >= dc_at) begin
      dc_enable = next_dc_enable;
      dc_shift = next_dc_shift;
      dc_due = 1'b0;
    end
    if (unit_due && n >= unit_at) begin
      apply_unit(next_unit_regs);
      unit_due = 1'b0;
    end

    // Blanking on the raw codes
    pulse = unit_regs[0][0] && !gap &&
        magnitude(sample[7:4]) + magnitude(sample[3:0]) >= int'(unit_regs[0][8:4]);
    blanked = pulse || hold_count > 0;
    if (pulse) hold_count = int'(unit_regs[0][25:16]);
    else if (hold_count > 0) hold_count--;
    blank_age = blanked ? 0 : (blank_age < FE_HB_WINDOW ? blank_age + 1 : FE_HB_WINDOW);

    count_levels(gap, sample);

    code[0] = sample[7:4];
    code[1] = sample[3:0];
    for (int part = 0; part < 2; part++) begin
      int y;
      if (gap || blanked) begin
        y = 0;
      end else begin
        x = 2 * int'(signed'(code[part])) + 1;
        if (dc_enable) begin
          y = 16 * x - (dc[part] >>> 8);
          dc[part] = wrap24(dc[part] + ((4096 * x - dc[part]) >>> dc_shift));
        end else begin
          y = 16 * x;
        end
      end
      y_pair[part] = y;
    end

    // Notch sections in order
    for (int section = 0; section < 2; section++) begin
      int y_out[2];
      notch[section].step(y_pair, gap || blanked, y_out);
      y_pair = y_out;
    end
    for (int part = 0; part < 2; part++) begin
      for (int k = Taps - 1; k > 0; k--) y_history[part][k] = y_history[part][k-1];
      y_history[part][0] = y_pair[part];
    end

    track = '0;
    acq_formed = 1'b0;
    if (n[0] == 1'b0) begin
      even_gap = gap;
      return 1'b0;
    end

    if (gain_due && (n >> 1) >= gain_at) begin
      gain = next_gain;
      gain_due = 1'b0;
    end
    if (gap || even_gap) begin
      track = 8'h81;
      decimate(track);
      return 1'b1;
    end
    if (blank_age < FE_HB_WINDOW) begin
      track = 8'h80;
      decimate(track);
      return 1'b1;
    end
    for (int part = 0; part < 2; part++) begin
      z = 0;
      for (int k = 0; k < Taps; k++) z += longint'(h[k]) * longint'(y_history[part][k]);
      v = (z * longint'(gain) + (longint'(1) << 18)) >>> 19;
      if (v > longint'(ML_TRACK_LEVEL_MAX)) v = longint'(ML_TRACK_LEVEL_MAX);
      if (v < -longint'(ML_TRACK_LEVEL_MAX)) v = -longint'(ML_TRACK_LEVEL_MAX);
      track[4*(1-part)+:4] = 4'(v);
    end
    decimate(track);
    return 1'b1;
  endfunction
endclass

class ml_fe_model;
  ml_fe_band_model bands[ML_BANDS];
  longint unsigned input_index;
  bit [7:0] block_samples[ML_BANDS][ML_BLOCK_SAMPLES];

  function new();
    for (int b = 0; b < ML_BANDS; b++) bands[b] = new();
  endfunction

  // Front-end unit page settings committed at block boundary B
  function void commit_unit_at_block(longint unsigned boundary, int band, bit [31:0] regs[4]);
    bands[band].set_unit_at(boundary * 1024, regs);
  endfunction

  // Settings committed at block boundary B
  function void commit_at_block(longint unsigned boundary, int band, bit dc_enable,
                                bit [3:0] dc_shift, bit [7:0] gain);
    bands[band].set_dc_at(boundary * 1024, dc_enable, dc_shift);
    bands[band].set_gain_at(boundary * ML_BLOCK_SAMPLES, gain);
  endfunction

  // One input slot for all bands, data as on fe_input_data. Returns 1 when
  // it completes a block, whose number is given and whose samples are in
  // block_samples.
  function bit push_slot(bit gap, bit [23:0] data, output bit [7:0] track[ML_BANDS],
                         output longint unsigned block);
    bit formed = 1'b0;
    longint unsigned m = input_index >> 1;
    int position = int'(m[ML_BLOCK_SAMPLE_BITS-1:0]);
    for (int b = 0; b < ML_BANDS; b++) begin
      formed = bands[b].push(input_index, gap, data[8*b+:8], track[b]);
      if (formed) block_samples[b][position] = track[b];
    end
    input_index++;
    block = m >> ML_BLOCK_SAMPLE_BITS;
    return formed && (position == ML_BLOCK_SAMPLES - 1);
  endfunction
endclass
