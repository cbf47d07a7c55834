interface ml_eng_if (
    input logic clk,
    input logic rst_n
);
  // SLOT START
  logic                                                                eng_slot_start;
  logic        [                                                  4:0] eng_channel;
  logic        [                                                 31:0] eng_block;
  logic                                                                eng_activate;
  logic                                                                eng_pending;
  logic                                                                eng_replaced;
  logic                                                                eng_overrun;
  logic        [                                                  3:0] eng_generation;

  // CONTEXT LOAD AND STORE
  logic                                                                eng_load_valid;
  logic        [                                                  3:0] eng_load_index;
  logic        [                                                127:0] eng_load_data;
  logic                                                                eng_store_request;
  logic        [                                                  3:0] eng_store_index;
  logic        [                                                127:0] eng_store_data;

  // SAMPLES
  logic                                                                eng_sample_valid;
  logic        [                                                  7:0] eng_sample_data;
  logic        [                                                  8:0] eng_sample_index;
  logic                                                                eng_sample_last;
  logic                                                                eng_drained;
  logic                                                                eng_promoted;

  // DUMPS
  logic                                                                dump_valid;
  logic        [                                                  1:0] dump_beat;
  logic        [                                                127:0] dump_data;
  logic                                                                dump_raw_log;

  logic        [ml_model_pkg::ML_PROFILES*ml_model_pkg::PBUS_BITS-1:0] profile_bus;

  // TABLE PAGE OF THE L1 ENGINE
  logic                                                                table_reg_request;
  logic                                                                ureg_write;
  logic        [                                                 15:0] ureg_address;
  logic        [                                                 31:0] ureg_write_data;
  logic                                                                table_reg_done;
  logic                                                                table_reg_error;
  logic        [                                                 31:0] table_reg_read_data;
  logic                                                                table_busy;

  // MEASUREMENT LATCH
  logic                                                                latch_armed;
  logic        [                                                 31:0] latch_block;
  logic        [                                                  8:0] latch_position;
  logic                                                                capture_valid;
  logic        [                                                  4:0] capture_channel;
  logic        [                                                  3:0] capture_generation;
  logic        [                                                127:0] capture_data;
  logic        [                                                136:0] capture_queue      [ $];

  // MONITORS
  // Store data is taken the cycle after its request, dumps are assembled
  // from their beats and queued for the scoreboard.
  int unsigned                                                         promoted_pulses;
  logic                                                                store_pending_q;
  logic        [                                                  3:0] store_index_q;
  logic        [                                                127:0] stored_word        [10];
  int unsigned                                                         stored_count;
  logic        [                                                511:0] dump_assembly;
  int                                                                  next_beat;
  int unsigned                                                         beat_errors;
  logic        [                                                511:0] dump_queue         [ $];
  logic                                                                dump_raw_queue     [ $];

  always @(posedge clk) begin
    if (!rst_n) begin
      promoted_pulses <= 0;
      store_pending_q <= 1'b0;
      stored_count <= 0;
      next_beat <= 0;
      beat_errors <= 0;
    end else begin
      if (eng_promoted) promoted_pulses <= promoted_pulses + 1;
      store_pending_q <= eng_store_request;
      store_index_q   <= eng_store_index;
      if (store_pending_q) begin
        stored_word[store_index_q] <= eng_store_data;
        stored_count <= stored_count + 1;
      end
      if (dump_valid) begin
        if (int'(dump_beat) != next_beat) beat_errors <= beat_errors + 1;
        dump_assembly[128*dump_beat+:128] = dump_data;
        if (dump_beat == 2'd3) begin
          dump_queue.push_back(dump_assembly);
          dump_raw_queue.push_back(dump_raw_log);
          next_beat <= 0;
        end else begin
          next_beat <= int'(dump_beat) + 1;
        end
      end
    end
  end

  // Captures as {channel, generation, data}
  always @(posedge clk) begin
    if (rst_n && capture_valid)
      capture_queue.push_back({capture_channel, capture_generation, capture_data});
  end
endinterface
