// Single-port RAM model with all words in one vector, read by the stream proof in
// place of ml_ram_sp so that its invariants can name the contents.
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

  reg [WIDTH*DEPTH-1:0] storage;
  reg [WIDTH-1:0] read_data;

  always @(posedge clk) begin
    if (ram_enable) begin
      if (ram_write) begin
        storage[WIDTH*ram_address+:WIDTH] <= ram_write_data;
      end
      read_data <= storage[WIDTH*ram_address+:WIDTH];
    end
  end

  assign ram_read_data = read_data;

endmodule
