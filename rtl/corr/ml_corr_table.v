// Legendre table SRAM of the engine with its register page.
module ml_corr_table (
    clk,
    rst_n,
    table_reg_request,
    ureg_write,
    ureg_address,
    ureg_write_data,
    table_reg_done,
    table_reg_error,
    table_reg_read_data,
    table_busy,
    table_engine_read,
    table_engine_row,
    table_read_data,
    table_head
);

  `include "ml_sizes.vh"
  `include "ml_regs.vh"

  localparam integer ROW_BITS = 8;
  localparam integer ROWS = 256;
  localparam integer WORD_BITS = ML_AXIL_DATA_BITS;
  localparam integer ROW_WIDTH = 2 * WORD_BITS;
  localparam integer PAGE_BITS = 8;
  localparam integer STATE_BITS = 3;
  localparam [STATE_BITS-1:0] PAGE_IDLE = 3'd0;
  localparam [STATE_BITS-1:0] PAGE_READ = 3'd1;  // waits for a free cycle to read the row
  localparam [STATE_BITS-1:0] PAGE_READ_DATA = 3'd2;  // row on the SRAM output
  localparam [STATE_BITS-1:0] PAGE_MERGE = 3'd3;  // row read for a write
  localparam [STATE_BITS-1:0] PAGE_MERGE_DATA = 3'd4;  // other half taken from the output
  localparam [STATE_BITS-1:0] PAGE_WRITE = 3'd5;  // waits for a free cycle to write

  input wire clk;
  input wire rst_n;
  input wire table_reg_request;
  input wire ureg_write;
  input wire [ML_AXIL_ADDR_BITS-1:0] ureg_address;
  input wire [WORD_BITS-1:0] ureg_write_data;
  output wire table_reg_done;
  output wire table_reg_error;
  output wire [WORD_BITS-1:0] table_reg_read_data;
  input wire table_busy;  // a channel that is not disabled is on a Weil profile
  input wire table_engine_read;
  input wire [ROW_BITS-1:0] table_engine_row;
  output wire [ROW_WIDTH-1:0] table_read_data;
  output wire [ROW_WIDTH-1:0] table_head;  // table words 0 and 1

  // DECODE
  wire [PAGE_BITS-1:0] offset = ureg_address[PAGE_BITS-1:0];
  wire hit_index = offset == TABLE_INDEX_OFFSET[PAGE_BITS-1:0];
  wire hit_data = offset == TABLE_DATA_OFFSET[PAGE_BITS-1:0];
  wire hit_status = offset == TABLE_STATUS_OFFSET[PAGE_BITS-1:0];

  wire unused_address = &{1'b0, ureg_address[ML_AXIL_ADDR_BITS-1:PAGE_BITS]};

  // PAGE STATE
  reg [STATE_BITS-1:0] table_state;
  reg [TABLE_INDEX_BITS-1:0] table_index;
  reg table_done;
  reg table_error;
  reg [WORD_BITS-1:0] table_word;  // write data, then the answer

  wire free = !table_engine_read;
  wire word_half = table_index[0];
  wire data_read = table_reg_request && hit_data && !ureg_write;
  wire data_write = table_reg_request && hit_data && ureg_write && !table_busy;
  wire refused = table_reg_request && ureg_write && hit_data && table_busy;
  wire page_read = free && (table_state == PAGE_READ || table_state == PAGE_MERGE);
  wire page_write = free && table_state == PAGE_WRITE;
  wire [ROW_WIDTH-1:0] ram_read_data;
  reg [WORD_BITS-1:0] table_other_half;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_state <= PAGE_IDLE;
      table_index <= {TABLE_INDEX_BITS{1'b0}};
      table_done  <= 1'b0;
      table_error <= 1'b0;
    end else begin
      table_done  <= 1'b0;
      table_error <= 1'b0;
      case (table_state)
        PAGE_IDLE: begin
          if (data_read) begin
            table_state <= PAGE_READ;
          end else if (data_write) begin
            table_state <= PAGE_MERGE;
          end else if (table_reg_request) begin
            table_done  <= 1'b1;
            table_error <= refused || !(hit_index || hit_data || hit_status);
            if (hit_index && ureg_write) begin
              table_index <= ureg_write_data[TABLE_INDEX_BITS-1:0];
            end
          end
        end
        PAGE_READ: begin
          if (free) begin
            table_state <= PAGE_READ_DATA;
          end
        end
        PAGE_READ_DATA: begin
          table_state <= PAGE_IDLE;
          table_done  <= 1'b1;
          table_index <= table_index + 1'b1;
        end
        PAGE_MERGE: begin
          if (free) begin
            table_state <= PAGE_MERGE_DATA;
          end
        end
        PAGE_MERGE_DATA: begin
          table_state <= PAGE_WRITE;
        end
        PAGE_WRITE: begin
          if (free) begin
            table_state <= PAGE_IDLE;
            table_done  <= 1'b1;
            table_index <= table_index + 1'b1;
          end
        end
        default: table_state <= PAGE_IDLE;
      endcase
    end
  end

  // DATA
  always @(posedge clk) begin
    if (table_state == PAGE_IDLE && table_reg_request) begin
      if (hit_data && ureg_write) begin
        table_word <= ureg_write_data;
      end else if (hit_index) begin
        table_word <= {{(WORD_BITS - TABLE_INDEX_BITS) {1'b0}}, table_index};
      end else if (hit_status) begin
        table_word <= {{(WORD_BITS - 1) {1'b0}}, table_busy};
      end else begin
        table_word <= {WORD_BITS{1'b0}};
      end
    end else if (table_state == PAGE_READ_DATA) begin
      table_word <= word_half ? ram_read_data[WORD_BITS+:WORD_BITS] : ram_read_data[0+:WORD_BITS];
    end
    if (table_state == PAGE_MERGE_DATA) begin
      table_other_half <= word_half ? ram_read_data[0+:WORD_BITS] :
          ram_read_data[WORD_BITS+:WORD_BITS];
    end
  end

  // HEAD COPY
  // The streams restart from table words 0 and 1 at every wrap, so a copy
  // follows every write of them.
  reg [ROW_WIDTH-1:0] table_head_q;

  always @(posedge clk) begin
    if (page_write && table_index[TABLE_INDEX_BITS-1:1] == {(TABLE_INDEX_BITS - 1) {1'b0}}) begin
      table_head_q[word_half*WORD_BITS+:WORD_BITS] <= table_word;
    end
  end

  // SRAM
  // The engine owns every cycle it asks for, and the page waits for the rest.
  wire [ROW_WIDTH-1:0] merged_row = word_half ? {table_word, table_other_half} :
      {table_other_half, table_word};

  ml_ram_sp #(
      .WIDTH(ROW_WIDTH),
      .DEPTH(ROWS)
  ) u_table_ram (
      .clk           (clk),
      .ram_enable    (table_engine_read || page_read || page_write),
      .ram_write     (!table_engine_read && page_write),
      .ram_address   (table_engine_read ? table_engine_row : table_index[TABLE_INDEX_BITS-1:1]),
      .ram_write_data(merged_row),
      .ram_read_data (ram_read_data)
  );

  assign table_read_data = ram_read_data;
  assign table_head = table_head_q;
  assign table_reg_done = table_done;
  assign table_reg_error = table_done && table_error;
  assign table_reg_read_data = table_word;

endmodule
