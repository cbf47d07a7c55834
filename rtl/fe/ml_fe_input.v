// Shared sample input: input FIFO, slot counter and pacing for the three bands.
module ml_fe_input (
    clk_sample,
    rst_sample_n,
    clk,
    rst_n,
    rst_core_n,
    rf_l1_i,
    rf_l1_q,
    rf_l2_i,
    rf_l2_q,
    rf_l5_i,
    rf_l5_q,
    fe_slot_phase,
    fe_input_valid,
    fe_input_data,
    fe_input_gap,
    fe_input_index,
    fe_block,
    fe_block_boundary,
    fe_running,
    fe_start_index,
    fe_gap_count,
    fe_slip_count,
    fe_restart_count,
    fe_stream_event
);

  `include "ml_sizes.vh"
  `include "ml_fe.vh"

  input wire clk_sample;
  input wire rst_sample_n;
  input wire clk;
  input wire rst_n;
  input wire rst_core_n;
  input wire [ML_RF_BITS-1:0] rf_l1_i;
  input wire [ML_RF_BITS-1:0] rf_l1_q;
  input wire [ML_RF_BITS-1:0] rf_l2_i;
  input wire [ML_RF_BITS-1:0] rf_l2_q;
  input wire [ML_RF_BITS-1:0] rf_l5_i;
  input wire [ML_RF_BITS-1:0] rf_l5_q;
  output reg [ML_SLOT_PHASE_BITS-1:0] fe_slot_phase;
  output reg fe_input_valid;
  output reg [FE_FIFO_ENTRY_BITS-1:0] fe_input_data;
  output reg fe_input_gap;
  output reg [ML_INDEX_BITS-1:0] fe_input_index;
  output wire [ML_INDEX_BITS-1:0] fe_block;
  output reg fe_block_boundary;
  output reg fe_running;
  output reg [ML_INDEX_BITS-1:0] fe_start_index;
  output reg [ML_INDEX_BITS-1:0] fe_gap_count;
  output reg [ML_INDEX_BITS-1:0] fe_slip_count;
  output reg [ML_INDEX_BITS-1:0] fe_restart_count;
  output reg fe_stream_event;

  localparam [ML_SLOT_PHASE_BITS-1:0] FE_PHASE_LAST = ML_SLOT_CYCLES[ML_SLOT_PHASE_BITS-1:0] - 1'b1;
  localparam [ML_SLOT_PHASE_BITS-1:0] FE_PHASE_BOUNDARY = FE_PHASE_LAST - 1'b1;
  localparam [FE_FIFO_PTR_BITS-1:0] FE_LEVEL_START = ML_INPUT_FIFO_START[FE_FIFO_PTR_BITS-1:0];
  localparam [FE_FIFO_PTR_BITS-1:0] FE_LEVEL_HIGH = ML_INPUT_FIFO_HIGH[FE_FIFO_PTR_BITS-1:0];

  function [ML_INDEX_BITS-1:0] saturating_increment;
    input [ML_INDEX_BITS-1:0] count;
    begin
      saturating_increment = (&count) ? count : count + 1'b1;
    end
  endfunction

  wire fe_write_rst_n;
  reg fe_writing;
  wire fe_writing_core;
  wire fe_flush;
  wire [FE_FIFO_PTR_BITS-1:0] fe_fifo_level;
  wire [FE_FIFO_ENTRY_BITS-1:0] fe_fifo_data;
  wire fe_slot_last;
  wire fe_level_started;
  wire fe_level_empty;
  wire fe_level_high;
  wire fe_decide;
  wire fe_start;
  wire fe_gap_slot;
  wire fe_fifo_read;
  wire fe_fifo_skip;
  wire [ML_INDEX_BITS-1:0] fe_index_next;

  // RESET BRIDGES
  // The write side is held in reset while the core is. The two resets are
  // combined ahead of the synchronizer so that assertion stays asynchronous.
  ml_reset_sync u_write_reset_sync (
      .clk        (clk_sample),
      .rst_async_n(rst_sample_n & rst_core_n),
      .rst_sync_n (fe_write_rst_n)
  );

  // A sample-domain reset flushes the read side at core edges only, because an
  // asynchronous clear would race the slot outputs and counters. The flush
  // comes from a flop on the write-side reset, so that the reset net is not
  // also synchronizer data, and it ends with the first write.
  always @(posedge clk_sample or negedge fe_write_rst_n) begin
    if (!fe_write_rst_n) begin
      fe_writing <= 1'b0;
    end else begin
      fe_writing <= 1'b1;
    end
  end

  ml_sync #(
      .WIDTH      (1),
      .STAGES     (FE_SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_flush_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_in (fe_writing),
      .sync_out(fe_writing_core)
  );

  assign fe_flush = !fe_writing_core;

  // INPUT FIFO
  ml_fe_fifo u_fifo (
      .clk_sample    (clk_sample),
      .fe_write_rst_n(fe_write_rst_n),
      .fe_write_data ({rf_l5_i, rf_l5_q, rf_l2_i, rf_l2_q, rf_l1_i, rf_l1_q}),
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_fifo_flush (fe_flush),
      .fe_fifo_read  (fe_fifo_read),
      .fe_fifo_skip  (fe_fifo_skip),
      .fe_fifo_level (fe_fifo_level),
      .fe_fifo_data  (fe_fifo_data)
  );

  // SLOT COUNTER
  assign fe_slot_last = fe_slot_phase == FE_PHASE_LAST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_slot_phase <= {ML_SLOT_PHASE_BITS{1'b0}};
    end else if (fe_slot_last) begin
      fe_slot_phase <= {ML_SLOT_PHASE_BITS{1'b0}};
    end else begin
      fe_slot_phase <= fe_slot_phase + 1'b1;
    end
  end

  // PACING
  // One decision a slot, in its last cycle, for all three bands together. No
  // decision is taken during a flush, because the level can come from a
  // pointer caught mid-reset in its first cycle.
  assign fe_decide = fe_slot_last && !fe_flush;
  assign fe_level_started = fe_fifo_level >= FE_LEVEL_START;
  assign fe_level_empty = fe_fifo_level == {FE_FIFO_PTR_BITS{1'b0}};
  assign fe_level_high = fe_fifo_level > FE_LEVEL_HIGH;
  assign fe_start = fe_decide && !fe_running && fe_level_started;
  assign fe_gap_slot = fe_decide && fe_running && fe_level_empty;
  assign fe_fifo_skip = fe_decide && fe_running && fe_level_high;
  assign fe_fifo_read = fe_start || (fe_decide && fe_running && !fe_level_empty);
  assign fe_index_next = fe_input_index + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_running <= 1'b0;
    end else if (fe_flush) begin
      fe_running <= 1'b0;
    end else if (fe_start) begin
      fe_running <= 1'b1;
    end
  end

  // SLOT OUTPUTS
  // Slot 0 starts in the first cycle after reset, so fe_input_valid leaves
  // reset high.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_input_valid <= 1'b1;
      fe_input_gap <= 1'b1;
      fe_input_index <= {ML_INDEX_BITS{1'b0}};
      fe_block_boundary <= 1'b0;
      fe_stream_event <= 1'b0;
    end else begin
      fe_input_valid <= fe_slot_last;
      fe_block_boundary <= fe_slot_phase == FE_PHASE_BOUNDARY &&
          (&fe_input_index[FE_BLOCK_INPUT_BITS-1:0]);
      fe_stream_event <= fe_gap_slot || fe_fifo_skip;
      if (fe_slot_last) begin
        fe_input_gap   <= !fe_fifo_read;
        fe_input_index <= fe_index_next;
      end
    end
  end

  always @(posedge clk) begin
    if (fe_fifo_read) begin
      fe_input_data <= fe_fifo_data;
    end
  end

  assign fe_block = {
    {FE_BLOCK_INPUT_BITS{1'b0}}, fe_input_index[ML_INDEX_BITS-1:FE_BLOCK_INPUT_BITS]
  };

  // STREAM COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_start_index <= {ML_INDEX_BITS{1'b0}};
      fe_gap_count <= {ML_INDEX_BITS{1'b0}};
      fe_slip_count <= {ML_INDEX_BITS{1'b0}};
      fe_restart_count <= {ML_INDEX_BITS{1'b0}};
    end else begin
      if (fe_start) begin
        fe_start_index   <= fe_index_next;
        fe_restart_count <= saturating_increment(fe_restart_count);
      end
      if (fe_gap_slot) begin
        fe_gap_count <= saturating_increment(fe_gap_count);
      end
      if (fe_fifo_skip) begin
        fe_slip_count <= saturating_increment(fe_slip_count);
      end
    end
  end

endmodule
