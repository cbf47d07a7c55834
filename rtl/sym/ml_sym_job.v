// Soft value sequencer of the symbol path.
module ml_sym_job (
    clk,
    rst_n,
    soft_valid,
    soft_ready,
    soft_data,
    job_lookup_generation,
    job_config_read,
    job_config_channel,
    job_config_data,
    job_status_write,
    job_status_channel,
    job_status_data,
    set_g1,
    set_g2,
    set_threshold,
    set_secondary,
    set_power_dumps,
    set_message_steps,
    set_coded_shift,
    set_message_limit,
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
  input wire [ML_GENERATION_BITS-1:0] job_lookup_generation;
  output wire job_config_read;
  output wire [SYM_CHANNEL_INDEX_BITS-1:0] job_config_channel;
  input wire [CONFIG_BITS-1:0] job_config_data;
  output reg job_status_write;
  output wire [SYM_CHANNEL_INDEX_BITS-1:0] job_status_channel;
  output wire [STATUS_BITS+ML_GENERATION_BITS-1:0] job_status_data;
  input wire [SYM_POLY_BITS-1:0] set_g1;
  input wire [SYM_POLY_BITS-1:0] set_g2;
  input wire [SYNC_THRESHOLD_BITS-1:0] set_threshold;
  input wire [SYM_SECONDARY_CHIPS-1:0] set_secondary;
  input wire [DETECT_WINDOW_BITS-1:0] set_power_dumps;
  input wire [DETECT_WINDOW_BITS-1:0] set_message_steps;
  input wire [DETECT_SHIFT_BITS-1:0] set_coded_shift;
  input wire [SYM_STAT_BITS-1:0] set_message_limit;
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

  localparam integer CLEAR_BITS = SYM_CHANNEL_INDEX_BITS + 1;
  localparam [W1_STEPS_BITS-1:0] STEPS_FULL = VIT_TRACE_MOVES[W1_STEPS_BITS-1:0];
  localparam [W1_COUNT_BITS-1:0] COUNT_LAST = SYM_RECORD_BITS[W1_COUNT_BITS-1:0] - 1'b1;
  localparam [W1_COUNT_BITS-1:0] SOFT_LAST = SYM_SOFT_SYMBOLS[W1_COUNT_BITS-1:0] - 1'b1;

  // SEQUENCER STATES
  localparam integer STATE_BITS = 5;
  localparam [STATE_BITS-1:0] STATE_CLEAR = 5'd0;
  localparam [STATE_BITS-1:0] STATE_IDLE = 5'd1;
  localparam [STATE_BITS-1:0] STATE_CHECK = 5'd2;
  localparam [STATE_BITS-1:0] STATE_LOAD0 = 5'd3;
  localparam [STATE_BITS-1:0] STATE_LOAD1 = 5'd4;
  localparam [STATE_BITS-1:0] STATE_PREP = 5'd5;
  localparam [STATE_BITS-1:0] STATE_PLACE = 5'd6;
  localparam [STATE_BITS-1:0] STATE_SYMBOL = 5'd7;
  localparam [STATE_BITS-1:0] STATE_QUANT = 5'd8;
  localparam [STATE_BITS-1:0] STATE_PAIR = 5'd9;
  localparam [STATE_BITS-1:0] STATE_STEP = 5'd10;
  localparam [STATE_BITS-1:0] STATE_WINDOW = 5'd11;
  localparam [STATE_BITS-1:0] STATE_APPEND = 5'd12;
  localparam [STATE_BITS-1:0] STATE_RECORD = 5'd13;
  localparam [STATE_BITS-1:0] STATE_NEXT = 5'd14;
  localparam [STATE_BITS-1:0] STATE_POWER = 5'd15;
  localparam [STATE_BITS-1:0] STATE_DECIDE = 5'd16;
  localparam [STATE_BITS-1:0] STATE_WRITE0 = 5'd17;
  localparam [STATE_BITS-1:0] STATE_WRITE1 = 5'd18;

  localparam integer RECORD_KIND_BITS = 2;
  localparam [RECORD_KIND_BITS-1:0] RECORD_DECODED = 2'd0;
  localparam [RECORD_KIND_BITS-1:0] RECORD_MESSAGE = 2'd1;
  localparam [RECORD_KIND_BITS-1:0] RECORD_POWER = 2'd2;

  reg [STATE_BITS-1:0] job_state;
  reg [CLEAR_BITS-1:0] job_clear_count;

  // INPUT REGISTER
  reg [SOFT_BITS-1:0] job_soft;
  wire [SYM_VALUE_BITS-1:0] soft_value = job_soft[SOFT_VALUE_LSB+:SYM_VALUE_BITS];
  wire [ML_EPOCH_BITS-1:0] soft_epoch = job_soft[SOFT_EPOCH_LSB+:ML_EPOCH_BITS];
  wire [ML_CHANNEL_BITS-1:0] soft_channel = job_soft[SOFT_CHANNEL_LSB+:ML_CHANNEL_BITS];
  wire [ML_BAND_BITS-1:0] soft_band = job_soft[SOFT_BAND_LSB+:ML_BAND_BITS];
  wire [SYM_KIND_BITS-1:0] soft_kind = job_soft[SOFT_KIND_LSB+:SYM_KIND_BITS];
  wire [SYM_CHANNEL_INDEX_BITS-1:0] job_channel = {soft_band, soft_channel};

  assign soft_ready = job_state == STATE_IDLE;

  // CHANNEL CONFIGURATION
  reg [CONFIG_BITS-1:0] job_config;

  assign job_config_read = job_state == STATE_CHECK;
  assign job_config_channel = job_channel;

  // WORK WORDS
  reg [SYM_WORD_BITS-1:0] w0;
  reg [SYM_WORD_BITS-1:0] w1;
  reg [SYM_WORD_BITS-1:0] w2;
  reg [SYM_WORD_BITS-1:0] w3;

  wire [ML_EPOCH_BITS-1:0] w0_epoch = w0[W0_EPOCH_LSB+:ML_EPOCH_BITS];

  wire [W1_COUNT_BITS-1:0] w1_count = w1[W1_COUNT_LSB+:W1_COUNT_BITS];
  wire w1_slot = w1[W1_SLOT_BIT];
  wire w1_held_sign = w1[W1_HELD_SIGN_BIT];
  wire [SYM_MAGNITUDE_BITS-1:0] w1_held_magnitude = w1[W1_HELD_MAGNITUDE_LSB+:SYM_MAGNITUDE_BITS];
  wire [W1_STEPS_BITS-1:0] w1_steps = w1[W1_STEPS_LSB+:W1_STEPS_BITS];

  wire [VIT_METRIC_BITS-1:0] w2_norm = w2[W2_NORM_LSB+:VIT_METRIC_BITS];
  wire [VIT_DEPTH_BITS-1:0] w2_pointer = w2[W2_POINTER_LSB+:VIT_DEPTH_BITS];
  wire [DETECT_WINDOW_BITS-1:0] w2_window = w2[W2_WINDOW_LSB+:DETECT_WINDOW_BITS];
  wire [STATUS_MESSAGE_BITS-1:0] w2_message = w2[W2_MESSAGE_LSB+:STATUS_MESSAGE_BITS];

  wire [SYM_POWER_BITS-1:0] w3_data = w3[W3_DATA_LSB+:SYM_POWER_BITS];
  wire [SYM_POWER_BITS-1:0] w3_pilot = w3[W3_PILOT_LSB+:SYM_POWER_BITS];
  wire [SYM_POWER_BITS:0] data_sum = {1'b0, w3_data} + {9'd0, soft_value};
  wire [SYM_POWER_BITS:0] pilot_sum = {1'b0, w3_pilot} + {9'd0, soft_value};
  wire [SYM_POWER_BITS-1:0] data_next =
      data_sum[SYM_POWER_BITS] ? {SYM_POWER_BITS{1'b1}} : data_sum[SYM_POWER_BITS-1:0];
  wire [SYM_POWER_BITS-1:0] pilot_next =
      pilot_sum[SYM_POWER_BITS] ? {SYM_POWER_BITS{1'b1}} : pilot_sum[SYM_POWER_BITS-1:0];
  wire [DETECT_WINDOW_BITS-1:0] w3_count = w3[W3_COUNT_LSB+:DETECT_WINDOW_BITS];
  wire [STATUS_L2_BITS-1:0] w3_result = w3[W3_RESULT_LSB+:STATUS_L2_BITS];

  // STATE RAMS
  wire [SYM_WORD_BITS-1:0] state_a_read;
  wire [SYM_WORD_BITS-1:0] state_b_read;

  ml_sym_state u_state (
      .clk(clk),
      .state_clear(job_state == STATE_CLEAR),
      .state_clear_index(job_clear_count[SYM_CHANNEL_INDEX_BITS-1:0]),
      .state_read(job_state == STATE_CHECK || job_state == STATE_LOAD0),
      .state_write(job_state == STATE_WRITE0 || job_state == STATE_WRITE1),
      .state_second(job_state == STATE_LOAD0 || job_state == STATE_WRITE1),
      .state_channel(job_channel),
      .w0(w0),
      .w1(w1),
      .w2(w2),
      .w3(w3),
      .state_a_read(state_a_read),
      .state_b_read(state_b_read)
  );

  // STATUS
  wire [STATUS_BITS+ML_GENERATION_BITS-1:0] status_data;

  assign job_status_channel = job_channel;
  assign job_status_data = status_data;

  // ARITHMETIC
  reg [GAP_BITS-1:0] job_gap;
  reg [SYM_SUM_BITS-1:0] sym_value;
  reg sym_sign;
  reg [SYM_MAGNITUDE_BITS-1:0] sym_magnitude;
  reg [SYM_SOFT_MAGNITUDE_BITS-1:0] soft_magnitude;
  reg step_first;
  reg step_trace;
  reg append_bit;
  reg [SYM_SOURCE_BITS-1:0] append_source;
  reg [SPAN_BITS-1:0] append_span;
  reg [STATE_BITS-1:0] append_return;
  reg [ML_EPOCH_BITS-1:0] place_epoch;
  reg [RECORD_KIND_BITS-1:0] record_kind;
  reg [ML_RECORD_BEAT_BITS-1:0] record_beat;
  reg [STATE_BITS-1:0] record_return;
  reg [SYM_SOURCE_BITS-1:0] record_source;

  wire channel_invalid;
  wire value_stale;
  wire value_ignored;
  wire mode_detect;
  wire state_fresh;
  wire state_stale;
  wire [GAP_BITS-1:0] epoch_gap;
  wire distance_late;
  wire distance_far;
  wire [SYM_WORD_BITS-1:0] w0_reset;
  wire place_zero;
  wire [SYM_WORD_BITS-1:0] place_w0;
  wire [SYM_WORD_BITS-1:0] place_w2;
  wire [SYM_WORD_BITS-1:0] place_w3;
  wire place_append;
  wire place_symbol;
  wire place_sync;
  wire place_append_bit;
  wire [SPAN_BITS-1:0] place_append_span;
  wire [SYM_SUM_BITS-1:0] place_sym_value;
  wire [SYM_MAGNITUDE_BITS-1:0] quant_magnitude;
  wire [SYM_SOFT_MAGNITUDE_BITS-1:0] quant_soft;
  wire mode_l1c;
  wire values_ten;
  wire uncoded;
  wire [SYM_STAT_BITS-1:0] growth_next;
  wire [SYM_STAT_BITS-1:0] magnitude_next;
  wire [DETECT_WINDOW_BITS-1:0] window_next;
  wire window_pass;
  wire [STATUS_MESSAGE_BITS-1:0] message_after;
  wire pair_after;
  wire [STATUS_L2_BITS-1:0] l2_after;
  wire [ML_EPOCH_BITS-1:0] append_epoch;
  wire [SYM_RECORD_BITS-1:0] buffer_next;
  wire [SYM_WORD_BITS-1:0] soft_buffer_next;
  wire [SYM_UNCONFIRMED_BITS-1:0] unconfirmed_next;
  wire [ML_BEAT_BITS-1:0] record_payload;

  ml_sym_calc u_calc (
      .job_soft(job_soft),
      .job_lookup_generation(job_lookup_generation),
      .job_config(job_config),
      .w0(w0),
      .w1(w1),
      .w2(w2),
      .w3(w3),
      .job_gap(job_gap),
      .set_threshold(set_threshold),
      .set_secondary(set_secondary),
      .set_coded_shift(set_coded_shift),
      .set_message_limit(set_message_limit),
      .sym_value(sym_value),
      .sym_sign(sym_sign),
      .sym_magnitude(sym_magnitude),
      .soft_magnitude(soft_magnitude),
      .step_first(step_first),
      .append_bit(append_bit),
      .append_decoded(append_source == SYM_SOURCE_VITERBI),
      .append_span(append_span),
      .place_epoch(place_epoch),
      .record_message(record_kind == RECORD_MESSAGE),
      .record_power(record_kind == RECORD_POWER),
      .record_source(record_source),
      .channel_invalid(channel_invalid),
      .value_stale(value_stale),
      .value_ignored(value_ignored),
      .mode_detect(mode_detect),
      .state_fresh(state_fresh),
      .state_stale(state_stale),
      .epoch_gap(epoch_gap),
      .distance_late(distance_late),
      .distance_far(distance_far),
      .w0_reset(w0_reset),
      .place_zero(place_zero),
      .place_w0(place_w0),
      .place_w2(place_w2),
      .place_w3(place_w3),
      .place_append(place_append),
      .place_symbol(place_symbol),
      .place_sync(place_sync),
      .place_append_bit(place_append_bit),
      .place_append_span(place_append_span),
      .place_sym_value(place_sym_value),
      .quant_magnitude(quant_magnitude),
      .quant_soft(quant_soft),
      .mode_l1c(mode_l1c),
      .values_ten(values_ten),
      .uncoded(uncoded),
      .growth_next(growth_next),
      .magnitude_next(magnitude_next),
      .window_next(window_next),
      .window_pass(window_pass),
      .message_after(message_after),
      .pair_after(pair_after),
      .l2_after(l2_after),
      .append_epoch(append_epoch),
      .buffer_next(buffer_next),
      .soft_buffer_next(soft_buffer_next),
      .unconfirmed_next(unconfirmed_next),
      .record_payload(record_payload),
      .status_data(status_data)
  );

  // DECODER STEP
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

  // RECORDS
  assign sym_record_valid = job_state == STATE_RECORD;
  assign sym_record_beat = record_beat;
  assign sym_record_data = record_beat == 2'd0 ? record_payload : {ML_BEAT_BITS{1'b0}};

  // SEQUENCE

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
      sym_value <= {SYM_SUM_BITS{1'b0}};
      sym_sign <= 1'b0;
      sym_magnitude <= 3'd0;
      soft_magnitude <= {SYM_SOFT_MAGNITUDE_BITS{1'b0}};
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
              w0[W0_EPOCH_LSB+:ML_EPOCH_BITS] <= soft_epoch;
              job_state <= STATE_PLACE;
            end else if (distance_late) begin
              job_count[SYM_COUNT_LATE] <= 1'b1;
              job_state <= STATE_IDLE;
            end else if (distance_far) begin
              job_count[SYM_COUNT_RESYNCS] <= 1'b1;
              w0 <= w0_reset;
              w0[W0_EPOCH_LSB+:ML_EPOCH_BITS] <= soft_epoch;
              w1 <= {SYM_WORD_BITS{1'b0}};
              w2 <= {SYM_WORD_BITS{1'b0}};
              w3 <= {SYM_WORD_BITS{1'b0}};
              job_state <= STATE_PLACE;
            end else begin
              job_gap   <= epoch_gap;
              job_state <= STATE_PLACE;
            end
          end
        end

        // One placed value, real or zero, at the expected epoch
        STATE_PLACE: begin
          w0 <= place_w0;
          w2 <= place_w2;
          w3 <= place_w3;
          place_epoch <= w0_epoch;
          job_count[place_zero?SYM_COUNT_ERASED : SYM_COUNT_ACCEPTED] <= 1'b1;
          append_return <= STATE_NEXT;
          job_state <= place_append ? STATE_APPEND : place_symbol ? STATE_SYMBOL : STATE_NEXT;
          if (place_append) begin
            append_bit <= place_append_bit;
            append_source <= SYM_SOURCE_CA;
            append_span <= place_append_span;
          end
          if (place_symbol) begin
            sym_value <= place_sym_value;
          end
          if (place_sync) begin
            sym_irq_event[SYM_IRQ_SYNC] <= 1'b1;
          end
        end

        STATE_SYMBOL: begin
          sym_sign  <= sym_value[SYM_SUM_BITS-1];
          sym_value <= sym_value[SYM_SUM_BITS-1] ? -sym_value : sym_value;
          job_state <= STATE_QUANT;
        end

        STATE_QUANT: begin
          sym_magnitude <= quant_magnitude;
          soft_magnitude <= quant_soft;
          append_bit <= sym_sign;
          append_span <= values_ten ? SYM_L5_VALUES[SPAN_BITS-1:0] : 10'd1;
          // An L1C symbol goes straight to the record buffer, and word 2 holds
          // soft symbols there, not the message result.
          if (mode_l1c) begin
            append_source <= SYM_SOURCE_SOFT;
            append_return <= STATE_NEXT;
            job_state <= STATE_APPEND;
          end else begin
            append_source <= SYM_SOURCE_SIGNS;
            append_return <= STATE_PAIR;
            job_state <= uncoded ? STATE_APPEND : STATE_PAIR;
          end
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
              w1[W1_STEPS_LSB+:W1_STEPS_BITS] <= w1_steps + 1'b1;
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
            w2[W2_MESSAGE_LSB+:STATUS_MESSAGE_BITS] <= message_after;
            w2[W2_FAIL_BIT] <= !window_pass;
            w2[W2_PAIR_BIT] <= pair_after;
            // A pass confirms the record buffer and a failure discards it.
            w2[W2_UNCONFIRMED_LSB+:SYM_UNCONFIRMED_BITS] <= {SYM_UNCONFIRMED_BITS{1'b0}};
            // A failed window restarts the decoder in the other pair phase.
            if (!window_pass) begin
              w1[W1_STEPS_LSB+:W1_STEPS_BITS] <= 5'd0;
              w1[W1_COUNT_LSB+:W1_COUNT_BITS] <= 5'd0;
              w1[W1_SLOT_BIT] <= 1'b1;
              w1[W1_HELD_SIGN_BIT] <= sym_sign;
              w1[W1_HELD_MAGNITUDE_LSB+:SYM_MAGNITUDE_BITS] <= sym_magnitude;
            end
            if (message_after != w2_message) begin
              sym_irq_event[SYM_IRQ_DETECTION] <= 1'b1;
              w1[W1_COUNT_LSB+:W1_COUNT_BITS]  <= 5'd0;
            end
            record_kind <= RECORD_MESSAGE;
            record_beat <= 2'd0;
            record_return <= STATE_NEXT;
            job_state <= STATE_RECORD;
          end
        end

        STATE_APPEND: begin
          w1[W1_COUNT_LSB+:W1_COUNT_BITS] <= w1_count + 1'b1;
          if (w1_count == 5'd0) begin
            w1[W1_EPOCH_LSB+:ML_EPOCH_BITS] <= append_epoch;
          end
          // Word 2 holds the histogram in C/A mode and the soft symbols in L1C mode.
          if (append_source == SYM_SOURCE_SOFT) begin
            w2 <= soft_buffer_next;
          end else begin
            w1[W1_BUFFER_LSB+:SYM_RECORD_BITS] <= w1_count == 5'd0 ?
                {31'd0, append_bit} : buffer_next;
            if (append_source != SYM_SOURCE_CA) begin
              w2[W2_UNCONFIRMED_LSB+:SYM_UNCONFIRMED_BITS] <= unconfirmed_next;
            end
          end
          job_state <= append_return;
          if (append_source == SYM_SOURCE_SOFT && w1_count == SOFT_LAST) begin
            w1[W1_COUNT_LSB+:W1_COUNT_BITS] <= 5'd0;
            record_kind <= RECORD_DECODED;
            record_source <= append_source;
            record_beat <= 2'd0;
            record_return <= append_return;
            job_state <= STATE_RECORD;
          end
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
            w3[W3_DATA_LSB+:SYM_POWER_BITS] <= data_next;
          end else begin
            w3[W3_PILOT_LSB+:SYM_POWER_BITS] <= pilot_next;
            w3[W3_COUNT_LSB+:DETECT_WINDOW_BITS] <= w3_count + 1'b1;
            if (w3_count + 1'b1 == set_power_dumps) begin
              job_state <= STATE_DECIDE;
            end
          end
        end

        STATE_DECIDE: begin
          w3[W3_RESULT_LSB+:STATUS_L2_BITS] <= l2_after;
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

  wire job_unused = |{w0[W0_STARTED_BIT-1:0], w2[W2_BEST_LSB+:VIT_STATE_BITS],
      w1[SYM_WORD_BITS-1], w2[SYM_WORD_BITS-1:W2_PAIR_BIT+1], w3[SYM_WORD_BITS-1:W3_RESULT_LSB+2],
      job_soft[SOFT_BITS-1:SOFT_KIND_LSB+2]};

endmodule
