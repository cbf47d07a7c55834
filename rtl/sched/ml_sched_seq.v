// Pass and slot sequencer driving the engine port of one band.
module ml_sched_seq (
    clk,
    rst_n,
    sched_hold,
    sched_buf_pass_request,
    sched_buf_pass_block,
    sched_buf_ending,
    sched_buf_word,
    sched_seq_pass_accept,
    sched_seq_pass_release,
    sched_seq_buffer_read,
    sched_seq_buffer_address,
    sched_chan_active,
    sched_chan_select_pending,
    sched_chan_select_replaced,
    sched_chan_select_overrun,
    sched_chan_select_activate,
    sched_chan_select_generation,
    sched_seq_activate,
    sched_seq_pass_tag,
    sched_seq_select,
    sched_seq_select_channel,
    sched_seq_store_done,
    sched_seq_channel,
    sched_seq_in_engine,
    sched_seq_ctx_read,
    sched_seq_ctx_write,
    sched_seq_ctx_address,
    sched_seq_window,
    sched_pass_start,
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
    eng_sample_valid,
    eng_sample_data,
    eng_sample_index,
    eng_sample_last,
    eng_drained,
    eng_store_request,
    eng_store_index
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_sched.vh"

  input wire clk;
  input wire rst_n;
  input wire sched_hold;
  input wire sched_buf_pass_request;
  input wire [ML_INDEX_BITS-1:0] sched_buf_pass_block;
  input wire sched_buf_ending;
  input wire [ML_BUFFER_WORD_BITS-1:0] sched_buf_word;
  output wire sched_seq_pass_accept;
  output wire sched_seq_pass_release;
  output wire sched_seq_buffer_read;
  output wire [ML_BUFFER_ADDR_BITS-1:0] sched_seq_buffer_address;
  input wire [ML_CHANNELS-1:0] sched_chan_active;
  input wire sched_chan_select_pending;
  input wire sched_chan_select_replaced;
  input wire sched_chan_select_overrun;
  input wire sched_chan_select_activate;
  input wire [ML_GENERATION_BITS-1:0] sched_chan_select_generation;
  output wire sched_seq_activate;
  output wire [ML_BLOCK_TAG_BITS-1:0] sched_seq_pass_tag;
  output wire sched_seq_select;
  output wire [ML_CHANNEL_BITS-1:0] sched_seq_select_channel;
  output wire sched_seq_store_done;
  output wire [ML_CHANNEL_BITS-1:0] sched_seq_channel;
  output wire sched_seq_in_engine;
  output wire sched_seq_ctx_read;
  output wire sched_seq_ctx_write;
  output wire [ML_CTX_ADDR_BITS-1:0] sched_seq_ctx_address;
  output wire sched_seq_window;
  output wire sched_pass_start;
  output wire eng_slot_start;
  output wire [ML_CHANNEL_BITS-1:0] eng_channel;
  output wire [ML_INDEX_BITS-1:0] eng_block;
  output wire [ML_GENERATION_BITS-1:0] eng_generation;
  output wire eng_activate;
  output wire eng_pending;
  output wire eng_replaced;
  output wire eng_overrun;
  output wire eng_load_valid;
  output wire [ML_CTX_INDEX_BITS-1:0] eng_load_index;
  output wire eng_sample_valid;
  output wire [ML_SAMPLE_BITS-1:0] eng_sample_data;
  output wire [ML_BLOCK_SAMPLE_BITS-1:0] eng_sample_index;
  output wire eng_sample_last;
  input wire eng_drained;
  output wire eng_store_request;
  output wire [ML_CTX_INDEX_BITS-1:0] eng_store_index;

  // The load reads the Weil lane and then words 0 to 9, and lasts long enough
  // for the engine to prime its table streams after word 5.
  localparam integer HALF_WORD_BITS = ML_BUFFER_ADDR_BITS - 1;
  localparam integer SLOT_LOAD_CYCLES = SEQ_LOAD_CYCLES;
  localparam [SEQ_COUNT_BITS-1:0] LOAD_LAST = SLOT_LOAD_CYCLES[SEQ_COUNT_BITS-1:0] - 1'b1;
  localparam [SEQ_COUNT_BITS-1:0] LOAD_READS = ML_CTX_WORDS[SEQ_COUNT_BITS-1:0] + 1'b1;
  localparam [SEQ_COUNT_BITS-1:0] BUFFER_FIRST_READ = SEQ_BUFFER_FIRST_READ[SEQ_COUNT_BITS-1:0];
  localparam [ML_CTX_INDEX_BITS-1:0] WEIL_INDEX = CTX_W_WEIL[ML_CTX_INDEX_BITS-1:0];
  localparam [ML_CTX_ADDR_BITS-1:0] WEIL_BASE = CTX_WEIL_BASE[ML_CTX_ADDR_BITS-1:0];
  localparam [SEQ_COUNT_BITS-1:0] STREAM_LAST = ML_BLOCK_SAMPLES[SEQ_COUNT_BITS-1:0] - 1'b1;
  localparam [SEQ_COUNT_BITS-1:0] STREAM_LAST_READ = STREAM_LAST - 10'd4;
  localparam [SEQ_COUNT_BITS-1:0] WINDOW_LAST = SEQ_WINDOW_LAST[SEQ_COUNT_BITS-1:0];
  localparam [SEQ_COUNT_BITS-1:0] STORE_LAST = SEQ_STORE_WORDS[SEQ_COUNT_BITS-1:0] - 1'b1;
  localparam [1:0] WORD_READ_PHASE = 2'd2;
  localparam [ML_CTX_INDEX_BITS-1:0] FIRST_DYNAMIC = CTX_FIRST_DYNAMIC[ML_CTX_INDEX_BITS-1:0];

  reg [SEQ_STATE_BITS-1:0] sched_seq_state;
  reg [SEQ_COUNT_BITS-1:0] sched_seq_count;
  reg [ML_CHANNEL_BITS-1:0] sched_seq_channel_r;
  reg sched_seq_started;  // a slot has run in this pass
  reg sched_seq_in_engine_r;
  reg [ML_CTX_ADDR_BITS-1:0] sched_seq_base;
  reg [ML_CTX_ADDR_BITS-1:0] sched_seq_load_address;
  reg [ML_INDEX_BITS-1:0] sched_seq_block;
  reg sched_seq_activate_r;
  reg [ML_GENERATION_BITS-1:0] sched_seq_generation;
  reg sched_seq_pending_r;
  reg sched_seq_replaced_r;
  reg sched_seq_overrun_r;
  reg sched_seq_load_s1;
  reg [ML_CTX_INDEX_BITS-1:0] sched_seq_load_index_s1;
  reg sched_seq_load_s2;
  reg [ML_CTX_INDEX_BITS-1:0] sched_seq_load_index_s2;
  reg sched_seq_store_s1;
  reg [ML_CTX_ADDR_BITS-1:0] sched_seq_store_address_s1;

  wire sched_seq_is_idle = sched_seq_state == SEQ_IDLE;
  wire sched_seq_is_load = sched_seq_state == SEQ_LOAD;
  wire sched_seq_is_stream = sched_seq_state == SEQ_STREAM;
  wire sched_seq_is_store = sched_seq_state == SEQ_STORE;

  // CHANNEL SELECTION
  // Channels are taken in ascending order, so a pass visits each once.
  wire [ML_CHANNELS-1:0] sched_seq_above = sched_seq_started ?
      ({ML_CHANNELS{1'b1}} << sched_seq_channel_r) << 1 : {ML_CHANNELS{1'b1}};
  wire [ML_CHANNELS-1:0] sched_seq_candidates = sched_chan_active & sched_seq_above;
  wire sched_seq_found = |sched_seq_candidates;
  wire sched_seq_at_boundary = sched_seq_state == SEQ_PASS || sched_seq_state == SEQ_LAST ||
      sched_seq_state == SEQ_HOLD;
  wire sched_seq_selecting = sched_seq_at_boundary && !sched_hold;
  wire sched_seq_select_now = sched_seq_selecting && sched_seq_found;
  wire sched_seq_pass_end = sched_seq_selecting && !sched_seq_found;

  reg [ML_CHANNEL_BITS-1:0] sched_seq_next_channel;
  integer channel_index;
  always @(*) begin
    sched_seq_next_channel = {ML_CHANNEL_BITS{1'b0}};
    for (
        channel_index = ML_CHANNELS - 1; channel_index >= 0; channel_index = channel_index - 1
    ) begin
      if (sched_seq_candidates[channel_index]) begin
        sched_seq_next_channel = channel_index[ML_CHANNEL_BITS-1:0];
      end
    end
  end

  wire [ML_CTX_ADDR_BITS-1:0] sched_seq_next_channel_wide = {
    {(ML_CTX_ADDR_BITS - ML_CHANNEL_BITS) {1'b0}}, sched_seq_next_channel
  };
  wire [ML_CTX_ADDR_BITS-1:0] sched_seq_next_base = (sched_seq_next_channel_wide << 3) +
      (sched_seq_next_channel_wide << 1);
  wire [ML_CTX_ADDR_BITS-1:0] sched_seq_next_weil = WEIL_BASE + (sched_seq_next_channel_wide >> 2);

  // STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_seq_state <= SEQ_IDLE;
      sched_seq_count <= {SEQ_COUNT_BITS{1'b0}};
      sched_seq_channel_r <= {ML_CHANNEL_BITS{1'b0}};
      sched_seq_started <= 1'b0;
      sched_seq_in_engine_r <= 1'b0;
    end else begin
      case (sched_seq_state)
        SEQ_IDLE: begin
          if (sched_buf_pass_request) begin
            sched_seq_state <= SEQ_ACTIVATE;
          end
        end

        SEQ_ACTIVATE: begin
          sched_seq_state   <= SEQ_PASS;
          sched_seq_started <= 1'b0;
        end

        SEQ_LOAD: begin
          sched_seq_count <= sched_seq_count + 1'b1;
          if (sched_seq_count == LOAD_LAST) begin
            sched_seq_state <= SEQ_STREAM;
            sched_seq_count <= {SEQ_COUNT_BITS{1'b0}};
          end
        end

        SEQ_STREAM: begin
          sched_seq_count <= sched_seq_count + 1'b1;
          if (sched_seq_count == STREAM_LAST) begin
            sched_seq_state <= SEQ_DRAIN;
            sched_seq_count <= {SEQ_COUNT_BITS{1'b0}};
          end
        end

        SEQ_DRAIN: begin
          if (eng_drained) begin
            sched_seq_state <= SEQ_STORE;
          end
        end

        SEQ_STORE: begin
          sched_seq_count <= sched_seq_count + 1'b1;
          if (sched_seq_count == STORE_LAST) begin
            sched_seq_state <= SEQ_LAST;
            sched_seq_count <= {SEQ_COUNT_BITS{1'b0}};
          end
        end

        SEQ_PASS, SEQ_LAST, SEQ_HOLD: begin
          if (sched_seq_state == SEQ_LAST) begin
            sched_seq_in_engine_r <= 1'b0;
          end
          if (sched_hold) begin
            sched_seq_state <= SEQ_HOLD;
          end else if (sched_seq_found) begin
            sched_seq_state <= SEQ_LOAD;
            sched_seq_count <= {SEQ_COUNT_BITS{1'b0}};
            sched_seq_channel_r <= sched_seq_next_channel;
            sched_seq_started <= 1'b1;
            sched_seq_in_engine_r <= 1'b1;
          end else begin
            sched_seq_state <= SEQ_IDLE;
          end
        end

        default: begin
          sched_seq_state <= SEQ_IDLE;
        end
      endcase
    end
  end

  // SLOT REGISTERS
  always @(posedge clk) begin
    if (sched_seq_is_idle && sched_buf_pass_request) begin
      sched_seq_block <= sched_buf_pass_block;
    end
    if (sched_seq_select_now) begin
      sched_seq_base <= sched_seq_next_base;
      sched_seq_activate_r <= sched_chan_select_activate;
      sched_seq_generation <= sched_chan_select_generation;
      sched_seq_pending_r <= sched_chan_select_pending;
      sched_seq_replaced_r <= sched_chan_select_replaced;
      sched_seq_overrun_r <= sched_chan_select_overrun;
    end
    if (sched_seq_select_now) begin
      sched_seq_load_address <= sched_seq_next_weil;
    end else if (sched_seq_is_load && sched_seq_count == {SEQ_COUNT_BITS{1'b0}}) begin
      sched_seq_load_address <= sched_seq_base;
    end else if (sched_seq_is_load) begin
      sched_seq_load_address <= sched_seq_load_address + 1'b1;
    end
    sched_seq_load_index_s1 <= sched_seq_count == {SEQ_COUNT_BITS{1'b0}} ? WEIL_INDEX :
        sched_seq_count[ML_CTX_INDEX_BITS-1:0] - 1'b1;
    sched_seq_load_index_s2 <= sched_seq_load_index_s1;
    sched_seq_store_address_s1 <= sched_seq_base + {4'd0, FIRST_DYNAMIC} +
        sched_seq_count[ML_CTX_ADDR_BITS-1:0];
  end

  // CONTEXT LOAD AND STORE
  wire sched_seq_load_read = sched_seq_is_load && sched_seq_count < LOAD_READS;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_seq_load_s1  <= 1'b0;
      sched_seq_load_s2  <= 1'b0;
      sched_seq_store_s1 <= 1'b0;
    end else begin
      sched_seq_load_s1  <= sched_seq_load_read;
      sched_seq_load_s2  <= sched_seq_load_s1;
      sched_seq_store_s1 <= sched_seq_is_store;
    end
  end

  // SAMPLE WORDS
  // Word w + 1 is read two cycles before it replaces word w, at a fixed
  // phase, and the front end writes in the other three cycles.
  wire sched_seq_first_word = sched_seq_is_load && sched_seq_count == BUFFER_FIRST_READ;
  wire sched_seq_next_word = sched_seq_is_stream && sched_seq_count[1:0] == WORD_READ_PHASE &&
      sched_seq_count <= STREAM_LAST_READ;
  wire [HALF_WORD_BITS-1:0] sched_seq_word_index = sched_seq_first_word ? {HALF_WORD_BITS{1'b0}} :
      sched_seq_count[ML_BLOCK_SAMPLE_BITS-1:2] + 1'b1;

  assign sched_seq_buffer_read = sched_seq_first_word || sched_seq_next_word;
  assign sched_seq_buffer_address = {sched_seq_block[0], sched_seq_word_index};

  // OUTPUTS
  assign sched_seq_pass_accept = sched_seq_is_idle && sched_buf_pass_request;
  assign sched_seq_pass_release = sched_seq_pass_end;
  assign sched_seq_activate = sched_seq_state == SEQ_ACTIVATE;
  assign sched_seq_pass_tag = sched_seq_block[ML_BLOCK_TAG_BITS-1:0];
  assign sched_seq_select = sched_seq_select_now;
  assign sched_seq_select_channel = sched_seq_next_channel;
  assign sched_seq_store_done = sched_seq_state == SEQ_LAST;
  assign sched_seq_channel = sched_seq_channel_r;
  assign sched_seq_in_engine = sched_seq_in_engine_r;

  assign sched_seq_ctx_read = sched_seq_load_read;
  assign sched_seq_ctx_write = sched_seq_store_s1;
  assign sched_seq_ctx_address = sched_seq_store_s1 ? sched_seq_store_address_s1 :
      sched_seq_load_address;
  assign sched_seq_window = (sched_seq_is_stream && sched_seq_count <= WINDOW_LAST) ||
      (sched_seq_is_idle && !sched_buf_pass_request && !sched_buf_ending);

  assign sched_pass_start = sched_seq_state == SEQ_PASS;
  assign eng_slot_start = sched_seq_is_load && sched_seq_count == {SEQ_COUNT_BITS{1'b0}};
  assign eng_channel = sched_seq_channel_r;
  assign eng_block = sched_seq_block;
  assign eng_generation = sched_seq_generation;
  assign eng_activate = sched_seq_activate_r;
  assign eng_pending = sched_seq_pending_r;
  assign eng_replaced = sched_seq_replaced_r;
  assign eng_overrun = sched_seq_overrun_r;
  assign eng_load_valid = sched_seq_load_s2;
  assign eng_load_index = sched_seq_load_index_s2;
  assign eng_sample_valid = sched_seq_is_stream;
  assign eng_sample_data = sched_buf_word[ML_SAMPLE_BITS*sched_seq_count[1:0]+:ML_SAMPLE_BITS];
  assign eng_sample_index = sched_seq_count[ML_BLOCK_SAMPLE_BITS-1:0];
  assign eng_sample_last = sched_seq_is_stream && sched_seq_count == STREAM_LAST;
  assign eng_store_request = sched_seq_is_store;
  assign eng_store_index = FIRST_DYNAMIC + sched_seq_count[ML_CTX_INDEX_BITS-1:0];

endmodule
