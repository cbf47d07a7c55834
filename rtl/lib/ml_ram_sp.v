// Single-port RAM with a one-cycle registered read, mapped to an ASAP7 macro by shape.
module ml_ram_sp #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     ram_enable,
    input  wire                     ram_write,
    input  wire [$clog2(DEPTH)-1:0] ram_address,
    input  wire [        WIDTH-1:0] ram_write_data,
    output wire [        WIDTH-1:0] ram_read_data
);

  localparam integer FLOP_MAX_BITS = 4096;

  // MACRO SELECTION
  // A shape with its own macro always uses it. Other shapes up to
  // FLOP_MAX_BITS are built from flops, and anything larger stops elaboration.
  generate
    if (WIDTH == 32 && DEPTH == 256) begin : g_fakeram7_256x32
      fakeram7_256x32 u_macro (
          .rd_out (ram_read_data),
          .addr_in(ram_address),
          .we_in  (ram_write),
          .wd_in  (ram_write_data),
          .clk    (clk),
          .ce_in  (ram_enable)
      );
    end else if (WIDTH == 34 && DEPTH == 256) begin : g_fakeram7_256x34
      fakeram7_256x34 u_macro (
          .rd_out (ram_read_data),
          .addr_in(ram_address),
          .we_in  (ram_write),
          .wd_in  (ram_write_data),
          .clk    (clk),
          .ce_in  (ram_enable)
      );
    end else if (WIDTH == 256 && DEPTH == 256) begin : g_fakeram7_256x256
      fakeram7_256x256 u_macro (
          .rd_out (ram_read_data),
          .addr_in(ram_address),
          .we_in  (ram_write),
          .wd_in  (ram_write_data),
          .clk    (clk),
          .ce_in  (ram_enable)
      );
    end else if (WIDTH == 64 && DEPTH == 128) begin : g_fakeram7_128x64
      fakeram7_128x64 u_macro (
          .rd_out (ram_read_data),
          .addr_in(ram_address),
          .we_in  (ram_write),
          .wd_in  (ram_write_data),
          .clk    (clk),
          .ce_in  (ram_enable)
      );
    end else if (WIDTH == 256 && DEPTH == 64) begin : g_fakeram7_64x256
      fakeram7_64x256 u_macro (
          .rd_out (ram_read_data),
          .addr_in(ram_address),
          .we_in  (ram_write),
          .wd_in  (ram_write_data),
          .clk    (clk),
          .ce_in  (ram_enable)
      );
    end else if (WIDTH == 39 && DEPTH == 2048) begin : g_fakeram7_2048x39
      fakeram7_2048x39 u_macro (
          .rd_out (ram_read_data),
          .addr_in(ram_address),
          .we_in  (ram_write),
          .wd_in  (ram_write_data),
          .clk    (clk),
          .ce_in  (ram_enable)
      );
    end else if (WIDTH == 128 && DEPTH == 256) begin : g_fakeram_256x128
      fakeram_256x128 u_macro (
          .rd_out (ram_read_data),
          .addr_in(ram_address),
          .we_in  (ram_write),
          .wd_in  (ram_write_data),
          .clk    (clk),
          .ce_in  (ram_enable)
      );
    end else if (WIDTH == 64 && DEPTH == 256) begin : g_fakeram_256x64
      fakeram_256x64 u_macro (
          .rd_out (ram_read_data),
          .addr_in(ram_address),
          .we_in  (ram_write),
          .wd_in  (ram_write_data),
          .clk    (clk),
          .ce_in  (ram_enable)
      );
    end else if (WIDTH == 8 && DEPTH == 512) begin : g_fakeram_512x8
      fakeram_512x8 u_macro (
          .rd_out (ram_read_data),
          .addr_in(ram_address),
          .we_in  (ram_write),
          .wd_in  (ram_write_data),
          .clk    (clk),
          .ce_in  (ram_enable)
      );
    end else if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
      reg [WIDTH-1:0] storage[0:DEPTH-1];
      reg [WIDTH-1:0] read_data;

`ifndef SYNTHESIS
      // Power-up contents and the output after an idle cycle are scrambled in
      // simulation, because the macros leave both undefined.
      reg [WIDTH+31:0] scramble_word;

      always @(posedge clk) begin
        scramble_word <= {scramble_word[WIDTH-1:0], $random};
      end

      initial begin : power_up
        integer seed;
        integer word_index;
        integer bit_index;
        if (!$value$plusargs("ml_ram_seed=%d", seed)) begin
          seed = 1;
        end
        seed = seed ^ $random;
        for (word_index = 0; word_index < DEPTH; word_index = word_index + 1) begin
          for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
            storage[word_index][bit_index] = $random(seed) < 0;
          end
        end
      end
`endif

      always @(posedge clk) begin
        if (ram_enable) begin
          if (ram_write) begin
            storage[ram_address] <= ram_write_data;
          end
          read_data <= storage[ram_address];
        end
`ifndef SYNTHESIS
        if (!ram_enable) begin
          read_data <= scramble_word[WIDTH-1:0];
        end
`endif
      end

      assign ram_read_data = read_data;
    end else begin : g_unsupported
      // No macro has this shape and it is too large for flops.
      ml_ram_sp_shape_not_supported u_shape_not_supported ();
    end
  endgenerate

endmodule
