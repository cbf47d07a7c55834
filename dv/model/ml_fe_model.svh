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

    if (dc_due && n >= dc_at) begin
      dc_enable = next_dc_enable;
      dc_shift = next_dc_shift;
      dc_due = 1'b0;
    end

    code[0] = sample[7:4];
    code[1] = sample[3:0];
    for (int part = 0; part < 2; part++) begin
      int y;
      for (int k = Taps - 1; k > 0; k--) y_history[part][k] = y_history[part][k-1];
      if (gap) begin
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
      y_history[part][0] = y;
    end

    track = '0;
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
