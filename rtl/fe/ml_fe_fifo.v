// Input FIFO shared by the three bands, written on clk_sample and read on clk.
module ml_fe_fifo (
    clk_sample,
    fe_write_rst_n,
    fe_write_data,
    clk,
    rst_n,
    fe_fifo_flush,
    fe_fifo_read,
    fe_fifo_skip,
    fe_fifo_level,
    fe_fifo_data
);

  `include "ml_sizes.vh"
  `include "ml_fe.vh"

  input wire clk_sample;
  input wire fe_write_rst_n;
  input wire [FE_FIFO_ENTRY_BITS-1:0] fe_write_data;
  input wire clk;
  input wire rst_n;
  input wire fe_fifo_flush;  // empty the read side at this edge
  input wire fe_fifo_read;  // advance past the entry on fe_fifo_data
  input wire fe_fifo_skip;  // discard the head and read the entry after it
  output reg [FE_FIFO_PTR_BITS-1:0] fe_fifo_level;  // as seen through the synchronizer
  output wire [FE_FIFO_ENTRY_BITS-1:0] fe_fifo_data;

  localparam [FE_FIFO_PTR_BITS-1:0] FE_PTR_ONE = 1;

  function [FE_FIFO_PTR_BITS-1:0] gray_to_binary;
    input [FE_FIFO_PTR_BITS-1:0] gray;
    integer bit_index;
    begin
      gray_to_binary[FE_FIFO_PTR_BITS-1] = gray[FE_FIFO_PTR_BITS-1];
      for (bit_index = FE_FIFO_PTR_BITS - 2; bit_index >= 0; bit_index = bit_index - 1) begin
        gray_to_binary[bit_index] = gray_to_binary[bit_index+1] ^ gray[bit_index];
      end
    end
  endfunction

  reg [FE_FIFO_PTR_BITS-1:0] fe_write_ptr;
  reg [FE_FIFO_PTR_BITS-1:0] fe_write_gray;
  reg [FE_FIFO_ADDR_BITS-1:0] fe_write_addr;
  reg [FE_FIFO_ENTRY_BITS*ML_INPUT_FIFO_DEPTH-1:0] fe_fifo_entries;
  wire [FE_FIFO_PTR_BITS-1:0] fe_write_ptr_next;
  reg [FE_FIFO_PTR_BITS-1:0] fe_read_ptr;
  wire [FE_FIFO_PTR_BITS-1:0] fe_write_gray_core;
  wire [FE_FIFO_PTR_BITS-1:0] fe_read_step;  // 2 on a skip
  wire [FE_FIFO_PTR_BITS-1:0] fe_read_ptr_next;
  wire [FE_FIFO_ADDR_BITS-1:0] fe_read_addr;

  // WRITE SIDE
  // Every clk_sample edge is written and there is no full flag. The reader
  // slips whenever it sees more than six entries, so a writer that gains far
  // less than one sample a slot never reaches an unread entry.
  assign fe_write_ptr_next = fe_write_ptr + FE_PTR_ONE;

  always @(posedge clk_sample or negedge fe_write_rst_n) begin
    if (!fe_write_rst_n) begin
      fe_write_ptr  <= {FE_FIFO_PTR_BITS{1'b0}};
      fe_write_gray <= {FE_FIFO_PTR_BITS{1'b0}};
    end else begin
      fe_write_ptr  <= fe_write_ptr_next;
      fe_write_gray <= fe_write_ptr_next ^ (fe_write_ptr_next >> 1);
    end
  end

  // ENTRY WRITES
  // The reader still takes entries written before a sample-domain reset until
  // its flush, so no entry is written while the write side is in reset. The
  // entry address has no asynchronous reset and returns to 0 at sample edges
  // only, because a pointer cleared at the fall could open entry 0 before the
  // reset closes the write.
  always @(posedge clk_sample) begin
    if (!fe_write_rst_n) begin
      fe_write_addr <= {FE_FIFO_ADDR_BITS{1'b0}};
    end else begin
      fe_write_addr <= fe_write_addr + 1'b1;
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < ML_INPUT_FIFO_DEPTH; entry = entry + 1) begin : g_entry
      always @(posedge clk_sample) begin
        if (fe_write_rst_n && fe_write_addr == entry) begin
          fe_fifo_entries[entry*FE_FIFO_ENTRY_BITS+:FE_FIFO_ENTRY_BITS] <= fe_write_data;
        end
      end
    end
  endgenerate

  // READ SIDE
  assign fe_read_step = {
    {(FE_FIFO_PTR_BITS - 2) {1'b0}}, fe_fifo_skip, fe_fifo_read & ~fe_fifo_skip
  };
  assign fe_read_ptr_next = fe_read_ptr + fe_read_step;
  assign fe_read_addr = fe_read_ptr[FE_FIFO_ADDR_BITS-1:0] +
      {{(FE_FIFO_ADDR_BITS - 1) {1'b0}}, fe_fifo_skip};
  assign fe_fifo_data = fe_fifo_entries[fe_read_addr*FE_FIFO_ENTRY_BITS+:FE_FIFO_ENTRY_BITS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_read_ptr   <= {FE_FIFO_PTR_BITS{1'b0}};
      fe_fifo_level <= {FE_FIFO_PTR_BITS{1'b0}};
    end else if (fe_fifo_flush) begin
      fe_read_ptr   <= {FE_FIFO_PTR_BITS{1'b0}};
      fe_fifo_level <= {FE_FIFO_PTR_BITS{1'b0}};
    end else begin
      fe_read_ptr   <= fe_read_ptr_next;
      fe_fifo_level <= gray_to_binary(fe_write_gray_core) - fe_read_ptr_next;
    end
  end

  // WRITE POINTER SYNCHRONIZER
  // Only the core reset clears the stages. A pointer caught mid-reset reaches
  // the level no earlier than the first flush cycle, which takes no decision.
  ml_sync #(
      .WIDTH (FE_FIFO_PTR_BITS),
      .STAGES(FE_SYNC_STAGES)
  ) u_write_ptr_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_in (fe_write_gray),
      .sync_out(fe_write_gray_core)
  );

endmodule
