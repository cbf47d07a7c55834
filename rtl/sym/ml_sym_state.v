// Channel state RAMs of the symbol sequencer, two 64-bit words a channel in each.
module ml_sym_state (
    clk,
    state_clear,
    state_clear_index,
    state_read,
    state_write,
    state_second,
    state_channel,
    w0,
    w1,
    w2,
    w3,
    state_a_read,
    state_b_read
);

  `include "ml_sizes.vh"
  `include "ml_sym.vh"

  input wire clk;
  input wire state_clear;
  input wire [SYM_CHANNEL_INDEX_BITS-1:0] state_clear_index;
  input wire state_read;
  input wire state_write;
  input wire state_second;
  input wire [SYM_CHANNEL_INDEX_BITS-1:0] state_channel;
  input wire [SYM_WORD_BITS-1:0] w0;
  input wire [SYM_WORD_BITS-1:0] w1;
  input wire [SYM_WORD_BITS-1:0] w2;
  input wire [SYM_WORD_BITS-1:0] w3;
  output wire [SYM_WORD_BITS-1:0] state_a_read;
  output wire [SYM_WORD_BITS-1:0] state_b_read;

  localparam integer STATE_RAM_DEPTH = 256;
  localparam integer STATE_ADDRESS_BITS = 8;

  // RAM A holds words 0 and 1 and RAM B words 2 and 3, at {word, channel}.
  // The clear writes word 0 only, because a state is rebuilt from word 0.
  wire [STATE_ADDRESS_BITS-1:0] state_address = state_clear ?
      {1'b0, state_clear_index} : {state_second, state_channel};

  ml_ram_sp #(
      .WIDTH(SYM_WORD_BITS),
      .DEPTH(STATE_RAM_DEPTH)
  ) u_state_a (
      .clk           (clk),
      .ram_enable    (state_read || state_write || state_clear),
      .ram_write     (state_write || state_clear),
      .ram_address   (state_address),
      .ram_write_data(state_clear ? {SYM_WORD_BITS{1'b0}} : state_second ? w1 : w0),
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
      .ram_write_data(state_second ? w3 : w2),
      .ram_read_data (state_b_read)
  );

endmodule
