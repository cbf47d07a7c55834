// Block-serial correlation engine of one band.
module ml_corr #(
    parameter integer BAND  = 0,
    parameter integer TABLE = 0
) (
    clk,
    rst_n,
    profile_bus,
    eng_slot_start,
    eng_channel,
    eng_block,
    eng_generation,
    eng_activate,
    eng_pending,
    eng_replaced,
    eng_overrun,
    eng_load_valid,
    eng_load_index,
    eng_load_data,
    eng_sample_valid,
    eng_sample_data,
    eng_sample_index,
    eng_sample_last,
    eng_drained,
    eng_store_request,
    eng_store_index,
    eng_store_data,
    eng_promoted,
    dump_valid,
    dump_beat,
    dump_data,
    dump_raw_log,
    latch_armed,
    latch_block,
    latch_position,
    capture_valid,
    capture_channel,
    capture_generation,
    capture_data,
    table_reg_request,
    ureg_write,
    ureg_address,
    ureg_write_data,
    table_reg_done,
    table_reg_error,
    table_reg_read_data,
    table_busy
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_engine.vh"
  `include "ml_profile.vh"

  input wire clk;
  input wire rst_n;
  input wire [ML_PROFILES*PBUS_BITS-1:0] profile_bus;

  // SLOT
  input wire eng_slot_start;
  input wire [ML_CHANNEL_BITS-1:0] eng_channel;
  input wire [ML_INDEX_BITS-1:0] eng_block;
  input wire [ML_GENERATION_BITS-1:0] eng_generation;
  input wire eng_activate;
  input wire eng_pending;
  input wire eng_replaced;
  input wire eng_overrun;

  // CONTEXT LOAD
  input wire eng_load_valid;
  input wire [ML_CTX_INDEX_BITS-1:0] eng_load_index;
  input wire [ML_CTX_WORD_BITS-1:0] eng_load_data;

  // SAMPLES
  input wire eng_sample_valid;
  input wire [ML_SAMPLE_BITS-1:0] eng_sample_data;
  input wire [ML_BLOCK_SAMPLE_BITS-1:0] eng_sample_index;
  input wire eng_sample_last;

  // STORE
  output wire eng_drained;
  input wire eng_store_request;
  input wire [ML_CTX_INDEX_BITS-1:0] eng_store_index;
  output wire [ML_CTX_WORD_BITS-1:0] eng_store_data;
  output wire eng_promoted;

  // DUMPS
  output wire dump_valid;
  output wire [ML_RECORD_BEAT_BITS-1:0] dump_beat;
  output wire [ML_BEAT_BITS-1:0] dump_data;
  output wire dump_raw_log;

  // MEASUREMENT LATCH
  input wire latch_armed;
  input wire [ML_INDEX_BITS-1:0] latch_block;
  input wire [ML_BLOCK_SAMPLE_BITS-1:0] latch_position;
  output wire capture_valid;
  output wire [ML_CHANNEL_BITS-1:0] capture_channel;
  output wire [ML_GENERATION_BITS-1:0] capture_generation;
  output wire [CAPTURE_BITS-1:0] capture_data;

  // TABLE PAGE
  input wire table_reg_request;
  input wire ureg_write;
  input wire [ML_AXIL_ADDR_BITS-1:0] ureg_address;
  input wire [ML_AXIL_DATA_BITS-1:0] ureg_write_data;
  output wire table_reg_done;
  output wire table_reg_error;
  output wire [ML_AXIL_DATA_BITS-1:0] table_reg_read_data;
  input wire table_busy;

  localparam integer TABLE_ROW_BITS = 8;
  localparam integer TABLE_ROW_WIDTH = 64;

  genvar lane;

  // SLOT LATCH
  reg [ML_CHANNEL_BITS-1:0] corr_channel;
  reg [ML_GENERATION_BITS-1:0] corr_generation;
  reg [ML_BLOCK_TAG_BITS-1:0] corr_block;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_channel    <= {ML_CHANNEL_BITS{1'b0}};
      corr_generation <= {ML_GENERATION_BITS{1'b0}};
      corr_block      <= {ML_BLOCK_TAG_BITS{1'b0}};
    end else if (eng_slot_start) begin
      corr_channel    <= eng_channel;
      corr_generation <= eng_generation;
      corr_block      <= eng_block[ML_BLOCK_TAG_BITS-1:0];
    end
  end

  // LOAD DECODE
  wire load_config = eng_load_valid && eng_load_index == WORD_CONFIG;
  wire load_pending = eng_load_valid && eng_load_index == WORD_PENDING;

  // CHANNEL SETTINGS
  reg [ML_DUMP_MS_BITS-1:0] corr_dump_period;
  reg [CFG_DITHER_BITS-1:0] corr_dither_shift;
  reg [CFG_GATE_BITS-1:0] corr_gate;
  reg corr_raw_log;

  always @(posedge clk) begin
    if (load_config) begin
      corr_dump_period  <= eng_load_data[CFG_DUMP_MS_LSB+:ML_DUMP_MS_BITS];
      corr_dither_shift <= eng_load_data[CFG_DITHER_LSB+:CFG_DITHER_BITS];
      corr_gate         <= eng_load_data[CFG_GATE_LSB+:CFG_GATE_BITS];
      corr_raw_log      <= eng_load_data[CFG_RAW_LOG_BIT];
    end
  end

  // PROMOTION
  // The slot inputs are held for the whole slot, so the word 2 load can use them.
  wire [ML_BLOCK_TAG_BITS-1:0] pending_block =
      eng_load_data[(CTX_LANE_PEND_BLOCK%ML_CTX_LANES)*ML_CTX_LANE_BITS+:ML_BLOCK_TAG_BITS];
  wire [ML_BLOCK_TAG_BITS-1:0] pending_age = eng_block[ML_BLOCK_TAG_BITS-1:0] - pending_block;
  wire promote_now = load_pending && eng_pending && !pending_age[ML_BLOCK_TAG_BITS-1];

  reg corr_promote;
  reg corr_promote_late;
  reg corr_promoted_pulse;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_promote        <= 1'b0;
      corr_promote_late   <= 1'b0;
      corr_promoted_pulse <= 1'b0;
    end else begin
      corr_promoted_pulse <= promote_now;
      if (eng_slot_start) begin
        corr_promote      <= 1'b0;
        corr_promote_late <= 1'b0;
      end else if (load_pending) begin
        corr_promote      <= promote_now;
        corr_promote_late <= promote_now && pending_age != {ML_BLOCK_TAG_BITS{1'b0}};
      end
    end
  end

  assign eng_promoted = corr_promoted_pulse;

  // STAGE 1: SAMPLE INPUT
  reg corr_valid_s1;
  reg [ML_SAMPLE_BITS-1:0] corr_sample_s1;
  reg [ML_BLOCK_SAMPLE_BITS-1:0] corr_index_s1;
  reg corr_last_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid_s1 <= 1'b0;
    end else begin
      corr_valid_s1 <= eng_sample_valid;
    end
  end

  always @(posedge clk) begin
    corr_sample_s1 <= eng_sample_data;
    corr_index_s1  <= eng_sample_index;
    corr_last_s1   <= eng_sample_last;
  end

  wire [QUADRANT_BITS-1:0] nco_quadrant_s2;
  wire [REPLICA_TOP_BITS-1:0] nco_fraction_s2;
  wire [REPLICA_TOP_BITS-1:0] nco_dither_s2;
  wire nco_advance_s2;
  wire [ML_NCO_BITS-1:0] nco_phase;
  wire [ML_NCO_BITS-1:0] nco_cycles;
  wire [ML_NCO_BITS-1:0] nco_fraction;
  wire [ML_NCO_BITS-1:0] nco_chip_count;
  wire [ML_NCO_BITS-1:0] nco_carrier_rate;
  wire [ML_NCO_BITS-1:0] nco_code_rate;
  wire [ML_NCO_BITS-1:0] nco_step_rate;
  wire [ML_NCO_BITS-1:0] nco_dither_state;

  ml_corr_nco u_nco (
      .clk             (clk),
      .rst_n           (rst_n),
      .nco_load_valid  (eng_load_valid),
      .nco_load_index  (eng_load_index),
      .nco_load_data   (eng_load_data),
      .nco_promote     (corr_promote),
      .nco_valid_s1    (corr_valid_s1),
      .nco_quadrant_s2 (nco_quadrant_s2),
      .nco_fraction_s2 (nco_fraction_s2),
      .nco_dither_s2   (nco_dither_s2),
      .nco_advance_s2  (nco_advance_s2),
      .nco_phase       (nco_phase),
      .nco_cycles      (nco_cycles),
      .nco_fraction    (nco_fraction),
      .nco_chip_count  (nco_chip_count),
      .nco_carrier_rate(nco_carrier_rate),
      .nco_code_rate   (nco_code_rate),
      .nco_step_rate   (nco_step_rate),
      .nco_dither_state(nco_dither_state)
  );

  // STAGE 1: SAMPLE MARKS
  wire [ML_SAMPLE_PART_BITS-1:0] sample_i_s1 = corr_sample_s1[ML_SAMPLE_BITS-1-:ML_SAMPLE_PART_BITS];
  wire [ML_SAMPLE_PART_BITS-1:0] sample_q_s1 = corr_sample_s1[ML_SAMPLE_PART_BITS-1:0];
  wire marked_s1 = sample_i_s1 == MARK_I_CODE;

  reg corr_valid_s2;
  reg corr_gap_s2;
  reg corr_blank_s2;
  reg [ML_SAMPLE_BITS-1:0] corr_sample_s2;
  reg [ML_BLOCK_SAMPLE_BITS-1:0] corr_index_s2;
  reg corr_last_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid_s2 <= 1'b0;
    end else begin
      corr_valid_s2 <= corr_valid_s1;
    end
  end

  always @(posedge clk) begin
    corr_gap_s2    <= marked_s1 && sample_q_s1 == MARK_Q_GAP_CODE;
    corr_blank_s2  <= marked_s1 && sample_q_s1 == MARK_Q_BLANK_CODE;
    corr_sample_s2 <= corr_sample_s1;
    corr_index_s2  <= corr_index_s1;
    corr_last_s2   <= corr_last_s1;
  end

  // STAGE 2: CODE GENERATOR
  wire [ML_WINDOW_BITS-1:0] cgen_window;
  wire [ML_MS_CHIP_BITS-1:0] cgen_ms_chip;
  wire cgen_parity;
  wire [ML_SEC_INDEX_BITS-1:0] cgen_sec_index0;
  wire [ML_SEC_INDEX_BITS-1:0] cgen_sec_index1;
  wire cgen_cl_install;
  wire corr_cl_armed;
  wire [ML_CTX_WORD_BITS-1:0] cgen_code_word;
  wire [ML_WINDOW_BITS-1:0] cgen_window_store;
  wire [ML_WINDOW_CHIPS-1:0] cgen_tmboc;
  wire [2*MODULATION_BITS-1:0] cgen_modulation;
  wire cgen_weil_ready;
  wire cgen_table_read;
  wire [TABLE_ROW_BITS-1:0] cgen_table_row;
  wire [TABLE_ROW_WIDTH-1:0] table_read_data;
  wire [TABLE_ROW_WIDTH-1:0] table_head;

  ml_cgen #(
      .TABLE(TABLE)
  ) u_cgen (
      .clk              (clk),
      .rst_n            (rst_n),
      .profile_bus      (profile_bus),
      .cgen_load_valid  (eng_load_valid),
      .cgen_load_index  (eng_load_index),
      .cgen_load_data   (eng_load_data),
      .cgen_advance     (nco_advance_s2),
      .cgen_window      (cgen_window),
      .cgen_ms_chip     (cgen_ms_chip),
      .cgen_parity      (cgen_parity),
      .cgen_sec_index0  (cgen_sec_index0),
      .cgen_sec_index1  (cgen_sec_index1),
      .cgen_cl_armed    (corr_cl_armed),
      .cgen_cl_install  (cgen_cl_install),
      .cgen_code_word   (cgen_code_word),
      .cgen_window_store(cgen_window_store),
      .cgen_tmboc       (cgen_tmboc),
      .cgen_modulation  (cgen_modulation),
      .cgen_weil_ready  (cgen_weil_ready),
      .cgen_table_read  (cgen_table_read),
      .cgen_table_row   (cgen_table_row),
      .cgen_table_data  (table_read_data),
      .cgen_table_head  (table_head)
  );

  // CODE TABLE
  // Only the L1 engine holds the table. The other engines answer the page
  // with an error in the next cycle.
  generate
    if (TABLE != 0) begin : g_table
      ml_corr_table u_table (
          .clk                (clk),
          .rst_n              (rst_n),
          .table_reg_request  (table_reg_request),
          .ureg_write         (ureg_write),
          .ureg_address       (ureg_address),
          .ureg_write_data    (ureg_write_data),
          .table_reg_done     (table_reg_done),
          .table_reg_error    (table_reg_error),
          .table_reg_read_data(table_reg_read_data),
          .table_busy         (table_busy),
          .table_engine_read  (cgen_table_read),
          .table_engine_row   (cgen_table_row),
          .table_read_data    (table_read_data),
          .table_head         (table_head)
      );
    end else begin : g_no_table
      reg corr_table_done;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          corr_table_done <= 1'b0;
        end else begin
          corr_table_done <= table_reg_request;
        end
      end

      assign table_reg_done = corr_table_done;
      assign table_reg_error = corr_table_done;
      assign table_reg_read_data = {ML_AXIL_DATA_BITS{1'b0}};
      assign table_read_data = {TABLE_ROW_WIDTH{1'b0}};
      assign table_head = {TABLE_ROW_WIDTH{1'b0}};

      wire unused_table_page = &{
        1'b0, ureg_write, ureg_address, ureg_write_data, table_busy, cgen_table_read, cgen_table_row
      };
    end
  endgenerate

  // STAGE 2: CARRIER WIPE-OFF AND DITHER
  wire [WIPE_BITS-1:0] wiped_i_s2;
  wire [WIPE_BITS-1:0] wiped_q_s2;
  wire [BASE_BITS-1:0] base_s2;

  ml_corr_wipe u_wipe (
      .corr_sample_s2   (corr_sample_s2),
      .corr_dither_shift(corr_dither_shift),
      .nco_quadrant_s2  (nco_quadrant_s2),
      .nco_fraction_s2  (nco_fraction_s2),
      .nco_dither_s2    (nco_dither_s2),
      .wiped_i_s2       (wiped_i_s2),
      .wiped_q_s2       (wiped_q_s2),
      .base_s2          (base_s2)
  );

  // DUMP BOOKKEEPING
  wire epoch_s2;
  wire [ML_DUMP_MS_BITS-1:0] corr_dump_ms;
  wire [ML_COUNT_SAT_BITS-1:0] corr_gap_count;
  wire [ML_COUNT_SAT_BITS-1:0] corr_blank_count;
  wire [ML_BLOCK_TAG_BITS-1:0] corr_epoch_count;
  wire corr_started;
  wire corr_late;
  wire corr_replaced;
  wire corr_overrun;
  wire corr_cl_mark;

  // STAGE 2: SHARED PIPELINE
  reg corr_valid_s3;
  reg corr_gap_s3;
  reg corr_blank_s3;
  reg corr_dump_s3;
  reg [ML_BLOCK_SAMPLE_BITS-1:0] corr_index_s3;
  reg corr_last_s3;
  reg [WIPE_BITS-1:0] corr_wiped_i_s3;
  reg [WIPE_BITS-1:0] corr_wiped_q_s3;
  reg [BASE_BITS-1:0] corr_base_s3;
  reg [ML_WINDOW_BITS-1:0] corr_window_s3;
  reg [ML_WINDOW_CHIPS-1:0] corr_tmboc_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid_s3 <= 1'b0;
      corr_dump_s3  <= 1'b0;
    end else begin
      corr_valid_s3 <= corr_valid_s2;
      corr_dump_s3  <= corr_valid_s2 && epoch_s2;
    end
  end

  always @(posedge clk) begin
    corr_gap_s3     <= corr_gap_s2;
    corr_blank_s3   <= corr_blank_s2;
    corr_index_s3   <= corr_index_s2;
    corr_last_s3    <= corr_last_s2;
    corr_wiped_i_s3 <= wiped_i_s2;
    corr_wiped_q_s3 <= wiped_q_s2;
    corr_base_s3    <= base_s2;
    corr_window_s3  <= cgen_window;
    corr_tmboc_s3   <= cgen_tmboc;
  end

  // STAGE 3: SHARED PIPELINE
  reg corr_valid_s4;
  reg corr_accumulate_s4;
  reg corr_gap_s4;
  reg corr_blank_s4;
  reg corr_dump_s4;
  reg [ML_BLOCK_SAMPLE_BITS-1:0] corr_index_s4;
  reg corr_last_s4;
  reg [WIPE_BITS-1:0] corr_wiped_i_s4;
  reg [WIPE_BITS-1:0] corr_wiped_q_s4;
  reg [ML_WINDOW_BITS-1:0] corr_window_s4;
  reg [ML_WINDOW_CHIPS-1:0] corr_tmboc_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid_s4      <= 1'b0;
      corr_accumulate_s4 <= 1'b0;
      corr_dump_s4       <= 1'b0;
    end else begin
      corr_valid_s4      <= corr_valid_s3;
      corr_accumulate_s4 <= corr_valid_s3 && !corr_gap_s3 && !corr_blank_s3;
      corr_dump_s4       <= corr_dump_s3;
    end
  end

  always @(posedge clk) begin
    corr_gap_s4     <= corr_gap_s3;
    corr_blank_s4   <= corr_blank_s3;
    corr_index_s4   <= corr_index_s3;
    corr_last_s4    <= corr_last_s3;
    corr_wiped_i_s4 <= corr_wiped_i_s3;
    corr_wiped_q_s4 <= corr_wiped_q_s3;
    corr_window_s4  <= corr_window_s3;
    corr_tmboc_s4   <= corr_tmboc_s3;
  end

  // STAGE 4: SHARED PIPELINE
  reg corr_valid_s5;
  reg corr_accumulate_s5;
  reg corr_gap_s5;
  reg corr_blank_s5;
  reg corr_dump_s5;
  reg [ML_BLOCK_SAMPLE_BITS-1:0] corr_index_s5;
  reg corr_last_s5;
  reg [WIPE_BITS-1:0] corr_wiped_i_s5;
  reg [WIPE_BITS-1:0] corr_wiped_q_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid_s5      <= 1'b0;
      corr_accumulate_s5 <= 1'b0;
      corr_dump_s5       <= 1'b0;
    end else begin
      corr_valid_s5      <= corr_valid_s4;
      corr_accumulate_s5 <= corr_accumulate_s4;
      corr_dump_s5       <= corr_dump_s4;
    end
  end

  always @(posedge clk) begin
    corr_gap_s5     <= corr_gap_s4;
    corr_blank_s5   <= corr_blank_s4;
    corr_index_s5   <= corr_index_s4;
    corr_last_s5    <= corr_last_s4;
    corr_wiped_i_s5 <= corr_wiped_i_s4;
    corr_wiped_q_s5 <= corr_wiped_q_s4;
  end

  // STAGE 5: SHARED PIPELINE
  reg corr_valid_s6;
  reg corr_gap_s6;
  reg corr_blank_s6;
  reg corr_dump_s6;
  reg [ML_BLOCK_SAMPLE_BITS-1:0] corr_index_s6;
  reg corr_last_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid_s6 <= 1'b0;
      corr_dump_s6  <= 1'b0;
    end else begin
      corr_valid_s6 <= corr_valid_s5;
      corr_dump_s6  <= corr_dump_s5;
    end
  end

  always @(posedge clk) begin
    corr_gap_s6   <= corr_valid_s5 && corr_gap_s5;
    corr_blank_s6 <= corr_valid_s5 && corr_blank_s5;
    corr_index_s6 <= corr_index_s5;
    corr_last_s6  <= corr_last_s5;
  end

  // CORRELATORS
  wire [ML_CORRELATORS*ML_ACC_BITS-1:0] acc_i;
  wire [ML_CORRELATORS*ML_ACC_BITS-1:0] acc_q;
  wire [ML_CORRELATORS*ML_ACC_BITS-1:0] sum_i;
  wire [ML_CORRELATORS*ML_ACC_BITS-1:0] sum_q;

  generate
    for (lane = 0; lane < ML_CORRELATORS; lane = lane + 1) begin : g_lane
      ml_corr_lane #(
          .LANE      (lane),
          .SUBCARRIER(TABLE)
      ) u_lane (
          .clk               (clk),
          .lane_load_valid   (eng_load_valid),
          .lane_load_index   (eng_load_index),
          .lane_load_data    (eng_load_data),
          .lane_clear        (eng_activate),
          .lane_gate         (corr_gate),
          .lane_modulation   (cgen_modulation),
          .lane_base_s3      (corr_base_s3),
          .lane_window_s4    (corr_window_s4),
          .lane_tmboc_s4     (corr_tmboc_s4),
          .lane_in_phase_s5  (corr_wiped_i_s5),
          .lane_quadrature_s5(corr_wiped_q_s5),
          .lane_accumulate_s5(corr_accumulate_s5),
          .lane_valid_s6     (corr_valid_s6),
          .lane_dump_s6      (corr_dump_s6),
          .lane_acc_i        (acc_i[lane*ML_ACC_BITS+:ML_ACC_BITS]),
          .lane_acc_q        (acc_q[lane*ML_ACC_BITS+:ML_ACC_BITS]),
          .lane_sum_i        (sum_i[lane*ML_ACC_BITS+:ML_ACC_BITS]),
          .lane_sum_q        (sum_q[lane*ML_ACC_BITS+:ML_ACC_BITS])
      );
    end
  endgenerate

  // DUMP RECORD
  wire dump_now = corr_valid_s6 && corr_dump_s6;
  wire [ML_RECORD_BITS-1:0] dump_record;

  ml_corr_record #(
      .BAND(BAND)
  ) u_record (
      .clk              (clk),
      .rst_n            (rst_n),
      .eng_slot_start   (eng_slot_start),
      .eng_block_tag    (eng_block[ML_BLOCK_TAG_BITS-1:0]),
      .eng_activate     (eng_activate),
      .eng_replaced     (eng_replaced),
      .eng_overrun      (eng_overrun),
      .eng_load_valid   (eng_load_valid),
      .eng_load_index   (eng_load_index),
      .eng_load_data    (eng_load_data),
      .corr_channel     (corr_channel),
      .corr_generation  (corr_generation),
      .corr_block       (corr_block),
      .corr_dump_period (corr_dump_period),
      .corr_promote     (corr_promote),
      .corr_promote_late(corr_promote_late),
      .nco_advance_s2   (nco_advance_s2),
      .cgen_window      (cgen_window),
      .cgen_cl_install  (cgen_cl_install),
      .corr_valid_s6    (corr_valid_s6),
      .corr_gap_s6      (corr_gap_s6),
      .corr_blank_s6    (corr_blank_s6),
      .corr_index_s6    (corr_index_s6),
      .corr_last_s6     (corr_last_s6),
      .dump_now         (dump_now),
      .sum_i            (sum_i),
      .sum_q            (sum_q),
      .epoch_s2         (epoch_s2),
      .corr_dump_ms     (corr_dump_ms),
      .corr_gap_count   (corr_gap_count),
      .corr_blank_count (corr_blank_count),
      .corr_epoch_count (corr_epoch_count),
      .corr_started     (corr_started),
      .corr_late        (corr_late),
      .corr_replaced    (corr_replaced),
      .corr_overrun     (corr_overrun),
      .corr_cl_armed    (corr_cl_armed),
      .corr_cl_mark     (corr_cl_mark),
      .dump_record      (dump_record)
  );

  ml_corr_dump u_dump (
      .clk                (clk),
      .rst_n              (rst_n),
      .dump_capture       (dump_now),
      .dump_record        (dump_record),
      .dump_record_raw_log(corr_raw_log),
      .dump_valid         (dump_valid),
      .dump_beat          (dump_beat),
      .dump_data          (dump_data),
      .dump_raw_log       (dump_raw_log)
  );

  // CONTEXT STORE
  function [CTX_ACC_BITS_PER_WORD-1:0] accumulator_pair;
    input integer pair;
    begin
      accumulator_pair = {
        acc_q[(2*pair+1)*ML_ACC_BITS+:ML_ACC_BITS],
        acc_i[(2*pair+1)*ML_ACC_BITS+:ML_ACC_BITS],
        acc_q[(2*pair)*ML_ACC_BITS+:ML_ACC_BITS],
        acc_i[(2*pair)*ML_ACC_BITS+:ML_ACC_BITS]
      };
    end
  endfunction

  wire [ML_CTX_WORD_BITS-1:0] store_phase = {nco_chip_count, nco_fraction, nco_cycles, nco_phase};
  wire [ML_CTX_WORD_BITS-1:0] store_rate = {
    corr_late,
    corr_started,
    corr_dump_ms,
    cgen_window_store,
    nco_dither_state,
    nco_code_rate,
    nco_carrier_rate
  };
  wire [ML_CTX_WORD_BITS-1:0] store_code = cgen_code_word;
  wire [ML_CTX_WORD_BITS-1:0] store_acc0 = {
    cgen_parity, cgen_sec_index0, cgen_ms_chip, accumulator_pair(0)
  };
  wire [ML_CTX_WORD_BITS-1:0] store_acc1 = {corr_blank_count, corr_gap_count, accumulator_pair(1)};
  wire [ML_CTX_WORD_BITS-1:0] store_acc2 = {
    1'b0, corr_cl_mark, corr_overrun, corr_replaced, corr_epoch_count, accumulator_pair(2)
  };
  wire [ML_CTX_WORD_BITS-1:0] store_acc3 = {
    corr_block[CTX_LAST_BLOCK_BITS-1:0], cgen_sec_index1, accumulator_pair(3)
  };

  reg [ML_CTX_WORD_BITS-1:0] store_word;
  reg [ML_CTX_WORD_BITS-1:0] corr_store_data;

  always @(*) begin
    case (eng_store_index)
      WORD_PHASE: store_word = store_phase;
      WORD_RATE: store_word = store_rate;
      WORD_CODE: store_word = store_code;
      WORD_ACC0: store_word = store_acc0;
      WORD_ACC1: store_word = store_acc1;
      WORD_ACC2: store_word = store_acc2;
      WORD_ACC3: store_word = store_acc3;
      default: store_word = {ML_CTX_WORD_BITS{1'b0}};
    endcase
  end

  always @(posedge clk) begin
    if (eng_store_request) begin
      corr_store_data <= store_word;
    end
  end

  assign eng_store_data = corr_store_data;

  // MEASUREMENT CAPTURE
  // The fraction and phase are taken before the advance of the latch sample in
  // stage 1. The chip count and whole cycles lag one stage behind them, so in
  // stage 2 they still hold the values from before that advance.
  reg corr_latch_slot;
  reg [ML_BLOCK_SAMPLE_BITS-1:0] corr_latch_position;
  reg corr_capture_s2;
  reg [ML_NCO_BITS-1:0] corr_capture_phase_s2;
  reg [ML_NCO_BITS-1:0] corr_capture_fraction_s2;

  wire capture_hit_s1 = corr_valid_s1 && corr_latch_slot && corr_index_s1 == corr_latch_position;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_latch_slot <= 1'b0;
      corr_capture_s2 <= 1'b0;
    end else begin
      if (eng_slot_start) begin
        corr_latch_slot <= latch_armed && latch_block == eng_block;
      end
      corr_capture_s2 <= capture_hit_s1;
    end
  end

  always @(posedge clk) begin
    if (eng_slot_start) begin
      corr_latch_position <= latch_position;
    end
    if (capture_hit_s1) begin
      corr_capture_phase_s2    <= nco_phase;
      corr_capture_fraction_s2 <= nco_fraction;
    end
  end

  assign capture_valid = corr_capture_s2;
  assign capture_channel = corr_channel;
  assign capture_generation = corr_generation;
  assign capture_data[CAPTURE_CHIPS_LSB+:ML_NCO_BITS] = nco_chip_count;
  assign capture_data[CAPTURE_FRACTION_LSB+:ML_NCO_BITS] = corr_capture_fraction_s2;
  assign capture_data[CAPTURE_WHOLE_LSB+:ML_NCO_BITS] = nco_cycles;
  assign capture_data[CAPTURE_PHASE_LSB+:ML_NCO_BITS] = corr_capture_phase_s2;

  // The rate added per sample and the prime state are watched by the bound
  // checker only.
  wire unused_checker = &{1'b0, nco_step_rate, cgen_weil_ready};

  // DRAIN
  assign eng_drained = !(eng_sample_valid || corr_valid_s1 || corr_valid_s2 || corr_valid_s3 ||
                         corr_valid_s4 || corr_valid_s5 || corr_valid_s6);

endmodule
