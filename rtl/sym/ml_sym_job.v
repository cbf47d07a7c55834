// Soft value sequencer of the symbol path.
module ml_sym_job (
    clk,
    rst_n,
    soft_valid,
    soft_ready,
    soft_data,
    job_lookup_channel,
    job_lookup_generation,
    job_config_read,
    job_config_channel,
    job_config_data,
    job_status_write,
    job_status_channel,
    job_status_data,
    reg_g1,
    reg_g2,
    reg_sync_threshold,
    reg_secondary,
    reg_power_dumps,
    reg_message_steps,
    reg_coded_shift,
    job_count,
    vit_start,
    vit_slot,
    vit_pointer,
    vit_first,
    vit_norm,
    vit_trace,
    vit_sign1,
    vit_magnitude1,
    vit_sign2,
    vit_magnitude2,
    vit_g1,
    vit_g2,
    vit_done,
    vit_norm_next,
    vit_best,
    vit_bit,
    sym_record_valid,
    sym_record_beat,
    sym_record_data,
    sym_irq_event,
    sym_stale_event
);

  `include "ml_sizes.vh"
  `include "ml_record.vh"
  `include "ml_sym.vh"

  input wire clk;
  input wire rst_n;
  input wire soft_valid;
  output wire soft_ready;
  input wire [SOFT_BITS-1:0] soft_data;
  output wire [SYM_CHANNEL_INDEX_BITS-1:0] job_lookup_channel;
  input wire [ML_GENERATION_BITS-1:0] job_lookup_generation;
  output wire job_config_read;
  output wire [SYM_CHANNEL_INDEX_BITS-1:0] job_config_channel;
  input wire [CONFIG_BITS-1:0] job_config_data;
  output reg job_status_write;
  output wire [SYM_CHANNEL_INDEX_BITS-1:0] job_status_channel;
  output wire [STATUS_BITS+ML_GENERATION_BITS-1:0] job_status_data;
  input wire [SYM_POLY_BITS-1:0] reg_g1;
  input wire [SYM_POLY_BITS-1:0] reg_g2;
  input wire [SYNC_THRESHOLD_BITS-1:0] reg_sync_threshold;
  input wire [SYM_SECONDARY_CHIPS-1:0] reg_secondary;
  input wire [DETECT_WINDOW_BITS-1:0] reg_power_dumps;
  input wire [DETECT_WINDOW_BITS-1:0] reg_message_steps;
  input wire [DETECT_SHIFT_BITS-1:0] reg_coded_shift;
  output reg [SYM_COUNTERS-1:0] job_count;
  output reg vit_start;
  output wire [SYM_SLOT_BITS-1:0] vit_slot;
  output wire [VIT_DEPTH_BITS-1:0] vit_pointer;
  output wire vit_first;
  output wire [VIT_METRIC_BITS-1:0] vit_norm;
  output wire vit_trace;
  output wire vit_sign1;
  output wire [SYM_MAGNITUDE_BITS-1:0] vit_magnitude1;
  output wire vit_sign2;
  output wire [SYM_MAGNITUDE_BITS-1:0] vit_magnitude2;
  output wire [SYM_POLY_BITS-1:0] vit_g1;
  output wire [SYM_POLY_BITS-1:0] vit_g2;
  input wire vit_done;
  input wire [VIT_METRIC_BITS-1:0] vit_norm_next;
  input wire [VIT_STATE_BITS-1:0] vit_best;
  input wire vit_bit;
  output wire sym_record_valid;
  output wire [ML_RECORD_BEAT_BITS-1:0] sym_record_beat;
  output wire [ML_BEAT_BITS-1:0] sym_record_data;
  output reg [SYM_IRQ_BITS-1:0] sym_irq_event;
  output reg sym_stale_event;

  localparam integer STATE_RAM_DEPTH = 256;
  localparam integer STATE_ADDRESS_BITS = 8;
  localparam integer SPAN_BITS = 10;
  localparam integer GAP_BITS = 4;
  localparam integer CLEAR_BITS = SYM_CHANNEL_INDEX_BITS + 1;
  localparam integer BIN_ALL_BITS = HISTOGRAM_WORD_BINS * SYM_BIN_BITS;
  localparam [4:0] CHANNEL_LIMIT = ML_CHANNELS[4:0];
  localparam [15:0] GAP_LIMIT = SYM_GAP_MAX[15:0];
  localparam [SYM_BIN_BITS-1:0] BIN_FULL = SYM_BIN_MAX[SYM_BIN_BITS-1:0];
  localparam [4:0] BIT_PHASE_LAST = SYM_BIT_VALUES[4:0] - 1'b1;
  localparam [4:0] L5_PHASE_LAST = SYM_L5_VALUES[4:0] - 1'b1;
  localparam [3:0] HISTORY_FULL = SYM_SECONDARY_CHIPS[3:0];
  localparam [1:0] MATCH_CONFIRM = SYM_SECONDARY_CONFIRM[1:0];
  localparam [4:0] STEPS_FULL = VIT_TRACE_MOVES[4:0];
  localparam [4:0] COUNT_LAST = SYM_RECORD_BITS[4:0] - 1'b1;

  // SEQUENCER STATES
  localparam [4:0] STATE_CLEAR = 5'd0;
  localparam [4:0] STATE_IDLE = 5'd1;
  localparam [4:0] STATE_CHECK = 5'd2;
  localparam [4:0] STATE_LOAD0 = 5'd3;
  localparam [4:0] STATE_LOAD1 = 5'd4;
  localparam [4:0] STATE_PREP = 5'd5;
  localparam [4:0] STATE_PLACE = 5'd6;
  localparam [4:0] STATE_SYMBOL = 5'd7;
  localparam [4:0] STATE_QUANT = 5'd8;
  localparam [4:0] STATE_PAIR = 5'd9;
  localparam [4:0] STATE_STEP = 5'd10;
  localparam [4:0] STATE_WINDOW = 5'd11;
  localparam [4:0] STATE_APPEND = 5'd12;
  localparam [4:0] STATE_RECORD = 5'd13;
  localparam [4:0] STATE_NEXT = 5'd14;
  localparam [4:0] STATE_POWER = 5'd15;
  localparam [4:0] STATE_DECIDE = 5'd16;
  localparam [4:0] STATE_WRITE0 = 5'd17;
  localparam [4:0] STATE_WRITE1 = 5'd18;

  localparam [1:0] RECORD_DECODED = 2'd0;
  localparam [1:0] RECORD_MESSAGE = 2'd1;
  localparam [1:0] RECORD_POWER = 2'd2;

  reg [4:0] job_state;
  reg [CLEAR_BITS-1:0] job_clear_count;

  // INPUT REGISTER
  reg [SOFT_BITS-1:0] job_soft;
  wire [15:0] soft_value = job_soft[SOFT_VALUE_LSB+:16];
  wire [15:0] soft_epoch = job_soft[SOFT_EPOCH_LSB+:16];
  wire [3:0] soft_generation = job_soft[SOFT_GENERATION_LSB+:ML_GENERATION_BITS];
  wire [4:0] soft_channel = job_soft[SOFT_CHANNEL_LSB+:ML_CHANNEL_BITS];
  wire [1:0] soft_band = job_soft[SOFT_BAND_LSB+:ML_BAND_BITS];
  wire [1:0] soft_kind = job_soft[SOFT_KIND_LSB+:2];
  wire [6:0] job_channel = {soft_band, soft_channel};

  assign soft_ready = job_state == STATE_IDLE;
  assign job_lookup_channel = job_channel;

  // SETTINGS, SAMPLED AT THE CHECK
  reg [6:0] set_g1;
  reg [6:0] set_g2;
  reg [5:0] set_threshold;
  reg [9:0] set_secondary;
  reg [7:0] set_power_dumps;
  reg [7:0] set_message_steps;
  reg [2:0] set_coded_shift;

  // CHANNEL CONFIGURATION
  reg [7:0] job_config;
  wire [2:0] cfg_mode = job_config[CONFIG_MODE_LSB+:SYM_MODE_BITS];
  wire cfg_short = job_config[CONFIG_SHORT_BIT];
  wire [3:0] cfg_shift = job_config[CONFIG_SHIFT_LSB+:SYM_SHIFT_BITS];

  assign job_config_read = job_state == STATE_CHECK;
  assign job_config_channel = job_channel;

  // WORK WORDS
  reg [SYM_WORD_BITS-1:0] w0;
  reg [SYM_WORD_BITS-1:0] w1;
  reg [SYM_WORD_BITS-1:0] w2;
  reg [SYM_WORD_BITS-1:0] w3;

  wire [3:0] w0_generation = w0[W0_GENERATION_LSB+:ML_GENERATION_BITS];
  wire [2:0] w0_mode = w0[W0_MODE_LSB+:SYM_MODE_BITS];
  wire w0_short = w0[W0_SHORT_BIT];
  wire w0_started = w0[W0_STARTED_BIT];
  wire [15:0] w0_epoch = w0[W0_EPOCH_LSB+:16];
  wire [4:0] w0_phase = w0[W0_PHASE_LSB+:5];
  wire w0_sync = w0[W0_SYNC_BIT];
  wire [9:0] w0_history = w0[W0_HISTORY_LSB+:SYM_SECONDARY_CHIPS];
  wire w0_previous_sign = w0[W0_HISTORY_LSB];
  wire w0_previous_valid = w0[W0_PREVIOUS_VALID_BIT];
  wire [1:0] w0_match = w0[W0_MATCH_LSB+:2];
  wire [SYM_SUM_BITS-1:0] w0_sum = w0[W0_SUM_LSB+:SYM_SUM_BITS];
  wire [3:0] w0_length = w0[W0_SUM_LSB+:4];

  wire [31:0] w1_buffer = w1[W1_BUFFER_LSB+:SYM_RECORD_BITS];
  wire [4:0] w1_count = w1[W1_COUNT_LSB+:5];
  wire [15:0] w1_epoch = w1[W1_EPOCH_LSB+:16];
  wire w1_slot = w1[W1_SLOT_BIT];
  wire w1_held_sign = w1[W1_HELD_SIGN_BIT];
  wire [2:0] w1_held_magnitude = w1[W1_HELD_MAGNITUDE_LSB+:SYM_MAGNITUDE_BITS];
  wire [4:0] w1_steps = w1[W1_STEPS_LSB+:5];

  wire [7:0] w2_norm = w2[W2_NORM_LSB+:VIT_METRIC_BITS];
  wire [4:0] w2_pointer = w2[W2_POINTER_LSB+:VIT_DEPTH_BITS];
  wire [7:0] w2_window = w2[W2_WINDOW_LSB+:DETECT_WINDOW_BITS];
  wire [11:0] w2_growth = w2[W2_GROWTH_LSB+:SYM_STAT_BITS];
  wire [11:0] w2_magnitude = w2[W2_MAGNITUDE_LSB+:SYM_STAT_BITS];
  wire [1:0] w2_message = w2[W2_MESSAGE_LSB+:2];
  wire w2_fail = w2[W2_FAIL_BIT];
  wire w2_pair = w2[W2_PAIR_BIT];

  wire [23:0] w3_data = w3[W3_DATA_LSB+:SYM_POWER_BITS];
  wire [23:0] w3_pilot = w3[W3_PILOT_LSB+:SYM_POWER_BITS];
  wire [7:0] w3_count = w3[W3_COUNT_LSB+:DETECT_WINDOW_BITS];
  wire [1:0] w3_result = w3[W3_RESULT_LSB+:2];

  // STATE RAMS
  // RAM A holds words 0 and 1 and RAM B words 2 and 3, at {word, channel}.
  wire state_read = job_state == STATE_CHECK || job_state == STATE_LOAD0;
  wire state_write = job_state == STATE_WRITE0 || job_state == STATE_WRITE1;
  wire job_clearing = job_state == STATE_CLEAR;
  wire state_word = job_state == STATE_LOAD0 || job_state == STATE_WRITE1;
  wire [STATE_ADDRESS_BITS-1:0] state_address = job_clearing ?
      {1'b0, job_clear_count[SYM_CHANNEL_INDEX_BITS-1:0]} : {state_word, job_channel};
  wire [SYM_WORD_BITS-1:0] state_a_read;
  wire [SYM_WORD_BITS-1:0] state_b_read;

  ml_ram_sp #(
      .WIDTH(SYM_WORD_BITS),
      .DEPTH(STATE_RAM_DEPTH)
  ) u_state_a (
      .clk           (clk),
      .ram_enable    (state_read || state_write || job_clearing),
      .ram_write     (state_write || job_clearing),
      .ram_address   (state_address),
      .ram_write_data(job_clearing ? {SYM_WORD_BITS{1'b0}} : job_state == STATE_WRITE0 ? w0 : w1),
      .ram_read_data (state_a_read)
  );

  ml_ram_sp #(
      .WIDTH(SYM_WORD_BITS),
      .DEPTH(STATE_RAM_DEPTH)
  ) u_state_b (
      .clk           (clk),
      .ram_enable    (state_read || state_write),
      .ram_write     (state_write),
      .ram_address   (state_address),
      .ram_write_data(job_state == STATE_WRITE0 ? w2 : w3),
      .ram_read_data (state_b_read)
  );

  // STATUS
  // Words 2 and 3 hold the C/A histogram, so their fields count only in their own modes.
  wire status_decoder = w0_mode == SYM_MODE_CM || w0_mode == SYM_MODE_L5;
  wire status_detect = w0_mode == SYM_MODE_DETECT;
  assign job_status_channel = job_channel;
  assign job_status_data = {
    w0_generation,
    status_decoder && w2_fail,
    status_decoder && w2_pair,
    status_decoder ? w2_message : SYM_MESSAGE_UNKNOWN,
    status_detect ? w3_result : SYM_L2_NONE,
    w0_sync,
    w0_started
  };

  // PREPARATION
  wire channel_invalid = soft_band == 2'd3 || soft_channel >= CHANNEL_LIMIT;
  wire value_stale = soft_generation != job_lookup_generation;
  wire mode_detect = cfg_mode == SYM_MODE_DETECT;
  wire kind_used = mode_detect ?
      soft_kind == SOFT_KIND_DATA_POWER || soft_kind == SOFT_KIND_PILOT_POWER :
      soft_kind == SOFT_KIND_PROMPT;
  wire value_ignored = cfg_mode == SYM_MODE_OFF || !kind_used;
  wire state_fresh = !w0_started || w0_generation != soft_generation || w0_mode != cfg_mode ||
      w0_short != cfg_short;
  wire state_stale = w0_started && w0_generation != soft_generation;
  wire [15:0] epoch_distance = soft_epoch - w0_epoch;
  wire distance_late = epoch_distance[15];
  wire distance_far = !distance_late && epoch_distance > GAP_LIMIT;
  wire [SYM_WORD_BITS-1:0] w0_reset = {
    {(SYM_WORD_BITS - W0_STARTED_BIT) {1'b0}}, cfg_short, cfg_mode, soft_generation
  };

  // PLACEMENT
  reg [GAP_BITS-1:0] job_gap;
  wire place_zero = job_gap != {GAP_BITS{1'b0}};
  wire [15:0] place_value = place_zero ? 16'd0 : soft_value;
  wire [SYM_SUM_BITS-1:0] place_wide = {{(SYM_SUM_BITS - 16) {place_value[15]}}, place_value};
  wire place_sign = place_value[15];
  wire [5:0] threshold = set_threshold == 6'd0 ? 6'd1 : set_threshold;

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
  wire [4:0] phase_last = w0_mode == SYM_MODE_CA ? BIT_PHASE_LAST : L5_PHASE_LAST;
  wire [4:0] phase_next = w0_phase == phase_last ? 5'd0 : w0_phase + 1'b1;
  wire chip = set_secondary[w0_phase[3:0]];
  wire [SYM_SUM_BITS-1:0] term = w0_mode == SYM_MODE_L5 && chip ? -place_wide : place_wide;
  wire [SYM_SUM_BITS-1:0] sum_next = w0_phase == 5'd0 ? term : w0_sum + term;

  // L5 secondary code match
  wire [9:0] history_next = {w0_history[8:0], place_sign};
  wire [3:0] length_next = w0_length >= HISTORY_FULL ? HISTORY_FULL : w0_length + 1'b1;
  reg [9:0] secondary_reversed;
  integer chip_index;

  always @(*) begin
    for (chip_index = 0; chip_index < SYM_SECONDARY_CHIPS; chip_index = chip_index + 1) begin
      secondary_reversed[SYM_SECONDARY_CHIPS-1-chip_index] = set_secondary[chip_index];
    end
  end

  wire secondary_matched = !place_zero && length_next == HISTORY_FULL &&
      (history_next == secondary_reversed || history_next == ~secondary_reversed);
  wire match_tenth = w0_match != 2'd0 && w0_phase == L5_PHASE_LAST;
  wire [1:0] match_next = match_tenth ? w0_match + 1'b1 : 2'd1;

  // SYMBOL
  reg [SYM_SUM_BITS-1:0] sym_value;
  reg sym_sign;
  reg [2:0] sym_magnitude;
  wire [SYM_SUM_BITS-1:0] sym_shifted = sym_value >> cfg_shift;
  wire values_ten = w0_mode == SYM_MODE_L5 && w0_short;
  wire uncoded = w2_message == SYM_MESSAGE_UNCODED;

  // DECODER STEP
  reg step_first;
  reg step_trace;
  assign vit_slot = {soft_band[1], soft_channel};
  assign vit_pointer = w2_pointer;
  assign vit_first = step_first;
  assign vit_norm = w2_norm;
  assign vit_trace = step_trace;
  assign vit_sign1 = w1_held_sign;
  assign vit_magnitude1 = w1_held_magnitude;
  assign vit_sign2 = sym_sign;
  assign vit_magnitude2 = sym_magnitude;
  assign vit_g1 = set_g1;
  assign vit_g2 = set_g2;

  wire [7:0] norm_used = step_first ? 8'd0 : w2_norm;
  wire [SYM_STAT_BITS-1:0] growth_next = w2_growth + {4'd0, norm_used};
  wire [SYM_STAT_BITS-1:0] magnitude_next = w2_magnitude +
      {{(SYM_STAT_BITS - 4) {1'b0}}, {1'b0, w1_held_magnitude} + {1'b0, sym_magnitude}};
  wire [7:0] window_next = w2_window + 1'b1;

  // MESSAGE WINDOW
  wire [SYM_STAT_BITS+6:0] growth_scaled = {7'd0, w2_growth} << set_coded_shift;
  wire window_pass = growth_scaled < {7'd0, w2_magnitude};
  wire [1:0] message_after = window_pass ? SYM_MESSAGE_CODED :
      w2_fail ? SYM_MESSAGE_UNCODED : w2_message;
  wire pair_after = window_pass ? w2_pair : !w2_pair;

  // L2 POWER DECISION
  wire [SYM_POWER_BITS:0] data_double = {w3_data, 1'b0};
  wire [SYM_POWER_BITS:0] pilot_double = {w3_pilot, 1'b0};
  wire [1:0] l2_after = {1'b0, w3_pilot} > data_double ? SYM_L2_CA :
      {1'b0, w3_data} > pilot_double ? SYM_L2_L2C : SYM_L2_UNDECIDED;

  // BIT APPEND
  reg append_bit;
  reg [1:0] append_source;
  reg [SPAN_BITS-1:0] append_span;
  reg [4:0] append_return;
  reg [15:0] place_epoch;

  // RECORDS
  reg [1:0] record_kind;
  reg [1:0] record_beat;
  reg [4:0] record_return;
  reg [1:0] record_source;
  reg [ML_BEAT_BITS-1:0] record_payload;

  always @(*) begin
    record_payload = {ML_BEAT_BITS{1'b0}};
    record_payload[REC_BAND_LSB+:ML_BAND_BITS] = soft_band;
    record_payload[REC_CHANNEL_LSB+:ML_CHANNEL_BITS] = soft_channel;
    record_payload[REC_GENERATION_LSB+:ML_GENERATION_BITS] = w0_generation;
    case (record_kind)
      RECORD_DECODED: begin
        record_payload[REC_TYPE_LSB+:REC_TYPE_BITS] = REC_DECODED;
        record_payload[DECODED_EPOCH_LSB+:16] = w1_epoch;
        record_payload[DECODED_COUNT_LSB+:9] = SYM_RECORD_BITS[8:0];
        record_payload[DECODED_SOURCE_LSB+:2] = record_source;
        record_payload[DECODED_BITS_LSB+:SYM_RECORD_BITS] = w1_buffer;
      end
      RECORD_MESSAGE: begin
        record_payload[REC_TYPE_LSB+:REC_TYPE_BITS] = REC_DETECTION;
        record_payload[DETECTION_KIND_LSB+:2] = SYM_DETECTION_MESSAGE;
        record_payload[DETECTION_RESULT_LSB+:2] = w2_message;
        record_payload[DETECTION_PAIR_BIT] = w2_pair;
        record_payload[DETECTION_EPOCH_LSB+:16] = place_epoch;
        record_payload[DETECTION_FIRST_LSB+:SYM_STAT_BITS] = w2_growth;
        record_payload[DETECTION_SECOND_LSB+:SYM_STAT_BITS] = w2_magnitude;
      end
      default: begin
        record_payload[REC_TYPE_LSB+:REC_TYPE_BITS] = REC_DETECTION;
        record_payload[DETECTION_KIND_LSB+:2] = SYM_DETECTION_L2;
        record_payload[DETECTION_RESULT_LSB+:2] = w3_result;
        record_payload[DETECTION_EPOCH_LSB+:16] = place_epoch;
        record_payload[DETECTION_FIRST_LSB+:SYM_POWER_BITS] = w3_data;
        record_payload[DETECTION_SECOND_LSB+:SYM_POWER_BITS] = w3_pilot;
      end
    endcase
  end

  assign sym_record_valid = job_state == STATE_RECORD;
  assign sym_record_beat  = record_beat;
  assign sym_record_data  = record_beat == 2'd0 ? record_payload : {ML_BEAT_BITS{1'b0}};

  // SEQUENCE
  wire [15:0] append_epoch = place_epoch + 16'd1 - {{(16 - SPAN_BITS) {1'b0}}, append_span};
  wire [31:0] buffer_next = w1_buffer | ({31'd0, append_bit} << w1_count);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state <= STATE_CLEAR;
      job_clear_count <= {CLEAR_BITS{1'b0}};
      job_soft <= {SOFT_BITS{1'b0}};
      job_config <= 8'd0;
      job_gap <= {GAP_BITS{1'b0}};
      w0 <= {SYM_WORD_BITS{1'b0}};
      w1 <= {SYM_WORD_BITS{1'b0}};
      w2 <= {SYM_WORD_BITS{1'b0}};
      w3 <= {SYM_WORD_BITS{1'b0}};
      set_g1 <= 7'd0;
      set_g2 <= 7'd0;
      set_threshold <= 6'd0;
      set_secondary <= 10'd0;
      set_power_dumps <= 8'd0;
      set_message_steps <= 8'd0;
      set_coded_shift <= 3'd0;
      sym_value <= {SYM_SUM_BITS{1'b0}};
      sym_sign <= 1'b0;
      sym_magnitude <= 3'd0;
      step_first <= 1'b0;
      step_trace <= 1'b0;
      append_bit <= 1'b0;
      append_source <= 2'd0;
      append_span <= {SPAN_BITS{1'b0}};
      append_return <= STATE_IDLE;
      place_epoch <= 16'd0;
      record_kind <= RECORD_DECODED;
      record_beat <= 2'd0;
      record_return <= STATE_IDLE;
      record_source <= 2'd0;
      job_count <= 8'd0;
      job_status_write <= 1'b0;
      vit_start <= 1'b0;
      sym_irq_event <= 2'd0;
      sym_stale_event <= 1'b0;
    end else begin
      job_count <= 8'd0;
      job_status_write <= 1'b0;
      vit_start <= 1'b0;
      sym_irq_event <= 2'd0;
      sym_stale_event <= 1'b0;

      case (job_state)
        STATE_CLEAR: begin
          job_clear_count <= job_clear_count + 1'b1;
          if (job_clear_count == {1'b0, {SYM_CHANNEL_INDEX_BITS{1'b1}}}) begin
            job_state <= STATE_IDLE;
          end
        end

        STATE_IDLE: begin
          if (soft_valid) begin
            job_soft  <= soft_data;
            job_state <= STATE_CHECK;
          end
        end

        STATE_CHECK: begin
          set_g1 <= reg_g1;
          set_g2 <= reg_g2;
          set_threshold <= reg_sync_threshold;
          set_secondary <= reg_secondary;
          set_power_dumps <= reg_power_dumps;
          set_message_steps <= reg_message_steps;
          set_coded_shift <= reg_coded_shift;
          if (channel_invalid) begin
            job_count[SYM_COUNT_IGNORED] <= 1'b1;
            job_state <= STATE_IDLE;
          end else if (value_stale) begin
            job_count[SYM_COUNT_STALE] <= 1'b1;
            sym_stale_event <= 1'b1;
            job_state <= STATE_IDLE;
          end else begin
            job_state <= STATE_LOAD0;
          end
        end

        STATE_LOAD0: begin
          job_config <= job_config_data;
          w0 <= state_a_read;
          w2 <= state_b_read;
          job_state <= STATE_LOAD1;
        end

        STATE_LOAD1: begin
          w1 <= state_a_read;
          w3 <= state_b_read;
          job_state <= STATE_PREP;
        end

        STATE_PREP: begin
          job_gap <= {GAP_BITS{1'b0}};
          place_epoch <= soft_epoch;
          if (value_ignored) begin
            job_count[SYM_COUNT_IGNORED] <= 1'b1;
            job_state <= STATE_IDLE;
          end else begin
            if (state_fresh) begin
              if (state_stale) begin
                job_count[SYM_COUNT_STALE] <= 1'b1;
                sym_stale_event <= 1'b1;
              end
              w0 <= w0_reset;
              w1 <= {SYM_WORD_BITS{1'b0}};
              w2 <= {SYM_WORD_BITS{1'b0}};
              w3 <= {SYM_WORD_BITS{1'b0}};
            end
            if (mode_detect) begin
              job_state <= STATE_POWER;
            end else if (state_fresh) begin
              w0[W0_EPOCH_LSB+:16] <= soft_epoch;
              job_state <= STATE_PLACE;
            end else if (distance_late) begin
              job_count[SYM_COUNT_LATE] <= 1'b1;
              job_state <= STATE_IDLE;
            end else if (distance_far) begin
              job_count[SYM_COUNT_RESYNCS] <= 1'b1;
              w0 <= w0_reset;
              w0[W0_EPOCH_LSB+:16] <= soft_epoch;
              w1 <= {SYM_WORD_BITS{1'b0}};
              w2 <= {SYM_WORD_BITS{1'b0}};
              w3 <= {SYM_WORD_BITS{1'b0}};
              job_state <= STATE_PLACE;
            end else begin
              job_gap   <= epoch_distance[GAP_BITS-1:0];
              job_state <= STATE_PLACE;
            end
          end
        end

        // One placed value, real or zero, at the expected epoch
        STATE_PLACE: begin
          w0[W0_STARTED_BIT] <= 1'b1;
          w0[W0_EPOCH_LSB+:16] <= w0_epoch + 1'b1;
          place_epoch <= w0_epoch;
          job_count[place_zero?SYM_COUNT_ERASED : SYM_COUNT_ACCEPTED] <= 1'b1;
          job_state <= STATE_NEXT;
          append_return <= STATE_NEXT;
          case (w0_mode)
            SYM_MODE_CA: begin
              if (!w0_short) begin
                append_bit <= place_sign;
                append_source <= SYM_SOURCE_CA;
                append_span <= 10'd1;
                job_state <= STATE_APPEND;
              end else if (!w0_sync && !bit_sync_found) begin
                if (!place_zero) begin
                  if (sign_change) begin
                    w2[BIN_ALL_BITS-1:0] <= histogram_next[BIN_ALL_BITS-1:0];
                    w3[BIN_ALL_BITS-1:0] <= histogram_next[2*BIN_ALL_BITS-1:BIN_ALL_BITS];
                  end
                  w0[W0_HISTORY_LSB] <= place_sign;
                  w0[W0_PREVIOUS_VALID_BIT] <= 1'b1;
                end
                w0[W0_PHASE_LSB+:5] <= phase_next;
              end else begin
                // The value that completes a bin starts the first bit.
                if (bit_sync_found) begin
                  w0[W0_SYNC_BIT] <= 1'b1;
                  sym_irq_event[SYM_IRQ_SYNC] <= 1'b1;
                  w0[W0_SUM_LSB+:SYM_SUM_BITS] <= place_wide;
                  w0[W0_PHASE_LSB+:5] <= 5'd1;
                end else begin
                  w0[W0_SUM_LSB+:SYM_SUM_BITS] <= sum_next;
                  w0[W0_PHASE_LSB+:5] <= phase_next;
                  if (w0_phase == BIT_PHASE_LAST) begin
                    append_bit <= sum_next[SYM_SUM_BITS-1];
                    append_source <= SYM_SOURCE_CA;
                    append_span <= SYM_BIT_VALUES[SPAN_BITS-1:0];
                    job_state <= STATE_APPEND;
                  end
                end
              end
            end
            SYM_MODE_L5: begin
              if (!w0_short) begin
                sym_value <= place_wide;
                job_state <= STATE_SYMBOL;
              end else if (!w0_sync) begin
                if (place_zero) begin
                  w0[W0_SUM_LSB+:4] <= 4'd0;
                end else begin
                  w0[W0_HISTORY_LSB+:SYM_SECONDARY_CHIPS] <= history_next;
                  w0[W0_SUM_LSB+:4] <= length_next;
                end
                if (secondary_matched) begin
                  w0[W0_MATCH_LSB+:2] <= match_next;
                  w0[W0_PHASE_LSB+:5] <= 5'd0;
                  if (match_next == MATCH_CONFIRM) begin
                    w0[W0_SYNC_BIT] <= 1'b1;
                    sym_irq_event[SYM_IRQ_SYNC] <= 1'b1;
                  end
                end else begin
                  if (match_tenth) begin
                    w0[W0_MATCH_LSB+:2] <= 2'd0;
                  end
                  w0[W0_PHASE_LSB+:5] <= phase_next;
                end
              end else begin
                w0[W0_SUM_LSB+:SYM_SUM_BITS] <= sum_next;
                w0[W0_PHASE_LSB+:5] <= phase_next;
                if (w0_phase == L5_PHASE_LAST) begin
                  sym_value <= sum_next;
                  job_state <= STATE_SYMBOL;
                end
              end
            end
            default: begin
              sym_value <= place_wide;
              job_state <= STATE_SYMBOL;
            end
          endcase
        end

        STATE_SYMBOL: begin
          sym_sign  <= sym_value[SYM_SUM_BITS-1];
          sym_value <= sym_value[SYM_SUM_BITS-1] ? -sym_value : sym_value;
          job_state <= STATE_QUANT;
        end

        STATE_QUANT: begin
          sym_magnitude <= |sym_shifted[SYM_SUM_BITS-1:SYM_MAGNITUDE_BITS] ?
              SYM_MAGNITUDE_MAX[SYM_MAGNITUDE_BITS-1:0] : sym_shifted[SYM_MAGNITUDE_BITS-1:0];
          append_bit <= sym_sign;
          append_source <= SYM_SOURCE_SIGNS;
          append_span <= values_ten ? SYM_L5_VALUES[SPAN_BITS-1:0] : 10'd1;
          append_return <= STATE_PAIR;
          job_state <= uncoded ? STATE_APPEND : STATE_PAIR;
        end

        STATE_PAIR: begin
          if (!w1_slot) begin
            w1[W1_SLOT_BIT] <= 1'b1;
            w1[W1_HELD_SIGN_BIT] <= sym_sign;
            w1[W1_HELD_MAGNITUDE_LSB+:SYM_MAGNITUDE_BITS] <= sym_magnitude;
            job_state <= STATE_NEXT;
          end else begin
            w1[W1_SLOT_BIT] <= 1'b0;
            step_first <= w1_steps == 5'd0;
            step_trace <= w1_steps == STEPS_FULL;
            vit_start <= 1'b1;
            job_state <= STATE_STEP;
          end
        end

        STATE_STEP: begin
          if (vit_done) begin
            w2[W2_NORM_LSB+:VIT_METRIC_BITS] <= vit_norm_next;
            w2[W2_BEST_LSB+:VIT_STATE_BITS] <= vit_best;
            w2[W2_POINTER_LSB+:VIT_DEPTH_BITS] <= w2_pointer + 1'b1;
            w2[W2_GROWTH_LSB+:SYM_STAT_BITS] <= growth_next;
            w2[W2_MAGNITUDE_LSB+:SYM_STAT_BITS] <= magnitude_next;
            w2[W2_WINDOW_LSB+:DETECT_WINDOW_BITS] <= window_next;
            if (w1_steps != STEPS_FULL) begin
              w1[W1_STEPS_LSB+:5] <= w1_steps + 1'b1;
            end
            job_count[SYM_COUNT_STEPS] <= 1'b1;
            append_bit <= vit_bit;
            append_source <= SYM_SOURCE_VITERBI;
            append_span <= values_ten ? 10'd640 : 10'd64;
            append_return <= STATE_WINDOW;
            job_state <= step_trace && !uncoded ? STATE_APPEND : STATE_WINDOW;
          end
        end

        STATE_WINDOW: begin
          job_state <= STATE_NEXT;
          if (w2_window == set_message_steps) begin
            w2[W2_MESSAGE_LSB+:2] <= message_after;
            w2[W2_FAIL_BIT] <= !window_pass;
            w2[W2_PAIR_BIT] <= pair_after;
            // A failed window restarts the decoder in the other pair phase.
            if (!window_pass) begin
              w1[W1_STEPS_LSB+:5] <= 5'd0;
              w1[W1_COUNT_LSB+:5] <= 5'd0;
              w1[W1_SLOT_BIT] <= 1'b1;
              w1[W1_HELD_SIGN_BIT] <= sym_sign;
              w1[W1_HELD_MAGNITUDE_LSB+:SYM_MAGNITUDE_BITS] <= sym_magnitude;
            end
            if (message_after != w2_message) begin
              sym_irq_event[SYM_IRQ_DETECTION] <= 1'b1;
              w1[W1_COUNT_LSB+:5] <= 5'd0;
            end
            record_kind <= RECORD_MESSAGE;
            record_beat <= 2'd0;
            record_return <= STATE_NEXT;
            job_state <= STATE_RECORD;
          end
        end

        STATE_APPEND: begin
          w1[W1_BUFFER_LSB+:SYM_RECORD_BITS] <= w1_count == 5'd0 ?
              {31'd0, append_bit} : buffer_next;
          w1[W1_COUNT_LSB+:5] <= w1_count + 1'b1;
          if (w1_count == 5'd0) begin
            w1[W1_EPOCH_LSB+:16] <= append_epoch;
          end
          job_state <= append_return;
          if (w1_count == COUNT_LAST) begin
            record_kind <= RECORD_DECODED;
            record_source <= append_source;
            record_beat <= 2'd0;
            record_return <= append_return;
            job_state <= STATE_RECORD;
          end
        end

        STATE_RECORD: begin
          record_beat <= record_beat + 1'b1;
          if (record_beat == 2'd0) begin
            job_count[SYM_COUNT_RECORDS] <= 1'b1;
            if (record_kind == RECORD_MESSAGE) begin
              w2[W2_WINDOW_LSB+:DETECT_WINDOW_BITS] <= 8'd0;
              w2[W2_GROWTH_LSB+:SYM_STAT_BITS] <= {SYM_STAT_BITS{1'b0}};
              w2[W2_MAGNITUDE_LSB+:SYM_STAT_BITS] <= {SYM_STAT_BITS{1'b0}};
            end
            if (record_kind == RECORD_POWER) begin
              w3[W3_DATA_LSB+:SYM_POWER_BITS] <= {SYM_POWER_BITS{1'b0}};
              w3[W3_PILOT_LSB+:SYM_POWER_BITS] <= {SYM_POWER_BITS{1'b0}};
              w3[W3_COUNT_LSB+:DETECT_WINDOW_BITS] <= 8'd0;
            end
          end
          if (record_beat == 2'd3) begin
            job_state <= record_return;
          end
        end

        STATE_NEXT: begin
          if (place_zero) begin
            job_gap   <= job_gap - 1'b1;
            job_state <= STATE_PLACE;
          end else begin
            job_state <= STATE_WRITE0;
          end
        end

        STATE_POWER: begin
          w0[W0_STARTED_BIT] <= 1'b1;
          job_count[SYM_COUNT_ACCEPTED] <= 1'b1;
          job_state <= STATE_WRITE0;
          if (soft_kind == SOFT_KIND_DATA_POWER) begin
            w3[W3_DATA_LSB+:SYM_POWER_BITS] <= w3_data + {8'd0, soft_value};
          end else begin
            w3[W3_PILOT_LSB+:SYM_POWER_BITS] <= w3_pilot + {8'd0, soft_value};
            w3[W3_COUNT_LSB+:DETECT_WINDOW_BITS] <= w3_count + 1'b1;
            if (w3_count + 1'b1 == set_power_dumps) begin
              job_state <= STATE_DECIDE;
            end
          end
        end

        STATE_DECIDE: begin
          w3[W3_RESULT_LSB+:2] <= l2_after;
          if (l2_after != w3_result) begin
            sym_irq_event[SYM_IRQ_DETECTION] <= 1'b1;
          end
          record_kind <= RECORD_POWER;
          record_beat <= 2'd0;
          record_return <= STATE_WRITE0;
          job_state <= STATE_RECORD;
        end

        STATE_WRITE0: begin
          job_status_write <= 1'b1;
          job_state <= STATE_WRITE1;
        end

        STATE_WRITE1: begin
          job_state <= STATE_IDLE;
        end

        default: job_state <= STATE_IDLE;
      endcase
    end
  end

  wire job_unused = |{w0_history[9], w0[W0_STARTED_BIT-1:0], w2[W2_BEST_LSB+:VIT_STATE_BITS],
      w1[SYM_WORD_BITS-1], w2[SYM_WORD_BITS-1:W2_PAIR_BIT+1], w3[SYM_WORD_BITS-1:W3_RESULT_LSB+2],
      job_soft[SOFT_BITS-1:SOFT_KIND_LSB+2]};

endmodule
