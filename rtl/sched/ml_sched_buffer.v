// Two-block sample buffer of one band with its block bookkeeping.
module ml_sched_buffer (
    clk,
    rst_n,
    track_valid,
    track_sample,
    track_index,
    sched_seq_buffer_read,
    sched_seq_buffer_address,
    sched_seq_pass_accept,
    sched_seq_pass_release,
    sched_buf_word,
    sched_buf_pass_request,
    sched_buf_pass_block,
    sched_buf_ending,
    sched_buf_drop,
    sched_overrun_count,
    sched_overrun_event
);

  `include "ml_sizes.vh"

  input wire clk;
  input wire rst_n;
  input wire track_valid;
  input wire [ML_SAMPLE_BITS-1:0] track_sample;
  input wire [ML_INDEX_BITS-1:0] track_index;
  input wire sched_seq_buffer_read;
  input wire [ML_BUFFER_ADDR_BITS-1:0] sched_seq_buffer_address;
  input wire sched_seq_pass_accept;
  input wire sched_seq_pass_release;
  output wire [ML_BUFFER_WORD_BITS-1:0] sched_buf_word;
  output wire sched_buf_pass_request;
  output wire [ML_INDEX_BITS-1:0] sched_buf_pass_block;
  output wire sched_buf_ending;
  output wire sched_buf_drop;
  output wire [ML_AXIL_DATA_BITS-1:0] sched_overrun_count;
  output wire sched_overrun_event;

  localparam [1:0] WORD_LAST_LANE = 2'd3;
  localparam integer HALF_WORD_BITS = ML_BUFFER_ADDR_BITS - 1;
  localparam [ML_BLOCK_SAMPLE_BITS-1:0] POSITION_LAST = {ML_BLOCK_SAMPLE_BITS{1'b1}};
  localparam [ML_BLOCK_SAMPLE_BITS-1:0] POSITION_BEFORE_LAST = POSITION_LAST - 1'b1;
  localparam [HALF_WORD_BITS-1:0] WORD_LAST = {HALF_WORD_BITS{1'b1}};

  // INPUT SAMPLE
  wire [ML_BLOCK_SAMPLE_BITS-1:0] sched_buf_position = track_index[ML_BLOCK_SAMPLE_BITS-1:0];
  wire sched_buf_half = track_index[ML_BLOCK_SAMPLE_BITS];
  wire [ML_INDEX_BITS-1:0] sched_buf_block = {
    {ML_BLOCK_SAMPLE_BITS{1'b0}}, track_index[ML_INDEX_BITS-1:ML_BLOCK_SAMPLE_BITS]
  };
  wire [1:0] sched_buf_lane = sched_buf_position[1:0];

  reg [1:0] sched_buf_full;  // half holds a block not yet released by its pass
  reg sched_buf_fill;  // the block being received is written
  reg [ML_BUFFER_WORD_BITS-1:0] sched_buf_hold;
  reg sched_buf_pending;
  reg sched_buf_pending_last;
  reg [ML_BUFFER_ADDR_BITS-1:0] sched_buf_write_address;
  reg sched_buf_ready;
  reg [ML_INDEX_BITS-1:0] sched_buf_ready_block;
  reg sched_buf_pass_half;
  reg sched_buf_ending_r;
  reg [31:0] sched_buf_overruns;
  reg sched_buf_overrun_pulse;
  reg sched_buf_read_s1;
  reg [ML_BUFFER_WORD_BITS-1:0] sched_buf_word_s2;

  wire sched_buf_first = track_valid && sched_buf_position == 0;
  wire sched_buf_held = sched_buf_full[sched_buf_half];
  wire sched_buf_dropping = sched_buf_first && sched_buf_held;
  wire sched_buf_fill_next = sched_buf_first ? !sched_buf_held : sched_buf_fill;
  wire sched_buf_store = track_valid && sched_buf_fill_next;

  // The engine reads at most one word in four cycles, so a pending word is
  // written at the latest one cycle after it is complete.
  wire sched_buf_write = sched_buf_pending && !sched_seq_buffer_read;
  wire sched_buf_complete = sched_buf_write && sched_buf_pending_last;

  // HOLDING REGISTER AND WRITE
  always @(posedge clk) begin
    if (sched_buf_store) begin
      sched_buf_hold[ML_SAMPLE_BITS*sched_buf_lane+:ML_SAMPLE_BITS] <= track_sample;
    end
    if (sched_buf_store && sched_buf_lane == WORD_LAST_LANE) begin
      sched_buf_write_address <= {sched_buf_half, sched_buf_position[ML_BLOCK_SAMPLE_BITS-1:2]};
      sched_buf_pending_last  <= sched_buf_position[ML_BLOCK_SAMPLE_BITS-1:2] == WORD_LAST;
    end
    if (sched_buf_store && sched_buf_position == POSITION_LAST) begin
      sched_buf_ready_block <= sched_buf_block;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_buf_pending <= 1'b0;
      sched_buf_fill <= 1'b0;
    end else begin
      if (sched_buf_store && sched_buf_lane == WORD_LAST_LANE) begin
        sched_buf_pending <= 1'b1;
      end else if (sched_buf_write) begin
        sched_buf_pending <= 1'b0;
      end
      if (track_valid) begin
        sched_buf_fill <= sched_buf_fill_next;
      end
    end
  end

  // HALVES AND PASS REQUESTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_buf_full <= 2'b00;
      sched_buf_ready <= 1'b0;
      sched_buf_pass_half <= 1'b0;
      sched_buf_ending_r <= 1'b0;
    end else begin
      if (sched_seq_pass_release) begin
        sched_buf_full[sched_buf_pass_half] <= 1'b0;
      end
      if (sched_buf_complete) begin
        sched_buf_full[sched_buf_write_address[ML_BUFFER_ADDR_BITS-1]] <= 1'b1;
      end

      if (sched_buf_complete) begin
        sched_buf_ready <= 1'b1;
      end else if (sched_seq_pass_accept) begin
        sched_buf_ready <= 1'b0;
      end
      if (sched_seq_pass_accept) begin
        sched_buf_pass_half <= sched_buf_ready_block[0];
      end

      if (track_valid && sched_buf_position == POSITION_BEFORE_LAST) begin
        sched_buf_ending_r <= 1'b1;
      end else if (sched_buf_complete || (track_valid && !sched_buf_fill_next)) begin
        sched_buf_ending_r <= 1'b0;
      end
    end
  end

  // OVERRUNS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_buf_overruns <= 32'd0;
      sched_buf_overrun_pulse <= 1'b0;
    end else begin
      sched_buf_overrun_pulse <= sched_buf_dropping;
      if (sched_buf_dropping && sched_buf_overruns != 32'hFFFF_FFFF) begin
        sched_buf_overruns <= sched_buf_overruns + 32'd1;
      end
    end
  end

  // SRAM
  wire [ML_BUFFER_WORD_BITS-1:0] sched_buf_ram_read_data;

  ml_ram_sp #(
      .WIDTH(ML_BUFFER_WORD_BITS),
      .DEPTH(ML_BUFFER_WORDS)
  ) u_buffer_ram (
      .clk           (clk),
      .ram_enable    (sched_seq_buffer_read || sched_buf_pending),
      .ram_write     (sched_buf_write),
      .ram_address   (sched_seq_buffer_read ? sched_seq_buffer_address : sched_buf_write_address),
      .ram_write_data(sched_buf_hold),
      .ram_read_data (sched_buf_ram_read_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_buf_read_s1 <= 1'b0;
    end else begin
      sched_buf_read_s1 <= sched_seq_buffer_read;
    end
  end

  always @(posedge clk) begin
    if (sched_buf_read_s1) begin
      sched_buf_word_s2 <= sched_buf_ram_read_data;
    end
  end

  assign sched_buf_word = sched_buf_word_s2;
  assign sched_buf_pass_request = sched_buf_ready;
  assign sched_buf_pass_block = sched_buf_ready_block;
  assign sched_buf_ending = sched_buf_ending_r;
  assign sched_buf_drop = sched_buf_dropping;
  assign sched_overrun_count = sched_buf_overruns;
  assign sched_overrun_event = sched_buf_overrun_pulse;

endmodule
