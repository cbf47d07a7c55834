// Unit register bus: forwards unit-page accesses and collects their answers.
module ml_host_units (
    clk,
    rst_n,
    host_access_valid_s2,
    host_access_write_s2,
    host_select_unit_s2,
    host_access_address_s2,
    host_access_data_s2,
    unit_done,
    unit_error,
    unit_read_data,
    fe_reg_request,
    loop_reg_request,
    sym_reg_request,
    acq_reg_request,
    time_reg_request,
    table_reg_request,
    ureg_write,
    ureg_address,
    ureg_write_data,
    fe_reg_done,
    fe_reg_error,
    fe_reg_read_data,
    loop_reg_done,
    loop_reg_error,
    loop_reg_read_data,
    sym_reg_done,
    sym_reg_error,
    sym_reg_read_data,
    acq_reg_done,
    acq_reg_error,
    acq_reg_read_data,
    time_reg_done,
    time_reg_error,
    time_reg_read_data,
    table_reg_done,
    table_reg_error,
    table_reg_read_data
);

  `include "ml_sizes.vh"
  `include "ml_regs.vh"

  input wire clk;
  input wire rst_n;

  input wire host_access_valid_s2;
  input wire host_access_write_s2;
  input wire host_select_unit_s2;
  input wire [ML_AXIL_ADDR_BITS-1:0] host_access_address_s2;
  input wire [ML_AXIL_DATA_BITS-1:0] host_access_data_s2;

  output reg unit_done;
  output reg unit_error;
  output reg [ML_AXIL_DATA_BITS-1:0] unit_read_data;

  // UNIT REGISTER BUS
  output reg [ML_BANDS-1:0] fe_reg_request;
  output reg loop_reg_request;
  output reg sym_reg_request;
  output reg acq_reg_request;
  output reg time_reg_request;
  output reg table_reg_request;
  output reg ureg_write;
  output reg [ML_AXIL_ADDR_BITS-1:0] ureg_address;
  output reg [ML_AXIL_DATA_BITS-1:0] ureg_write_data;
  input wire [ML_BANDS-1:0] fe_reg_done;
  input wire [ML_BANDS-1:0] fe_reg_error;
  input wire [ML_BANDS*ML_AXIL_DATA_BITS-1:0] fe_reg_read_data;
  input wire loop_reg_done;
  input wire loop_reg_error;
  input wire [ML_AXIL_DATA_BITS-1:0] loop_reg_read_data;
  input wire sym_reg_done;
  input wire sym_reg_error;
  input wire [ML_AXIL_DATA_BITS-1:0] sym_reg_read_data;
  input wire acq_reg_done;
  input wire acq_reg_error;
  input wire [ML_AXIL_DATA_BITS-1:0] acq_reg_read_data;
  input wire time_reg_done;
  input wire time_reg_error;
  input wire [ML_AXIL_DATA_BITS-1:0] time_reg_read_data;
  input wire table_reg_done;
  input wire table_reg_error;
  input wire [ML_AXIL_DATA_BITS-1:0] table_reg_read_data;

  localparam integer WAIT_BITS = 7;
  localparam [WAIT_BITS-1:0] WAIT_LIMIT = ML_UREG_TIMEOUT[WAIT_BITS-1:0];

  localparam [7:0] PAGE_FE_UNIT = REG_FE_UNIT_BASE[15:8];
  localparam [7:0] PAGE_LOOP = REG_LOOP_BASE[15:8];
  localparam [7:0] PAGE_SYMBOL = REG_SYMBOL_BASE[15:8];
  localparam [7:0] PAGE_ACQ = REG_ACQ_BASE[15:8];
  localparam [7:0] PAGE_TIME = REG_TIME_BASE[15:8];
  localparam [7:0] PAGE_TABLE = REG_TABLE_BASE[15:8];

  // REQUEST
  wire       unit_start;
  wire [7:0] unit_page;
  wire [1:0] unit_band;

  assign unit_start = host_access_valid_s2 && host_select_unit_s2;
  assign unit_page  = host_access_address_s2[15:8];
  assign unit_band  = host_access_address_s2[7:6];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_reg_request    <= 3'd0;
      loop_reg_request  <= 1'b0;
      sym_reg_request   <= 1'b0;
      acq_reg_request   <= 1'b0;
      time_reg_request  <= 1'b0;
      table_reg_request <= 1'b0;
      ureg_write        <= 1'b0;
      ureg_address      <= 16'd0;
      ureg_write_data   <= 32'd0;
    end else begin
      fe_reg_request <= {3{unit_start && unit_page == PAGE_FE_UNIT}} & (3'd1 << unit_band);
      loop_reg_request <= unit_start && unit_page == PAGE_LOOP;
      sym_reg_request <= unit_start && unit_page == PAGE_SYMBOL;
      acq_reg_request <= unit_start && unit_page == PAGE_ACQ;
      time_reg_request <= unit_start && unit_page == PAGE_TIME;
      table_reg_request <= unit_start && unit_page == PAGE_TABLE;
      if (unit_start) begin
        ureg_write      <= host_access_write_s2;
        ureg_address    <= host_access_address_s2;
        ureg_write_data <= host_access_data_s2;
      end
    end
  end

  // ANSWER
  // A unit that does not answer within the limit gets SLVERR, so a broken
  // unit can never hang the AXI4-Lite port. A late answer is ignored.
  reg                  unit_waiting;
  reg  [WAIT_BITS-1:0] unit_wait_count;
  wire                 answer_done;
  wire                 answer_error;
  wire [         31:0] answer_data;
  wire                 answer_timeout;

  assign answer_done = |fe_reg_done || loop_reg_done || sym_reg_done || acq_reg_done ||
      time_reg_done || table_reg_done;
  assign answer_error = |(fe_reg_done & fe_reg_error) || (loop_reg_done && loop_reg_error) ||
      (sym_reg_done && sym_reg_error) || (acq_reg_done && acq_reg_error) ||
      (time_reg_done && time_reg_error) || (table_reg_done && table_reg_error);
  assign answer_data = ({32{fe_reg_done[0]}} & fe_reg_read_data[0+:32]) |
      ({32{fe_reg_done[1]}} & fe_reg_read_data[32+:32]) |
      ({32{fe_reg_done[2]}} & fe_reg_read_data[64+:32]) |
      ({32{loop_reg_done}} & loop_reg_read_data) | ({32{sym_reg_done}} & sym_reg_read_data) |
      ({32{acq_reg_done}} & acq_reg_read_data) | ({32{time_reg_done}} & time_reg_read_data) |
      ({32{table_reg_done}} & table_reg_read_data);
  assign answer_timeout = unit_wait_count == WAIT_LIMIT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_waiting    <= 1'b0;
      unit_wait_count <= {WAIT_BITS{1'b0}};
      unit_done       <= 1'b0;
      unit_error      <= 1'b0;
      unit_read_data  <= 32'd0;
    end else begin
      unit_done <= unit_waiting && (answer_done || answer_timeout);
      unit_error <= answer_done ? answer_error : answer_timeout;
      unit_read_data <= (!answer_done || answer_error || ureg_write) ? 32'd0 : answer_data;
      if (unit_start) begin
        unit_waiting    <= 1'b1;
        unit_wait_count <= {WAIT_BITS{1'b0}};
      end else if (unit_waiting) begin
        unit_wait_count <= unit_wait_count + 1'b1;
        if (answer_done || answer_timeout) unit_waiting <= 1'b0;
      end
    end
  end

endmodule
