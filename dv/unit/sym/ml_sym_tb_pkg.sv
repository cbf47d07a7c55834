// Symbol path model and stimulus helpers for the unit testbench.
package ml_sym_tb_pkg;

  `include "ml_sizes.vh"
  `include "ml_record.vh"
  `include "ml_sym.vh"

  `include "ml_sym_model.svh"

  // Convolutional encoder written from the code definition, independent of the model.
  class ml_sym_encoder;
    bit [6:0] g1;
    bit [6:0] g2;
    bit [5:0] state;

    function new(bit [6:0] first, bit [6:0] second);
      g1 = first;
      g2 = second;
      state = '0;
    endfunction

    function void encode(bit u, output bit c1, output bit c2);
      bit [6:0] r = {u, state};
      c1 = ^(r & g1);
      c2 = ^(r & g2);
      state = r[6:1];
    endfunction
  endclass

  // Confirmation of decoded bits, kept by epochs and independent of the model. A
  // decoder bit leaves with the step 31 after its own, so bit i of a record with epoch E
  // leaves at the value E + 2v(i + 32) - 1 (v values a symbol). It is confirmed when the
  // channel's last message record of the same generation ends at or after that value.
  class ml_sym_confirm;
    bit known[ML_BANDS][ML_CHANNELS];
    bit [3:0] generation[ML_BANDS][ML_CHANNELS];
    bit [15:0] window_end[ML_BANDS][ML_CHANNELS];

    function void clear();
      foreach (known[b, c]) known[b][c] = 1'b0;
    endfunction

    function new();
      clear();
    endfunction

    function void message(bit [ML_RECORD_BITS-1:0] r);
      int band = r[REC_BAND_LSB+:2];
      int channel = r[REC_CHANNEL_LSB+:5];
      known[band][channel] = 1'b1;
      generation[band][channel] = r[REC_GENERATION_LSB+:4];
      window_end[band][channel] = r[DETECTION_EPOCH_LSB+:16];
    endfunction

    function int unconfirmed(bit [ML_RECORD_BITS-1:0] r, int values_per_symbol);
      int band = r[REC_BAND_LSB+:2];
      int channel = r[REC_CHANNEL_LSB+:5];
      int count = 0;
      if (r[DECODED_SOURCE_LSB+:2] != SYM_SOURCE_VITERBI) return 0;
      for (int i = 0; i < SYM_RECORD_BITS; i++) begin
        bit [15:0] leaves = r[DECODED_EPOCH_LSB+:16] + 16'(2 * values_per_symbol * (i + 32) - 1);
        if (!known[band][channel] || generation[band][channel] != r[REC_GENERATION_LSB+:4] ||
            $signed(
                leaves - window_end[band][channel]
            ) > 0)
          count++;
      end
      return count;
    endfunction

    // A window passes on low growth and a magnitude of at least the level a step.
    static function bit passed(bit [ML_RECORD_BITS-1:0] r, bit [31:0] detect);
      longint growth = r[DETECTION_FIRST_LSB+:32];
      longint magnitude = r[DETECTION_SECOND_LSB+:32];
      int coded_shift = detect[DETECT_CODED_SHIFT_LSB+:DETECT_SHIFT_BITS];
      return (growth << coded_shift) < magnitude && magnitude >= message_limit(detect);
    endfunction

    static function int message_limit(bit [31:0] detect);
      int steps = detect[DETECT_MESSAGE_STEPS_LSB+:DETECT_WINDOW_BITS];
      int level = detect[DETECT_MESSAGE_LEVEL_LSB+:DETECT_LEVEL_BITS];
      return level * (steps == 0 ? 256 : steps);
    endfunction
  endclass

  // L1C soft symbols, written from the specification apart from the model. A
  // placed value v gives sign(v) x min(|v| >> shift, 127), a missing epoch a zero,
  // and eight symbols make one record.
  class ml_l1c_reference;
    bit [3:0] generation[ML_BANDS][ML_CHANNELS];
    bit [2:0] mode[ML_BANDS][ML_CHANNELS];
    bit short_dumps[ML_BANDS][ML_CHANNELS];
    int shift[ML_BANDS][ML_CHANNELS];
    bit started[ML_BANDS][ML_CHANNELS];
    bit [3:0] state_generation[ML_BANDS][ML_CHANNELS];
    bit [2:0] state_mode[ML_BANDS][ML_CHANNELS];
    bit state_short[ML_BANDS][ML_CHANNELS];
    bit [15:0] expected_epoch[ML_BANDS][ML_CHANNELS];
    int symbols[ML_BANDS][ML_CHANNELS][$];
    bit [15:0] record_epoch[ML_BANDS][ML_CHANNELS];
    bit [ML_RECORD_BITS-1:0] records[$];
    int count[SYM_COUNTERS];
    int stale_events;

    function void reset();
      foreach (generation[b, c]) begin
        generation[b][c] = '0;
        mode[b][c] = SYM_MODE_OFF;
        short_dumps[b][c] = 1'b0;
        shift[b][c] = 0;
        started[b][c] = 1'b0;
        symbols[b][c].delete();
      end
      records.delete();
      foreach (count[k]) count[k] = 0;
      stale_events = 0;
    endfunction

    function new();
      reset();
    endfunction

    function void event_in(int band, int channel, bit [3:0] value);
      if (channel < ML_CHANNELS) generation[band][channel] = value;
    endfunction

    function void configure(int band, int channel, bit [31:0] value);
      mode[band][channel] = value[2:0];
      short_dumps[band][channel] = value[3];
      shift[band][channel] = int'(value[7:4]);
    endfunction

    static function int soft_symbol(int value, int shift_bits);
      int magnitude = (value < 0 ? -value : value) >> shift_bits;
      if (magnitude > 127) magnitude = 127;
      return value < 0 ? -magnitude : magnitude;
    endfunction

    function void reset_state(int band, int channel, bit [3:0] value_generation);
      started[band][channel] = 1'b0;
      state_generation[band][channel] = value_generation;
      state_mode[band][channel] = mode[band][channel];
      state_short[band][channel] = short_dumps[band][channel];
      symbols[band][channel].delete();
    endfunction

    function void place(int band, int channel, int value, bit [15:0] epoch, bit zero);
      if (symbols[band][channel].size() == 0) record_epoch[band][channel] = epoch;
      symbols[band][channel].push_back(zero ? 0 : soft_symbol(value, shift[band][channel]));
      count[zero?SYM_COUNT_ERASED : SYM_COUNT_ACCEPTED]++;
      started[band][channel] = 1'b1;
      expected_epoch[band][channel] = epoch + 16'd1;
      if (symbols[band][channel].size() == SYM_SOFT_SYMBOLS) begin
        bit [ML_RECORD_BITS-1:0] r = '0;
        r[3:0]   = REC_DECODED;
        r[5:4]   = 2'(band);
        r[10:6]  = 5'(channel);
        r[14:11] = state_generation[band][channel];
        r[31:16] = record_epoch[band][channel];
        r[40:32] = 9'd8;
        r[42:41] = 2'd3;
        foreach (symbols[band][channel][i]) r[64+8*i+:8] = 8'(symbols[band][channel][i]);
        records.push_back(r);
        count[SYM_COUNT_RECORDS]++;
        symbols[band][channel].delete();
      end
    endfunction

    // A value as the symbol path takes it. Only L1C channels and channels that are
    // off may receive values here.
    function void soft_in(bit [SOFT_BITS-1:0] word);
      int value = int'($signed(word[SOFT_VALUE_LSB+:16]));
      bit [15:0] epoch = word[SOFT_EPOCH_LSB+:16];
      bit [3:0] value_generation = word[SOFT_GENERATION_LSB+:4];
      int channel = int'(word[SOFT_CHANNEL_LSB+:5]);
      int band = int'(word[SOFT_BAND_LSB+:2]);
      bit [1:0] kind = word[SOFT_KIND_LSB+:2];
      bit [15:0] distance;
      if (band == 3 || channel >= ML_CHANNELS) begin
        count[SYM_COUNT_IGNORED]++;
        return;
      end
      if (value_generation != generation[band][channel]) begin
        count[SYM_COUNT_STALE]++;
        stale_events++;
        return;
      end
      if (mode[band][channel] == SYM_MODE_OFF || kind != SOFT_KIND_PROMPT) begin
        count[SYM_COUNT_IGNORED]++;
        return;
      end
      if (mode[band][channel] != SYM_MODE_L1C) $fatal(1, "L1C reference given another mode");
      if (!started[band][channel] || state_generation[band][channel] != value_generation ||
          state_mode[band][channel] != mode[band][channel] ||
          state_short[band][channel] != short_dumps[band][channel]) begin
        if (started[band][channel] && state_generation[band][channel] != value_generation) begin
          count[SYM_COUNT_STALE]++;
          stale_events++;
        end
        reset_state(band, channel, value_generation);
        place(band, channel, value, epoch, 1'b0);
        return;
      end
      distance = epoch - expected_epoch[band][channel];
      if (distance >= 16'd32768) begin
        count[SYM_COUNT_LATE]++;
      end else if (distance > 16'(SYM_GAP_MAX)) begin
        count[SYM_COUNT_RESYNCS]++;
        reset_state(band, channel, value_generation);
        place(band, channel, value, epoch, 1'b0);
      end else begin
        for (int k = 0; k < int'(distance); k++)
        place(band, channel, 0, expected_epoch[band][channel], 1'b1);
        place(band, channel, value, epoch, 1'b0);
      end
    endfunction

    // SYM_STATUS of a channel: started only, in L1C mode
    function bit [7:0] status(int band, int channel);
      if (!started[band][channel] || state_generation[band][channel] != generation[band][channel])
        return 8'd0;
      return 8'd1;
    endfunction
  endclass

  // Gaussian noise from twelve uniform draws.
  function automatic int gauss(int sigma);
    int total = 0;
    for (int k = 0; k < 12; k++) total += int'($urandom_range(0, 4095));
    return ((total - 6 * 4096) * sigma) / 4096;
  endfunction

  function automatic int clip16(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function automatic bit [SOFT_BITS-1:0] soft_word(
      int value, bit [15:0] epoch, bit [3:0] generation, int band, int channel, bit [1:0] kind);
    bit [SOFT_BITS-1:0] word = '0;
    word[SOFT_VALUE_LSB+:16] = 16'(value);
    word[SOFT_EPOCH_LSB+:16] = epoch;
    word[SOFT_GENERATION_LSB+:4] = generation;
    word[SOFT_CHANNEL_LSB+:5] = 5'(channel);
    word[SOFT_BAND_LSB+:2] = 2'(band);
    word[SOFT_KIND_LSB+:2] = kind;
    return word;
  endfunction

endpackage
