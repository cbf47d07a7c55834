// Two-port RAM with one write and one registered read port, mapped to an ASAP7 register file by shape.
module ml_ram_1r1w #(
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     ram_write_enable,
    input  wire [$clog2(DEPTH)-1:0] ram_write_address,
    input  wire [        WIDTH-1:0] ram_write_data,
    input  wire                     ram_read_enable,
    input  wire [$clog2(DEPTH)-1:0] ram_read_address,
    output wire [        WIDTH-1:0] ram_read_data
);

  localparam integer FLOP_MAX_BITS = 4096;

  // MACRO SELECTION
  // The fakeregfile pins follow the platform LEF and Liberty, which have
  // separate read and write ports. The platform's behavioural Verilog of the
  // same cells has a single address port and is not used. Enables are taken
  // as active high and the write mask is held at all ones.
  generate
    if (WIDTH == 64 && DEPTH == 128) begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (ram_read_enable),
          .raddr_in (ram_read_address),
          .rdata_out(ram_read_data),
          .wclk     (clk),
          .wen_in   (ram_write_enable),
          .waddr_in (ram_write_address),
          .wdata_in (ram_write_data),
          .wmask_in ({WIDTH{1'b1}})
      );
    end else if (WIDTH == 64 && DEPTH == 64) begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (ram_read_enable),
          .raddr_in (ram_read_address),
          .rdata_out(ram_read_data),
          .wclk     (clk),
          .wen_in   (ram_write_enable),
          .waddr_in (ram_write_address),
          .wdata_in (ram_write_data),
          .wmask_in ({WIDTH{1'b1}})
      );
    end else if (WIDTH == 46 && DEPTH == 32) begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (ram_read_enable),
          .raddr_in (ram_read_address),
          .rdata_out(ram_read_data),
          .wclk     (clk),
          .wen_in   (ram_write_enable),
          .waddr_in (ram_write_address),
          .wdata_in (ram_write_data),
          .wmask_in ({WIDTH{1'b1}})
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

      // Both ports sample on the same edge, so a read of the address being
      // written returns the old contents.
      always @(posedge clk) begin
        if (ram_write_enable) begin
          storage[ram_write_address] <= ram_write_data;
        end
      end

      always @(posedge clk) begin
        if (ram_read_enable) begin
          read_data <= storage[ram_read_address];
        end
`ifndef SYNTHESIS
        if (!ram_read_enable) begin
          read_data <= scramble_word[WIDTH-1:0];
        end
`endif
      end

      assign ram_read_data = read_data;
    end else begin : g_unsupported
      // No register file has this shape and it is too large for flops.
      ml_ram_1r1w_shape_not_supported u_shape_not_supported ();
    end
  endgenerate

endmodule
