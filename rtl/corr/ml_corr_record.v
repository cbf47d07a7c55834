// Dump timing, integration counts and flags, CL entry and the dump record.
module ml_corr_record #(
    parameter integer BAND = 0
) (
    clk,
    rst_n,
    eng_slot_start,
    eng_block_tag,
    eng_activate,
    eng_replaced,
    eng_overrun,
    eng_load_valid,
    eng_load_index,
    eng_load_data,
    corr_channel,
    corr_generation,
    corr_block,
    corr_dump_period,
    corr_promote,
    corr_promote_late,
    nco_advance_s2,
    cgen_window,
    cgen_cl_install,
    corr_valid_s6,
    corr_gap_s6,
    corr_blank_s6,
    corr_index_s6,
    corr_last_s6,
    dump_now,
    sum_i,
    sum_q,
    epoch_s2,
    corr_dump_ms,
    corr_gap_count,
    corr_blank_count,
    corr_epoch_count,
    corr_started,
    corr_late,
    corr_replaced,
    corr_overrun,
    corr_cl_armed,
    corr_cl_mark,
    dump_record
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_record.vh"
  `include "ml_engine.vh"

  input wire clk;
  input wire rst_n;

  // SLOT AND CONTEXT LOAD
  input wire eng_slot_start;
  input wire [ML_BLOCK_TAG_BITS-1:0] eng_block_tag;
  input wire eng_activate;
  input wire eng_replaced;
  input wire eng_overrun;
  input wire eng_load_valid;
  input wire [ML_CTX_INDEX_BITS-1:0] eng_load_index;
  input wire [ML_CTX_WORD_BITS-1:0] eng_load_data;
  input wire [ML_CHANNEL_BITS-1:0] corr_channel;
  input wire [ML_GENERATION_BITS-1:0] corr_generation;
  input wire [ML_BLOCK_TAG_BITS-1:0] corr_block;
  input wire [ML_DUMP_MS_BITS-1:0] corr_dump_period;
  input wire corr_promote;
  input wire corr_promote_late;

  // PIPELINE
  input wire nco_advance_s2;
  input wire [ML_WINDOW_BITS-1:0] cgen_window;
  input wire cgen_cl_install;
  input wire corr_valid_s6;
  input wire corr_gap_s6;
  input wire corr_blank_s6;
  input wire [ML_BLOCK_SAMPLE_BITS-1:0] corr_index_s6;
  input wire corr_last_s6;
  input wire dump_now;
  input wire [ML_CORRELATORS*ML_ACC_BITS-1:0] sum_i;
  input wire [ML_CORRELATORS*ML_ACC_BITS-1:0] sum_q;

  // BOOKKEEPING
  output wire epoch_s2;
  output reg [ML_DUMP_MS_BITS-1:0] corr_dump_ms;
  output reg [ML_COUNT_SAT_BITS-1:0] corr_gap_count;
  output reg [ML_COUNT_SAT_BITS-1:0] corr_blank_count;
  output reg [ML_BLOCK_TAG_BITS-1:0] corr_epoch_count;
  output reg corr_started;
  output reg corr_late;
  output reg corr_replaced;
  output reg corr_overrun;
  output reg corr_cl_armed;
  output reg corr_cl_mark;  // stored in word 8 for the scheduler
  output reg [ML_RECORD_BITS-1:0] dump_record;

  // LOAD DECODE
  wire load_rate = eng_load_valid && eng_load_index == WORD_RATE;
  wire load_counts = eng_load_valid && eng_load_index == WORD_ACC1;
  wire load_epoch = eng_load_valid && eng_load_index == WORD_ACC2;
  wire load_cl = eng_load_valid && eng_load_index == WORD_CL;

  // STAGE 2: DUMP MILLISECOND COUNT
  // The chip after the step becomes prompt, so its mark is read from entry 3 now.
  wire ms_mark = nco_advance_s2 && cgen_window[NEXT_PROMPT_MS_BIT];
  wire [ML_DUMP_MS_BITS-1:0] dump_ms_next = corr_dump_ms + 1'b1;

  assign epoch_s2 = ms_mark && dump_ms_next == corr_dump_period;

  always @(posedge clk) begin
    if (load_rate) begin
      corr_dump_ms <= eng_load_data[CTX_DUMP_MS_COUNT_LSB+:ML_DUMP_MS_BITS];
    end else if (ms_mark) begin
      corr_dump_ms <= epoch_s2 ? {ML_DUMP_MS_BITS{1'b0}} : dump_ms_next;
    end
  end

  // STAGE 5: GAP AND BLANK COUNTS
  wire [ML_COUNT_SAT_BITS-1:0] gap_total = corr_gap_count +
      {{(ML_COUNT_SAT_BITS - 1) {1'b0}}, corr_gap_s6 && !(&corr_gap_count)};
  wire [ML_COUNT_SAT_BITS-1:0] blank_total = corr_blank_count +
      {{(ML_COUNT_SAT_BITS - 1) {1'b0}}, corr_blank_s6 && !(&corr_blank_count)};

  always @(posedge clk) begin
    if (load_counts) begin
      corr_gap_count <= eng_activate ? {ML_COUNT_SAT_BITS{1'b0}} :
          eng_load_data[CTX_GAP_COUNT_LSB+:ML_COUNT_SAT_BITS];
      corr_blank_count <= eng_activate ? {ML_COUNT_SAT_BITS{1'b0}} :
          eng_load_data[CTX_BLANK_COUNT_LSB+:ML_COUNT_SAT_BITS];
    end else if (dump_now) begin
      corr_gap_count   <= {ML_COUNT_SAT_BITS{1'b0}};
      corr_blank_count <= {ML_COUNT_SAT_BITS{1'b0}};
    end else if (corr_valid_s6) begin
      corr_gap_count   <= gap_total;
      corr_blank_count <= blank_total;
    end
  end

  // STAGE 5: FLAGS AND EPOCH
  // Activation clears the previous integration's flags before this slot's own events.
  always @(posedge clk) begin
    if (load_rate) begin
      corr_started <= eng_activate || eng_load_data[CTX_FLAG_STARTED_BIT];
      corr_late    <= (!eng_activate && eng_load_data[CTX_FLAG_LATE_BIT]) || corr_promote_late;
    end else if (dump_now) begin
      corr_started <= 1'b0;
      corr_late    <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_epoch) begin
      corr_epoch_count <= eng_activate ? eng_block_tag :
          eng_load_data[CTX_EPOCH_COUNT_LSB+:ML_BLOCK_TAG_BITS];
      corr_replaced <= (!eng_activate && eng_load_data[CTX_FLAG_REPLACED_BIT]) ||
          (corr_promote && eng_replaced);
      corr_overrun <= (!eng_activate && eng_load_data[CTX_FLAG_OVERRUN_BIT]) || eng_overrun;
    end else if (dump_now) begin
      corr_epoch_count <= corr_started ? FIRST_EPOCH : corr_epoch_count + 1'b1;
      corr_replaced    <= 1'b0;
      corr_overrun     <= 1'b0;
    end
  end

  // CL PHASE ENTRY
  // The scheduler sends the entry as load index 10 in the cycle after the slot
  // start, ahead of word 8. It is armed only when the epoch count after
  // activation is the one the request names.
  reg [ML_BLOCK_TAG_BITS-1:0] corr_cl_epoch;
  reg corr_cl_ready;

  wire [ML_BLOCK_TAG_BITS-1:0] epoch_loaded = eng_activate ? eng_block_tag :
      eng_load_data[CTX_EPOCH_COUNT_LSB+:ML_BLOCK_TAG_BITS];

  always @(posedge clk) begin
    if (load_cl) corr_cl_epoch <= eng_load_data[CL_WORD_EPOCH_LSB+:ML_BLOCK_TAG_BITS];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_cl_ready <= 1'b0;
      corr_cl_armed <= 1'b0;
      corr_cl_mark  <= 1'b0;
    end else if (eng_slot_start) begin
      corr_cl_ready <= 1'b0;
      corr_cl_armed <= 1'b0;
      corr_cl_mark  <= 1'b0;
    end else begin
      if (load_cl) corr_cl_ready <= 1'b1;
      if (load_epoch) begin
        corr_cl_armed <= corr_cl_ready && epoch_loaded == corr_cl_epoch;
      end else if (cgen_cl_install) begin
        corr_cl_armed <= 1'b0;
      end
      if (cgen_cl_install) corr_cl_mark <= 1'b1;
    end
  end

  // DUMP RECORD
  // An epoch made by the block's last sample falls on position 0 of the next block.
  wire [ML_BLOCK_TAG_BITS-1:0] dump_block =
      corr_block + {{(ML_BLOCK_TAG_BITS - 1) {1'b0}}, corr_last_s6};
  wire [ML_BLOCK_SAMPLE_BITS-1:0] dump_position = corr_index_s6 + 1'b1;

  integer k;

  always @(*) begin
    dump_record = {ML_RECORD_BITS{1'b0}};
    dump_record[REC_TYPE_LSB+:REC_TYPE_BITS] = REC_DUMP;
    dump_record[REC_BAND_LSB+:ML_BAND_BITS] = BAND[ML_BAND_BITS-1:0];
    dump_record[REC_CHANNEL_LSB+:ML_CHANNEL_BITS] = corr_channel;
    dump_record[REC_GENERATION_LSB+:ML_GENERATION_BITS] = corr_generation;
    dump_record[DUMP_STARTED_BIT] = corr_started;
    dump_record[DUMP_LATE_BIT] = corr_late;
    dump_record[DUMP_REPLACED_BIT] = corr_replaced;
    dump_record[DUMP_OVERRUN_BIT] = corr_overrun;
    dump_record[DUMP_EPOCH_LSB+:ML_BLOCK_TAG_BITS] = corr_epoch_count;
    dump_record[DUMP_BLOCK_LSB+:ML_BLOCK_TAG_BITS] = dump_block;
    dump_record[DUMP_SAMPLE_LSB+:ML_BLOCK_SAMPLE_BITS] = dump_position;
    dump_record[DUMP_GAP_LSB+:ML_COUNT_SAT_BITS] = gap_total;
    dump_record[DUMP_BLANK_LSB+:ML_COUNT_SAT_BITS] = blank_total;
    for (k = 0; k < ML_CORRELATORS; k = k + 1) begin
      dump_record[DUMP_CORR_LSB+k*DUMP_CORR_STRIDE+:ML_ACC_BITS] = sum_i[k*ML_ACC_BITS+:ML_ACC_BITS];
      dump_record[DUMP_CORR_LSB+k*DUMP_CORR_STRIDE+ML_ACC_BITS+:ML_ACC_BITS] =
          sum_q[k*ML_ACC_BITS+:ML_ACC_BITS];
    end
  end

endmodule
