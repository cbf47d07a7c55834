// Work-word arithmetic of the symbol sequencer: checks, placement, statistics and records.
module ml_sym_calc (
    job_soft,
    job_lookup_generation,
    job_config,
    w0,
    w1,
    w2,
    w3,
    job_gap,
    set_threshold,
    set_secondary,
    set_coded_shift,
    set_message_limit,
    sym_value,
    sym_sign,
    sym_magnitude,
    soft_magnitude,
    step_first,
    append_bit,
    append_decoded,
    append_span,
    place_epoch,
    record_message,
    record_power,
    record_source,
    channel_invalid,
    value_stale,
    value_ignored,
    mode_detect,
    state_fresh,
    state_stale,
    epoch_gap,
    distance_late,
    distance_far,
    w0_reset,
    place_zero,
    place_w0,
    place_w2,
    place_w3,
    place_append,
    place_symbol,
    place_sync,
    place_append_bit,
    place_append_span,
    place_sym_value,
    quant_magnitude,
    quant_soft,
    mode_l1c,
    values_ten,
    uncoded,
    growth_next,
    magnitude_next,
    window_next,
    window_pass,
    message_after,
    pair_after,
    l2_after,
    append_epoch,
    buffer_next,
    soft_buffer_next,
    unconfirmed_next,
    record_payload,
    status_data
);

  `include "ml_sizes.vh"
  `include "ml_record.vh"
  `include "ml_sym.vh"

  input wire [SOFT_BITS-1:0] job_soft;
  input wire [ML_GENERATION_BITS-1:0] job_lookup_generation;
  input wire [CONFIG_BITS-1:0] job_config;
  input wire [SYM_WORD_BITS-1:0] w0;
  input wire [SYM_WORD_BITS-1:0] w1;
  input wire [SYM_WORD_BITS-1:0] w2;
  input wire [SYM_WORD_BITS-1:0] w3;
  input wire [GAP_BITS-1:0] job_gap;
  input wire [SYNC_THRESHOLD_BITS-1:0] set_threshold;
  input wire [SYM_SECONDARY_CHIPS-1:0] set_secondary;
  input wire [DETECT_SHIFT_BITS-1:0] set_coded_shift;
  input wire [SYM_STAT_BITS-1:0] set_message_limit;
  input wire [SYM_SUM_BITS-1:0] sym_value;
  input wire sym_sign;
  input wire [SYM_MAGNITUDE_BITS-1:0] sym_magnitude;
  input wire [SYM_SOFT_MAGNITUDE_BITS-1:0] soft_magnitude;
  input wire step_first;
  input wire append_bit;
  input wire append_decoded;
  input wire [SPAN_BITS-1:0] append_span;
  input wire [ML_EPOCH_BITS-1:0] place_epoch;
  input wire record_message;
  input wire record_power;
  input wire [SYM_SOURCE_BITS-1:0] record_source;
  output wire channel_invalid;
  output wire value_stale;
  output wire value_ignored;
  output wire mode_detect;
  output wire state_fresh;
  output wire state_stale;
  output wire [GAP_BITS-1:0] epoch_gap;
  output wire distance_late;
  output wire distance_far;
  output wire [SYM_WORD_BITS-1:0] w0_reset;
  output wire place_zero;
  output reg [SYM_WORD_BITS-1:0] place_w0;
  output reg [SYM_WORD_BITS-1:0] place_w2;
  output reg [SYM_WORD_BITS-1:0] place_w3;
  output reg place_append;
  output reg place_symbol;
  output reg place_sync;
  output reg place_append_bit;
  output reg [SPAN_BITS-1:0] place_append_span;
  output reg [SYM_SUM_BITS-1:0] place_sym_value;
  output wire [SYM_MAGNITUDE_BITS-1:0] quant_magnitude;
  output wire [SYM_SOFT_MAGNITUDE_BITS-1:0] quant_soft;
  output wire mode_l1c;
  output wire values_ten;
  output wire uncoded;
  output wire [SYM_STAT_BITS-1:0] growth_next;
  output wire [SYM_STAT_BITS-1:0] magnitude_next;
  output wire [DETECT_WINDOW_BITS-1:0] window_next;
  output wire window_pass;
  output wire [STATUS_MESSAGE_BITS-1:0] message_after;
  output wire pair_after;
  output wire [STATUS_L2_BITS-1:0] l2_after;
  output wire [ML_EPOCH_BITS-1:0] append_epoch;
  output wire [SYM_RECORD_BITS-1:0] buffer_next;
  output wire [SYM_WORD_BITS-1:0] soft_buffer_next;
  output wire [SYM_UNCONFIRMED_BITS-1:0] unconfirmed_next;
  output reg [ML_BEAT_BITS-1:0] record_payload;
  output wire [STATUS_BITS+ML_GENERATION_BITS-1:0] status_data;

  localparam integer BIN_ALL_BITS = HISTOGRAM_WORD_BINS * SYM_BIN_BITS;
  localparam [ML_CHANNEL_BITS-1:0] CHANNEL_LIMIT = ML_CHANNELS[ML_CHANNEL_BITS-1:0];
  localparam [ML_EPOCH_BITS-1:0] GAP_LIMIT = SYM_GAP_MAX[ML_EPOCH_BITS-1:0];
  localparam [SYM_BIN_BITS-1:0] BIN_FULL = SYM_BIN_MAX[SYM_BIN_BITS-1:0];
  localparam [W0_PHASE_BITS-1:0] BIT_PHASE_LAST = SYM_BIT_VALUES[W0_PHASE_BITS-1:0] - 1'b1;
  localparam [W0_PHASE_BITS-1:0] L5_PHASE_LAST = SYM_L5_VALUES[W0_PHASE_BITS-1:0] - 1'b1;
  localparam [W0_LENGTH_BITS-1:0] HISTORY_FULL = SYM_SECONDARY_CHIPS[W0_LENGTH_BITS-1:0];
  localparam [W0_MATCH_BITS-1:0] MATCH_CONFIRM = SYM_SECONDARY_CONFIRM[W0_MATCH_BITS-1:0];

  // FIELDS
  wire [SYM_VALUE_BITS-1:0] soft_value = job_soft[SOFT_VALUE_LSB+:SYM_VALUE_BITS];
  wire [ML_EPOCH_BITS-1:0] soft_epoch = job_soft[SOFT_EPOCH_LSB+:ML_EPOCH_BITS];
  wire [ML_GENERATION_BITS-1:0] soft_generation = job_soft[SOFT_GENERATION_LSB+:ML_GENERATION_BITS];
  wire [ML_CHANNEL_BITS-1:0] soft_channel = job_soft[SOFT_CHANNEL_LSB+:ML_CHANNEL_BITS];
  wire [ML_BAND_BITS-1:0] soft_band = job_soft[SOFT_BAND_LSB+:ML_BAND_BITS];
  wire [SYM_KIND_BITS-1:0] soft_kind = job_soft[SOFT_KIND_LSB+:SYM_KIND_BITS];

  wire [SYM_MODE_BITS-1:0] cfg_mode = job_config[CONFIG_MODE_LSB+:SYM_MODE_BITS];
  wire cfg_short = job_config[CONFIG_SHORT_BIT];
  wire [SYM_SHIFT_BITS-1:0] cfg_shift = job_config[CONFIG_SHIFT_LSB+:SYM_SHIFT_BITS];

  wire [ML_GENERATION_BITS-1:0] w0_generation = w0[W0_GENERATION_LSB+:ML_GENERATION_BITS];
  wire [SYM_MODE_BITS-1:0] w0_mode = w0[W0_MODE_LSB+:SYM_MODE_BITS];
  wire w0_short = w0[W0_SHORT_BIT];
  wire w0_started = w0[W0_STARTED_BIT];
  wire [ML_EPOCH_BITS-1:0] w0_epoch = w0[W0_EPOCH_LSB+:ML_EPOCH_BITS];
  wire [W0_PHASE_BITS-1:0] w0_phase = w0[W0_PHASE_LSB+:W0_PHASE_BITS];
  wire w0_sync = w0[W0_SYNC_BIT];
  wire [SYM_SECONDARY_CHIPS-1:0] w0_history = w0[W0_HISTORY_LSB+:SYM_SECONDARY_CHIPS];
  wire w0_previous_sign = w0[W0_HISTORY_LSB];
  wire w0_previous_valid = w0[W0_PREVIOUS_VALID_BIT];
  wire [W0_MATCH_BITS-1:0] w0_match = w0[W0_MATCH_LSB+:W0_MATCH_BITS];
  wire [SYM_SUM_BITS-1:0] w0_sum = w0[W0_SUM_LSB+:SYM_SUM_BITS];
  wire [W0_LENGTH_BITS-1:0] w0_length = w0[W0_SUM_LSB+:W0_LENGTH_BITS];

  wire [SYM_RECORD_BITS-1:0] w1_buffer = w1[W1_BUFFER_LSB+:SYM_RECORD_BITS];
  wire [W1_COUNT_BITS-1:0] w1_count = w1[W1_COUNT_LSB+:W1_COUNT_BITS];
  wire [ML_EPOCH_BITS-1:0] w1_epoch = w1[W1_EPOCH_LSB+:ML_EPOCH_BITS];
  wire [SYM_MAGNITUDE_BITS-1:0] w1_held_magnitude = w1[W1_HELD_MAGNITUDE_LSB+:SYM_MAGNITUDE_BITS];

  wire [VIT_METRIC_BITS-1:0] w2_norm = w2[W2_NORM_LSB+:VIT_METRIC_BITS];
  wire [DETECT_WINDOW_BITS-1:0] w2_window = w2[W2_WINDOW_LSB+:DETECT_WINDOW_BITS];
  wire [SYM_STAT_BITS-1:0] w2_growth = w2[W2_GROWTH_LSB+:SYM_STAT_BITS];
  wire [SYM_STAT_BITS-1:0] w2_magnitude = w2[W2_MAGNITUDE_LSB+:SYM_STAT_BITS];
  wire [STATUS_MESSAGE_BITS-1:0] w2_message = w2[W2_MESSAGE_LSB+:STATUS_MESSAGE_BITS];
  wire w2_fail = w2[W2_FAIL_BIT];
  wire w2_pair = w2[W2_PAIR_BIT];
  wire [SYM_UNCONFIRMED_BITS-1:0] w2_unconfirmed = w2[W2_UNCONFIRMED_LSB+:SYM_UNCONFIRMED_BITS];

  wire [SYM_POWER_BITS-1:0] w3_data = w3[W3_DATA_LSB+:SYM_POWER_BITS];
  wire [SYM_POWER_BITS-1:0] w3_pilot = w3[W3_PILOT_LSB+:SYM_POWER_BITS];
  wire [STATUS_L2_BITS-1:0] w3_result = w3[W3_RESULT_LSB+:STATUS_L2_BITS];

  // STATUS
  // Words 2 and 3 hold the C/A histogram, so their fields count only in their own modes.
  // Word 2 holds the soft symbols in L1C mode.
  wire status_decoder = w0_mode == SYM_MODE_CM || w0_mode == SYM_MODE_L5;
  wire status_detect = w0_mode == SYM_MODE_DETECT;
  assign status_data = {
    w0_generation,
    status_decoder && w2_fail,
    status_decoder && w2_pair,
    status_decoder ? w2_message : SYM_MESSAGE_UNKNOWN,
    status_detect ? w3_result : SYM_L2_NONE,
    w0_sync,
    w0_started
  };

  // PREPARATION
  assign channel_invalid = soft_band == 2'd3 || soft_channel >= CHANNEL_LIMIT;
  assign value_stale = soft_generation != job_lookup_generation;
  assign mode_detect = cfg_mode == SYM_MODE_DETECT;
  wire kind_used = mode_detect ?
      soft_kind == SOFT_KIND_DATA_POWER || soft_kind == SOFT_KIND_PILOT_POWER :
      soft_kind == SOFT_KIND_PROMPT;
  assign value_ignored = cfg_mode == SYM_MODE_OFF || !kind_used;
  assign state_fresh = !w0_started || w0_generation != soft_generation || w0_mode != cfg_mode ||
      w0_short != cfg_short;
  assign state_stale = w0_started && w0_generation != soft_generation;
  wire [ML_EPOCH_BITS-1:0] epoch_distance = soft_epoch - w0_epoch;
  assign distance_late = epoch_distance[15];
  assign distance_far = !distance_late && epoch_distance > GAP_LIMIT;
  assign w0_reset = {
    {(SYM_WORD_BITS - W0_STARTED_BIT) {1'b0}}, cfg_short, cfg_mode, soft_generation
  };

  // PLACEMENT
  assign place_zero = job_gap != {GAP_BITS{1'b0}};
  wire [SYM_VALUE_BITS-1:0] place_value = place_zero ? 16'd0 : soft_value;
  wire [SYM_SUM_BITS-1:0] place_wide = {{(SYM_SUM_BITS - 16) {place_value[15]}}, place_value};
  wire place_sign = place_value[15];
  wire [SYNC_THRESHOLD_BITS-1:0] threshold = set_threshold == 6'd0 ? 6'd1 : set_threshold;

  // C/A histogram bin of the current phase
  wire [2*BIN_ALL_BITS-1:0] histogram = {w3[BIN_ALL_BITS-1:0], w2[BIN_ALL_BITS-1:0]};
  wire [SYM_BIN_BITS-1:0] bin_old = histogram[SYM_BIN_BITS*w0_phase+:SYM_BIN_BITS];
  wire [SYM_BIN_BITS-1:0] bin_new = bin_old == BIN_FULL ? bin_old : bin_old + 1'b1;
  wire sign_change = w0_previous_valid && place_sign != w0_previous_sign;
  wire bit_sync_found = !w0_sync && !place_zero && sign_change && bin_new >= threshold;
  reg [2*BIN_ALL_BITS-1:0] histogram_next;

  always @(*) begin
    histogram_next = histogram;
    histogram_next[SYM_BIN_BITS*w0_phase+:SYM_BIN_BITS] = bin_new;
  end

  // C/A bit and L5 symbol sums
  wire [W0_PHASE_BITS-1:0] phase_last = w0_mode == SYM_MODE_CA ? BIT_PHASE_LAST : L5_PHASE_LAST;
  wire [W0_PHASE_BITS-1:0] phase_next = w0_phase == phase_last ? 5'd0 : w0_phase + 1'b1;
  wire chip = set_secondary[w0_phase[3:0]];
  wire [SYM_SUM_BITS-1:0] term = w0_mode == SYM_MODE_L5 && chip ? -place_wide : place_wide;
  wire [SYM_SUM_BITS-1:0] sum_next = w0_phase == 5'd0 ? term : w0_sum + term;

  // L5 secondary code match
  wire [SYM_SECONDARY_CHIPS-1:0] history_next = {w0_history[8:0], place_sign};
  wire [W0_LENGTH_BITS-1:0] length_next = w0_length >= HISTORY_FULL ? HISTORY_FULL : w0_length + 1'b1;
  reg [SYM_SECONDARY_CHIPS-1:0] secondary_reversed;
  integer chip_index;

  always @(*) begin
    for (chip_index = 0; chip_index < SYM_SECONDARY_CHIPS; chip_index = chip_index + 1) begin
      secondary_reversed[SYM_SECONDARY_CHIPS-1-chip_index] = set_secondary[chip_index];
    end
  end

  wire secondary_matched = !place_zero && length_next == HISTORY_FULL &&
      (history_next == secondary_reversed || history_next == ~secondary_reversed);
  wire match_tenth = w0_match != 2'd0 && w0_phase == L5_PHASE_LAST;
  wire [W0_MATCH_BITS-1:0] match_next = match_tenth ? w0_match + 1'b1 : 2'd1;

  // SYMBOL
  wire [SYM_SUM_BITS-1:0] sym_shifted = sym_value >> cfg_shift;
  assign values_ten = w0_mode == SYM_MODE_L5 && w0_short;
  assign uncoded = w2_message == SYM_MESSAGE_UNCODED;

  assign quant_magnitude = |sym_shifted[SYM_SUM_BITS-1:SYM_MAGNITUDE_BITS] ?
      SYM_MAGNITUDE_MAX[SYM_MAGNITUDE_BITS-1:0] : sym_shifted[SYM_MAGNITUDE_BITS-1:0];

  // L1C SOFT SYMBOL
  // Sign and magnitude are registered apart, and the negation is made as the
  // symbol enters the buffer, so no stage holds both the shift and the add.
  localparam [SYM_SOFT_MAGNITUDE_BITS-1:0] SOFT_FULL = SYM_SOFT_MAX[SYM_SOFT_MAGNITUDE_BITS-1:0];

  assign mode_l1c = w0_mode == SYM_MODE_L1C;
  assign quant_soft = |sym_shifted[SYM_SUM_BITS-1:SYM_SOFT_MAGNITUDE_BITS] ?
      SOFT_FULL : sym_shifted[SYM_SOFT_MAGNITUDE_BITS-1:0];

  wire [SYM_SOFT_BITS-1:0] soft_positive = {1'b0, soft_magnitude};
  wire [SYM_SOFT_BITS-1:0] soft_symbol = sym_sign ? -soft_positive : soft_positive;
  wire [SYM_WORD_BITS-1:0] soft_word = {{(SYM_WORD_BITS - SYM_SOFT_BITS) {1'b0}}, soft_symbol};
  wire [2:0] soft_slot = w1_count[2:0];

  // The first symbol of a record clears the rest of the buffer.
  assign soft_buffer_next = (w1_count == {W1_COUNT_BITS{1'b0}} ? {SYM_WORD_BITS{1'b0}} : w2) |
      (soft_word << {soft_slot, 3'b000});

  // DECODER STATISTICS
  wire [VIT_METRIC_BITS-1:0] norm_used = step_first ? 8'd0 : w2_norm;
  assign growth_next = w2_growth + {4'd0, norm_used};
  assign magnitude_next = w2_magnitude +
      {{(SYM_STAT_BITS - 4) {1'b0}}, {1'b0, w1_held_magnitude} + {1'b0, sym_magnitude}};
  assign window_next = w2_window + 1'b1;

  // MESSAGE WINDOW
  wire [SYM_STAT_BITS+6:0] growth_scaled = {7'd0, w2_growth} << set_coded_shift;
  assign window_pass = growth_scaled < {7'd0, w2_magnitude} &&
      w2_magnitude >= set_message_limit;
  assign message_after = window_pass ? SYM_MESSAGE_CODED :
      w2_fail ? SYM_MESSAGE_UNCODED : w2_message;
  assign pair_after = window_pass ? w2_pair : !w2_pair;

  // L2 POWER DECISION
  wire [SYM_POWER_BITS:0] data_double = {w3_data, 1'b0};
  wire [SYM_POWER_BITS:0] pilot_double = {w3_pilot, 1'b0};
  assign l2_after = {1'b0, w3_pilot} > data_double ? SYM_L2_CA :
      {1'b0, w3_data} > pilot_double ? SYM_L2_L2C : SYM_L2_UNDECIDED;

  // CONFIRMATION
  assign unconfirmed_next = (w1_count == {W1_COUNT_BITS{1'b0}} ? {SYM_UNCONFIRMED_BITS{1'b0}} :
      w2_unconfirmed) + {{(SYM_UNCONFIRMED_BITS - 1) {1'b0}}, append_decoded};

  // BIT APPEND
  assign append_epoch = place_epoch + 16'd1 - {{(16 - SPAN_BITS) {1'b0}}, append_span};
  assign buffer_next = w1_buffer | ({31'd0, append_bit} << w1_count);

  // PLACEMENT OF ONE VALUE
  // The next work words and the follow-on step of a placed value, real or zero.
  always @(*) begin
    place_w0 = w0;
    place_w2 = w2;
    place_w3 = w3;
    place_w0[W0_STARTED_BIT] = 1'b1;
    place_w0[W0_EPOCH_LSB+:ML_EPOCH_BITS] = w0_epoch + 1'b1;
    place_append = 1'b0;
    place_symbol = 1'b0;
    place_sync = 1'b0;
    place_append_bit = 1'b0;
    place_append_span = {SPAN_BITS{1'b0}};
    place_sym_value = {SYM_SUM_BITS{1'b0}};
    case (w0_mode)
      SYM_MODE_CA: begin
        if (!w0_short) begin
          place_append_bit = place_sign;
          place_append_span = 10'd1;
          place_append = 1'b1;
        end else if (!w0_sync && !bit_sync_found) begin
          if (!place_zero) begin
            if (sign_change) begin
              place_w2[BIN_ALL_BITS-1:0] = histogram_next[BIN_ALL_BITS-1:0];
              place_w3[BIN_ALL_BITS-1:0] = histogram_next[2*BIN_ALL_BITS-1:BIN_ALL_BITS];
            end
            place_w0[W0_HISTORY_LSB] = place_sign;
            place_w0[W0_PREVIOUS_VALID_BIT] = 1'b1;
          end
          place_w0[W0_PHASE_LSB+:W0_PHASE_BITS] = phase_next;
        end else begin
          // The value that completes a bin starts the first bit.
          if (bit_sync_found) begin
            place_w0[W0_SYNC_BIT] = 1'b1;
            place_sync = 1'b1;
            place_w0[W0_SUM_LSB+:SYM_SUM_BITS] = place_wide;
            place_w0[W0_PHASE_LSB+:W0_PHASE_BITS] = 5'd1;
          end else begin
            place_w0[W0_SUM_LSB+:SYM_SUM_BITS] = sum_next;
            place_w0[W0_PHASE_LSB+:W0_PHASE_BITS] = phase_next;
            if (w0_phase == BIT_PHASE_LAST) begin
              place_append_bit = sum_next[SYM_SUM_BITS-1];
              place_append_span = SYM_BIT_VALUES[SPAN_BITS-1:0];
              place_append = 1'b1;
            end
          end
        end
      end
      SYM_MODE_L5: begin
        if (!w0_short) begin
          place_sym_value = place_wide;
          place_symbol = 1'b1;
        end else if (!w0_sync) begin
          if (place_zero) begin
            place_w0[W0_SUM_LSB+:W0_LENGTH_BITS] = 4'd0;
          end else begin
            place_w0[W0_HISTORY_LSB+:SYM_SECONDARY_CHIPS] = history_next;
            place_w0[W0_SUM_LSB+:W0_LENGTH_BITS] = length_next;
          end
          if (secondary_matched) begin
            place_w0[W0_MATCH_LSB+:W0_MATCH_BITS] = match_next;
            place_w0[W0_PHASE_LSB+:W0_PHASE_BITS] = 5'd0;
            if (match_next == MATCH_CONFIRM) begin
              place_w0[W0_SYNC_BIT] = 1'b1;
              place_sync = 1'b1;
            end
          end else begin
            if (match_tenth) begin
              place_w0[W0_MATCH_LSB+:W0_MATCH_BITS] = 2'd0;
            end
            place_w0[W0_PHASE_LSB+:W0_PHASE_BITS] = phase_next;
          end
        end else begin
          place_w0[W0_SUM_LSB+:SYM_SUM_BITS] = sum_next;
          place_w0[W0_PHASE_LSB+:W0_PHASE_BITS] = phase_next;
          if (w0_phase == L5_PHASE_LAST) begin
            place_sym_value = sum_next;
            place_symbol = 1'b1;
          end
        end
      end
      default: begin
        place_sym_value = place_wide;
        place_symbol = 1'b1;
      end
    endcase
  end

  // RECORD PAYLOAD
  always @(*) begin
    record_payload = {ML_BEAT_BITS{1'b0}};
    record_payload[REC_BAND_LSB+:ML_BAND_BITS] = soft_band;
    record_payload[REC_CHANNEL_LSB+:ML_CHANNEL_BITS] = soft_channel;
    record_payload[REC_GENERATION_LSB+:ML_GENERATION_BITS] = w0_generation;
    if (!record_message && !record_power) begin
      record_payload[REC_TYPE_LSB+:REC_TYPE_BITS] = REC_DECODED;
      record_payload[DECODED_EPOCH_LSB+:ML_EPOCH_BITS] = w1_epoch;
      record_payload[DECODED_SOURCE_LSB+:SYM_SOURCE_BITS] = record_source;
      if (record_source == SYM_SOURCE_SOFT) begin
        record_payload[DECODED_COUNT_LSB+:DECODED_COUNT_BITS] =
            SYM_SOFT_SYMBOLS[DECODED_COUNT_BITS-1:0];
        record_payload[DECODED_SOFT_LSB+:SYM_WORD_BITS] = w2;
      end else begin
        record_payload[DECODED_COUNT_LSB+:DECODED_COUNT_BITS] =
            SYM_RECORD_BITS[DECODED_COUNT_BITS-1:0];
        if (record_source != SYM_SOURCE_CA) begin
          record_payload[DECODED_UNCONFIRMED_LSB+:SYM_UNCONFIRMED_BITS] = w2_unconfirmed;
        end
        record_payload[DECODED_BITS_LSB+:SYM_RECORD_BITS] = w1_buffer;
      end
    end else if (record_message) begin
      record_payload[REC_TYPE_LSB+:REC_TYPE_BITS] = REC_DETECTION;
      record_payload[DETECTION_KIND_LSB+:DETECTION_KIND_BITS] = SYM_DETECTION_MESSAGE;
      record_payload[DETECTION_RESULT_LSB+:DETECTION_RESULT_BITS] = w2_message;
      record_payload[DETECTION_PAIR_BIT] = w2_pair;
      record_payload[DETECTION_PASS_BIT] = !w2_fail;
      record_payload[DETECTION_EPOCH_LSB+:ML_EPOCH_BITS] = place_epoch;
      record_payload[DETECTION_FIRST_LSB+:SYM_STAT_BITS] = w2_growth;
      record_payload[DETECTION_SECOND_LSB+:SYM_STAT_BITS] = w2_magnitude;
    end else begin
      record_payload[REC_TYPE_LSB+:REC_TYPE_BITS] = REC_DETECTION;
      record_payload[DETECTION_KIND_LSB+:DETECTION_KIND_BITS] = SYM_DETECTION_L2;
      record_payload[DETECTION_RESULT_LSB+:DETECTION_RESULT_BITS] = w3_result;
      record_payload[DETECTION_EPOCH_LSB+:ML_EPOCH_BITS] = place_epoch;
      record_payload[DETECTION_FIRST_LSB+:SYM_POWER_BITS] = w3_data;
      record_payload[DETECTION_SECOND_LSB+:SYM_POWER_BITS] = w3_pilot;
    end
  end

  assign epoch_gap = epoch_distance[GAP_BITS-1:0];

  wire unused_calc_bits = |{
    job_soft[SOFT_BITS-1:SOFT_KIND_LSB+2], w0_history[9], w1[SYM_WORD_BITS-1:W1_STEPS_LSB],
    w1[W1_HELD_SIGN_BIT:W1_SLOT_BIT]
  };

endmodule
