// Two transform buffers of four banks each, on 256x32 macros.
module ml_fft_memory (
    clk,
    rst_n,
    memory_read_valid,
    memory_read_buffer,
    memory_read_address,
    memory_write_valid,
    memory_write_buffer,
    memory_write_address,
    memory_write_data,
    memory_read_data
);

  `include "ml_fft.vh"

  input wire clk;
  input wire rst_n;
  input wire memory_read_valid;
  input wire memory_read_buffer;
  input wire [FFT_WORD_POINTS*FFT_ADDRESS_BITS-1:0] memory_read_address;
  input wire memory_write_valid;
  input wire memory_write_buffer;
  input wire [FFT_WORD_POINTS*FFT_ADDRESS_BITS-1:0] memory_write_address;
  input wire [FFT_WORD_BITS-1:0] memory_write_data;
  output wire [FFT_WORD_BITS-1:0] memory_read_data;  // two cycles after the read

  localparam integer BUFFERS = 2;
  localparam integer BANKS = FFT_WORD_POINTS;
  localparam integer MACROS = 4;  // per bank
  localparam integer MACRO_DEPTH = 256;
  localparam integer MACRO_ADDRESS_BITS = 8;
  localparam integer BANK_ADDRESS_BITS = FFT_ADDRESS_BITS;
  localparam integer POINT_BITS = FFT_POINT_BITS;

  wire [POINT_BITS-1:0] macro_data[0:BUFFERS*BANKS*MACROS-1];

  // MACROS
  // Reads and writes never address the same buffer in one cycle, so each
  // macro sees at most one of them.
  genvar buffer;
  genvar bank;
  genvar macro;
  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_buffer
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire [BANK_ADDRESS_BITS-1:0] read_address =
            memory_read_address[bank*BANK_ADDRESS_BITS+:BANK_ADDRESS_BITS];
        wire [BANK_ADDRESS_BITS-1:0] write_address =
            memory_write_address[bank*BANK_ADDRESS_BITS+:BANK_ADDRESS_BITS];
        wire read_here = memory_read_valid && memory_read_buffer == buffer[0];
        wire write_here = memory_write_valid && memory_write_buffer == buffer[0];

        for (macro = 0; macro < MACROS; macro = macro + 1) begin : g_macro
          wire read_macro = read_here &&
              read_address[BANK_ADDRESS_BITS-1:MACRO_ADDRESS_BITS] == macro[1:0];
          wire write_macro = write_here &&
              write_address[BANK_ADDRESS_BITS-1:MACRO_ADDRESS_BITS] == macro[1:0];

          ml_ram_sp #(
              .WIDTH(POINT_BITS),
              .DEPTH(MACRO_DEPTH)
          ) u_ram (
              .clk(clk),
              .ram_enable(read_macro || write_macro),
              .ram_write(write_macro),
              .ram_address   (write_macro ? write_address[MACRO_ADDRESS_BITS-1:0] :
                                            read_address[MACRO_ADDRESS_BITS-1:0]),
              .ram_write_data(memory_write_data[bank*POINT_BITS+:POINT_BITS]),
              .ram_read_data(macro_data[(buffer*BANKS+bank)*MACROS+macro])
          );
        end
      end
    end
  endgenerate

  // READ SELECT
  reg               memory_read_buffer_s2;
  reg [2*BANKS-1:0] memory_read_macro_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memory_read_buffer_s2 <= 1'b0;
      memory_read_macro_s2  <= {2 * BANKS{1'b0}};
    end else if (memory_read_valid) begin
      memory_read_buffer_s2 <= memory_read_buffer;
      memory_read_macro_s2 <= {
        memory_read_address[3*BANK_ADDRESS_BITS+MACRO_ADDRESS_BITS+:2],
        memory_read_address[2*BANK_ADDRESS_BITS+MACRO_ADDRESS_BITS+:2],
        memory_read_address[1*BANK_ADDRESS_BITS+MACRO_ADDRESS_BITS+:2],
        memory_read_address[0*BANK_ADDRESS_BITS+MACRO_ADDRESS_BITS+:2]
      };
    end
  end

  // READ REGISTER
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_read
      wire [4:0] select = {memory_read_buffer_s2, bank[1:0], memory_read_macro_s2[2*bank+:2]};
      reg [POINT_BITS-1:0] read_data_s3;

      always @(posedge clk) begin
        read_data_s3 <= macro_data[select];
      end

      assign memory_read_data[bank*POINT_BITS+:POINT_BITS] = read_data_s3;
    end
  endgenerate

endmodule
