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
