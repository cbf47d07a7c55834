// One stream of Legendre table bits with its current and next table word.
module ml_cgen_weil_stream (
    clk,
    rst_n,
    stream_load,
    stream_load_pointer,
    stream_step,
    stream_last,
    stream_head,
    stream_fill_current,
    stream_fill_next,
    stream_fill_data,
    stream_grant_current,
    stream_grant_next,
    stream_chip,
    stream_pointer,
    stream_need_current,
    stream_need_next
);

  `include "ml_profile.vh"

  localparam integer WORD_BITS = 32;
  localparam integer OFFSET_BITS = 5;

  input wire clk;
  input wire rst_n;
  input wire stream_load;
  input wire [WEIL_LENGTH_BITS-1:0] stream_load_pointer;
  input wire stream_step;
  input wire [WEIL_LENGTH_BITS-1:0] stream_last;  // N - 1
  input wire [2*WORD_BITS-1:0] stream_head;  // table words 0 and 1
  input wire stream_fill_current;
  input wire stream_fill_next;
  input wire [WORD_BITS-1:0] stream_fill_data;
  input wire stream_grant_current;
  input wire stream_grant_next;
  output wire stream_chip;
  output wire [WEIL_LENGTH_BITS-1:0] stream_pointer;
  output wire stream_need_current;
  output wire stream_need_next;

  reg [WEIL_LENGTH_BITS-1:0] stream_pointer_q;
  reg [WORD_BITS-1:0] stream_current;
  reg [WORD_BITS-1:0] stream_next;
  reg stream_need_current_q;
  reg stream_need_next_q;

  // STEP
  // The wrap takes table words 0 and 1 from the head copy, so a stream never
  // needs two fetches close together near the end of the table.
  wire wrap = stream_pointer_q == stream_last;
  wire [WEIL_LENGTH_BITS-1:0] pointer_up = stream_pointer_q + 1'b1;
  wire crossing = !wrap && stream_pointer_q[OFFSET_BITS-1:0] == {OFFSET_BITS{1'b1}};
  wire enter_last = pointer_up[WEIL_LENGTH_BITS-1:OFFSET_BITS] ==
      stream_last[WEIL_LENGTH_BITS-1:OFFSET_BITS];
  wire load_in_last = stream_load_pointer[WEIL_LENGTH_BITS-1:OFFSET_BITS] ==
      stream_last[WEIL_LENGTH_BITS-1:OFFSET_BITS];

  always @(posedge clk) begin
    if (stream_load) begin
      stream_pointer_q <= stream_load_pointer;
    end else if (stream_step) begin
      stream_pointer_q <= wrap ? {WEIL_LENGTH_BITS{1'b0}} : pointer_up;
    end
  end

  // WORDS
  always @(posedge clk) begin
    if (stream_step && wrap) begin
      stream_current <= stream_head[0+:WORD_BITS];
    end else if (stream_step && crossing) begin
      stream_current <= stream_next;
    end else if (stream_fill_current) begin
      stream_current <= stream_fill_data;
    end
    if (stream_step && wrap) begin
      stream_next <= stream_head[WORD_BITS+:WORD_BITS];
    end else if (stream_fill_next) begin
      stream_next <= stream_fill_data;
    end
  end

  // FETCH REQUESTS
  // No next word is fetched in the last word of the table, because the wrap
  // replaces it from the head copy.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_need_current_q <= 1'b0;
      stream_need_next_q <= 1'b0;
    end else if (stream_load) begin
      stream_need_current_q <= 1'b1;
      stream_need_next_q <= !load_in_last;
    end else begin
      if (stream_grant_current) begin
        stream_need_current_q <= 1'b0;
      end
      if (stream_step && wrap) begin
        stream_need_next_q <= 1'b0;
      end else if (stream_step && crossing) begin
        stream_need_next_q <= !enter_last;
      end else if (stream_grant_next) begin
        stream_need_next_q <= 1'b0;
      end
    end
  end

  assign stream_chip = stream_current[stream_pointer_q[OFFSET_BITS-1:0]];
  assign stream_pointer = stream_pointer_q;
  assign stream_need_current = stream_need_current_q;
  assign stream_need_next = stream_need_next_q;

endmodule
