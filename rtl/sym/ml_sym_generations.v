// Copy of the schedulers' channel generations, one register file a band.
module ml_sym_generations (
    clk,
    rst_n,
    chan_event_valid,
    chan_event_channel,
    chan_event_generation,
    gen_read,
    gen_read_channel,
    gen_read_generation
);

  `include "ml_sizes.vh"
  `include "ml_sym.vh"

  localparam integer INDEX_BITS = ML_BAND_BITS + ML_CHANNEL_BITS;

  input wire clk;
  input wire rst_n;
  input wire [ML_BANDS-1:0] chan_event_valid;
  input wire [ML_BANDS*ML_CHANNEL_BITS-1:0] chan_event_channel;
  input wire [ML_BANDS*ML_GENERATION_BITS-1:0] chan_event_generation;
  input wire gen_read;
  input wire [INDEX_BITS-1:0] gen_read_channel;
  output wire [ML_GENERATION_BITS-1:0] gen_read_generation;

  localparam integer CH_BITS = ML_CHANNEL_BITS;
  localparam integer GEN_BITS = ML_GENERATION_BITS;
  localparam integer WORD_BITS = 46;  // register file width, bits 45:4 unused
  localparam integer DEPTH = 32;
  localparam [CH_BITS-1:0] CHANNEL_LIMIT = ML_CHANNELS[CH_BITS-1:0];
  localparam [CH_BITS-1:0] CHANNEL_LAST = ML_CHANNELS[CH_BITS-1:0] - 1'b1;

  wire [ML_BAND_BITS-1:0] read_band = gen_read_channel[CH_BITS+:ML_BAND_BITS];
  wire [CH_BITS-1:0] read_channel = gen_read_channel[CH_BITS-1:0];
  wire read_valid = read_band != 2'd3 && read_channel < CHANNEL_LIMIT;

  wire [WORD_BITS-1:0] gen_read_data[0:ML_BANDS-1];
  wire [ML_BANDS-1:0] gen_read_event;
  wire [GEN_BITS-1:0] gen_event_value[0:ML_BANDS-1];

  reg gen_clearing;
  reg [CH_BITS-1:0] gen_clear_channel;
  reg gen_override_s1;
  reg [GEN_BITS-1:0] gen_override_value_s1;
  reg [ML_BAND_BITS-1:0] gen_read_band_s1;

  // CLEAR
  // Every band writes generation 0 to channel k in cycle k after reset. No
  // read comes that early, because soft_ready and the status registers wait
  // for longer clears of their own.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_clearing <= 1'b1;
      gen_clear_channel <= {CH_BITS{1'b0}};
    end else if (gen_clearing) begin
      gen_clear_channel <= gen_clear_channel + 1'b1;
      if (gen_clear_channel == CHANNEL_LAST) begin
        gen_clearing <= 1'b0;
      end
    end
  end

  // BANDS
  // The clear owns the write port. The schedulers send no event in that
  // time, which the bound checker asserts.
  genvar band;
  generate
    for (band = 0; band < ML_BANDS; band = band + 1) begin : g_band
      wire [CH_BITS-1:0] event_channel = chan_event_channel[CH_BITS*band+:CH_BITS];
      wire [GEN_BITS-1:0] event_generation = chan_event_generation[GEN_BITS*band+:GEN_BITS];
      wire gen_event = chan_event_valid[band] && event_channel < CHANNEL_LIMIT;

      ml_ram_1r1w #(
          .WIDTH(WORD_BITS),
          .DEPTH(DEPTH)
      ) u_generations (
          .clk(clk),
          .ram_write_enable(gen_clearing || gen_event),
          .ram_write_address(gen_clearing ? gen_clear_channel : event_channel),
          .ram_write_data({
            {(WORD_BITS - GEN_BITS) {1'b0}}, gen_clearing ? {GEN_BITS{1'b0}} : event_generation
          }),
          .ram_read_enable(gen_read && read_band == band),
          .ram_read_address(read_channel),
          .ram_read_data(gen_read_data[band])
      );

      assign gen_read_event[band]  = gen_event && event_channel == read_channel;
      assign gen_event_value[band] = event_generation;
    end
  endgenerate

  // READ
  // An event in the read cycle is not in the RAM output yet, so its value is
  // carried in a register. An invalid channel reads generation 0 without
  // touching the RAMs.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_override_s1 <= 1'b0;
      gen_override_value_s1 <= {GEN_BITS{1'b0}};
      gen_read_band_s1 <= {ML_BAND_BITS{1'b0}};
    end else if (gen_read) begin
      gen_read_band_s1 <= read_band;
      if (!read_valid) begin
        gen_override_s1 <= 1'b1;
        gen_override_value_s1 <= {GEN_BITS{1'b0}};
      end else begin
        gen_override_s1 <= read_band == 2'd0 ? gen_read_event[0] :
            read_band == 2'd1 ? gen_read_event[1] : gen_read_event[2];
        gen_override_value_s1 <= read_band == 2'd0 ? gen_event_value[0] :
            read_band == 2'd1 ? gen_event_value[1] : gen_event_value[2];
      end
    end
  end

  wire [WORD_BITS-1:0] gen_word = gen_read_band_s1 == 2'd0 ? gen_read_data[0] :
      gen_read_band_s1 == 2'd1 ? gen_read_data[1] : gen_read_data[2];
  wire unused_word_bits = ^gen_word[WORD_BITS-1:GEN_BITS];

  assign gen_read_generation = gen_override_s1 ? gen_override_value_s1 : gen_word[GEN_BITS-1:0];

endmodule
