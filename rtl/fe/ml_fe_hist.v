// Double-buffered amplitude histograms of one band's raw input codes.
module ml_fe_hist (
    clk,
    rst_n,
    hist_phase,
    hist_input_valid,
    hist_input_gap,
    hist_input_sample,
    hist_enable,
    hist_length,
    hist_restart,
    hist_read_request,
    hist_read_index,
    hist_read_done,
    hist_read_count,
    hist_windows,
    hist_event
);

  `include "ml_sizes.vh"
  `include "ml_fe.vh"

  localparam integer WINDOW_BITS = FE_HIST_WINDOW_MIN_BITS + FE_HIST_LENGTH_MAX;

  input wire clk;
  input wire rst_n;
  input wire [ML_SLOT_PHASE_BITS-1:0] hist_phase;
  input wire hist_input_valid;
  input wire hist_input_gap;
  input wire [ML_SAMPLE_BITS-1:0] hist_input_sample;
  input wire hist_enable;
  input wire [FE_HIST_LENGTH_BITS-1:0] hist_length;
  input wire hist_restart;  // discard the window at the end of this cycle
  input wire hist_read_request;
  input wire [FE_HIST_INDEX_BITS-1:0] hist_read_index;
  output reg hist_read_done;
  output wire [FE_HIST_COUNT_BITS-1:0] hist_read_count;
  output reg [FE_HIST_STATUS_BITS-1:0] hist_windows;
  output reg hist_event;

  localparam [ML_SLOT_PHASE_BITS-1:0] PHASE_READ_I = FE_HIST_PHASE_READ_I[ML_SLOT_PHASE_BITS-1:0];
  localparam [ML_SLOT_PHASE_BITS-1:0] PHASE_READ_Q = FE_HIST_PHASE_READ_Q[ML_SLOT_PHASE_BITS-1:0];
  localparam [ML_SLOT_PHASE_BITS-1:0] PHASE_SWAP = FE_HIST_PHASE_SWAP[ML_SLOT_PHASE_BITS-1:0];
  localparam [ML_SLOT_PHASE_BITS-1:0] PHASE_READ_HOST =
      FE_HIST_PHASE_READ_HOST[ML_SLOT_PHASE_BITS-1:0];
  localparam [FE_HIST_LENGTH_BITS-1:0] LENGTH_MAX = FE_HIST_LENGTH_MAX[FE_HIST_LENGTH_BITS-1:0];
  localparam integer CODE_BITS = ML_SAMPLE_PART_BITS;

  // CAPTURE
  reg hist_count_s1;
  reg [CODE_BITS-1:0] hist_code_i;
  reg [CODE_BITS-1:0] hist_code_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_count_s1 <= 1'b0;
    end else if (hist_input_valid) begin
      hist_count_s1 <= hist_enable && !hist_input_gap;
    end
  end

  always @(posedge clk) begin
    if (hist_input_valid) begin
      {hist_code_i, hist_code_q} <= hist_input_sample;
    end
  end

  // READ, INCREMENT, WRITE
  // The word read in phase 1 is registered in phase 2 and written back in
  // phase 3. Q is read in phase 4, after the I write, so that it sees the
  // new word when both codes share it.
  reg hist_bank;  // bank being counted
  reg [FE_HIST_LEVELS-1:0] hist_touched;  // words written in this window
  reg [FE_HIST_LEVELS-1:0] hist_readable;  // words written in the snapshot window
  reg [FE_HIST_WORD_BITS-1:0] hist_word;
  reg hist_word_i_s2;
  reg hist_word_q_s2;
  reg hist_word_host_s2;
  reg hist_write_i_s3;
  reg hist_write_q_s3;
  reg hist_host_pending;
  wire read_i;
  wire read_q;
  wire read_host;
  wire read_enable;
  reg [FE_HIST_ADDR_BITS-1:0] read_address;
  wire [FE_HIST_WORD_BITS-1:0] read_word;
  wire [FE_HIST_COUNT_BITS-1:0] old_i;
  wire [FE_HIST_COUNT_BITS-1:0] old_q;
  wire [CODE_BITS-1:0] write_code;
  wire write_touched;
  wire [FE_HIST_COUNT_BITS-1:0] base_i;
  wire [FE_HIST_COUNT_BITS-1:0] base_q;
  wire write_enable;
  wire [FE_HIST_WORD_BITS-1:0] write_word;

  assign read_i = hist_count_s1 && hist_phase == PHASE_READ_I;
  assign read_q = hist_count_s1 && hist_phase == PHASE_READ_Q;
  assign read_host = hist_host_pending && hist_phase == PHASE_READ_HOST;
  assign read_enable = read_i || read_q || read_host;

  always @(*) begin
    if (read_host) begin
      read_address = {!hist_bank, hist_read_index[CODE_BITS-1:0]};
    end else if (read_q) begin
      read_address = {hist_bank, hist_code_q};
    end else begin
      read_address = {hist_bank, hist_code_i};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_word_i_s2 <= 1'b0;
      hist_word_q_s2 <= 1'b0;
      hist_word_host_s2 <= 1'b0;
      hist_write_i_s3 <= 1'b0;
      hist_write_q_s3 <= 1'b0;
    end else begin
      hist_word_i_s2 <= read_i;
      hist_word_q_s2 <= read_q;
      hist_word_host_s2 <= read_host;
      hist_write_i_s3 <= hist_word_i_s2;
      hist_write_q_s3 <= hist_word_q_s2;
    end
  end

  ml_ram_1r1w #(
      .WIDTH(FE_HIST_WORD_BITS),
      .DEPTH(FE_HIST_DEPTH)
  ) u_counts (
      .clk              (clk),
      .ram_write_enable (write_enable),
      .ram_write_address({hist_bank, write_code}),
      .ram_write_data   (write_word),
      .ram_read_enable  (read_enable),
      .ram_read_address (read_address),
      .ram_read_data    (read_word)
  );

  always @(posedge clk) begin
    if (hist_word_i_s2 || hist_word_q_s2 || hist_word_host_s2) begin
      hist_word <= read_word;
    end
  end

  assign {old_q, old_i} = hist_word;
  assign write_code = hist_write_q_s3 ? hist_code_q : hist_code_i;
  assign write_touched = hist_touched[write_code];
  assign base_i = write_touched ? old_i : {FE_HIST_COUNT_BITS{1'b0}};
  assign base_q = write_touched ? old_q : {FE_HIST_COUNT_BITS{1'b0}};
  assign write_enable = hist_write_i_s3 || hist_write_q_s3;
  assign write_word = {
    base_q + {{(FE_HIST_COUNT_BITS - 1) {1'b0}}, hist_write_q_s3},
    base_i + {{(FE_HIST_COUNT_BITS - 1) {1'b0}}, hist_write_i_s3}
  };

  // WINDOW
  reg [WINDOW_BITS-1:0] hist_position;  // inputs counted before this one
  wire [FE_HIST_LENGTH_BITS-1:0] length_used;
  wire [FE_HIST_LENGTH_BITS:0] window_bits;
  wire [WINDOW_BITS-1:0] position_last;
  wire swap;

  assign length_used = hist_length > LENGTH_MAX ? LENGTH_MAX : hist_length;
  assign window_bits = FE_HIST_WINDOW_MIN_BITS[FE_HIST_LENGTH_BITS:0] + {1'b0, length_used};
  assign position_last = ~({WINDOW_BITS{1'b1}} << window_bits);
  assign swap = hist_count_s1 && hist_phase == PHASE_SWAP && hist_position == position_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_bank <= 1'b0;
      hist_touched <= {FE_HIST_LEVELS{1'b0}};
      hist_readable <= {FE_HIST_LEVELS{1'b0}};
      hist_position <= {WINDOW_BITS{1'b0}};
      hist_windows <= {FE_HIST_STATUS_BITS{1'b0}};
      hist_event <= 1'b0;
    end else begin
      hist_event <= swap;
      if (hist_restart) begin
        hist_touched  <= {FE_HIST_LEVELS{1'b0}};
        hist_position <= {WINDOW_BITS{1'b0}};
      end else if (swap) begin
        hist_bank <= !hist_bank;
        hist_touched <= {FE_HIST_LEVELS{1'b0}};
        hist_readable <= hist_touched;
        hist_position <= {WINDOW_BITS{1'b0}};
        hist_windows <= hist_windows + 1'b1;
      end else begin
        if (write_enable) begin
          hist_touched[write_code] <= 1'b1;
        end
        if (hist_count_s1 && hist_phase == PHASE_SWAP) begin
          hist_position <= hist_position + 1'b1;
        end
      end
    end
  end

  // HOST READ
  // The count is taken from the registered word in the done cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_host_pending <= 1'b0;
      hist_read_done <= 1'b0;
    end else begin
      hist_read_done <= hist_word_host_s2;
      if (hist_read_request) begin
        hist_host_pending <= 1'b1;
      end else if (read_host) begin
        hist_host_pending <= 1'b0;
      end
    end
  end

  assign hist_read_count = !hist_readable[hist_read_index[CODE_BITS-1:0]] ?
      {FE_HIST_COUNT_BITS{1'b0}} : hist_read_index[CODE_BITS] ? old_q : old_i;

endmodule
