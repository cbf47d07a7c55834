// AXI4-Lite subordinate with a registered address decode, one access at a time.
module ml_host_axil (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    host_access_valid_s2,
    host_access_write_s2,
    host_access_address_s2,
    host_access_data_s2,
    host_select_global_s2,
    host_select_fe_s2,
    host_select_profile_s2,
    host_select_ring_s2,
    host_select_channel_s2,
    host_select_unit_s2,
    host_read_data_s3,
    host_error_s3,
    channel_done,
    channel_error,
    channel_read_data,
    unit_done,
    unit_error,
    unit_read_data
);

  `include "ml_sizes.vh"
  `include "ml_regs.vh"

  input wire clk;
  input wire rst_n;

  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [ML_AXIL_ADDR_BITS-1:0] s_axil_awaddr;
  input wire [ML_AXI_PROT_BITS-1:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [ML_AXIL_DATA_BITS-1:0] s_axil_wdata;
  input wire [ML_AXIL_DATA_BITS/8-1:0] s_axil_wstrb;
  output reg s_axil_bvalid;
  input wire s_axil_bready;
  output reg [ML_AXI_RESP_BITS-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [ML_AXIL_ADDR_BITS-1:0] s_axil_araddr;
  input wire [ML_AXI_PROT_BITS-1:0] s_axil_arprot;
  output reg s_axil_rvalid;
  input wire s_axil_rready;
  output reg [ML_AXIL_DATA_BITS-1:0] s_axil_rdata;
  output reg [ML_AXI_RESP_BITS-1:0] s_axil_rresp;

  output reg host_access_valid_s2;
  output wire host_access_write_s2;
  output wire [ML_AXIL_ADDR_BITS-1:0] host_access_address_s2;
  output wire [ML_AXIL_DATA_BITS-1:0] host_access_data_s2;
  output reg host_select_global_s2;
  output reg host_select_fe_s2;
  output reg host_select_profile_s2;
  output reg [ML_RINGS-1:0] host_select_ring_s2;
  output reg host_select_channel_s2;
  output reg host_select_unit_s2;

  input wire [ML_AXIL_DATA_BITS-1:0] host_read_data_s3;
  input wire host_error_s3;
  input wire channel_done;
  input wire channel_error;
  input wire [ML_AXIL_DATA_BITS-1:0] channel_read_data;
  input wire unit_done;
  input wire unit_error;
  input wire [ML_AXIL_DATA_BITS-1:0] unit_read_data;

  localparam [7:0] PAGE_GLOBAL = 8'h00;
  localparam [7:0] PAGE_FE = REG_FE_BASE[15:8];
  localparam [7:0] PAGE_PROFILE = REG_PROFILE_BASE[15:8];
  localparam [7:0] PAGE_RING = REG_RING_BASE[15:8];
  localparam [7:0] PAGE_FE_UNIT = REG_FE_UNIT_BASE[15:8];
  localparam [7:0] PAGE_LOOP = REG_LOOP_BASE[15:8];
  localparam [7:0] PAGE_TIME = REG_TIME_BASE[15:8];
  localparam [7:0] PAGE_TABLE = REG_TABLE_BASE[15:8];
  localparam [7:0] TABLE_LAST = TABLE_STATUS_OFFSET[7:0];

  // ACCEPT
  // The ready outputs come from flops. A request seen in one cycle is
  // accepted in the next, because a valid cannot drop before its handshake.
  // An address is taken only together with its data.
  reg  axil_ready;
  reg  axil_busy;
  reg  axil_read_first;
  reg  axil_write_ready;
  reg  axil_read_ready;
  wire write_arm;
  wire read_arm;
  wire write_go;
  wire read_go;

  assign write_arm = axil_ready && !axil_busy && s_axil_awvalid && s_axil_wvalid &&
      !(s_axil_arvalid && axil_read_first);
  assign read_arm = axil_ready && !axil_busy && s_axil_arvalid && !write_arm;
  assign write_go = axil_write_ready;
  assign read_go = axil_read_ready;

  assign s_axil_awready = axil_write_ready;
  assign s_axil_wready = axil_write_ready;
  assign s_axil_arready = axil_read_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_write_ready <= 1'b0;
      axil_read_ready  <= 1'b0;
    end else begin
      axil_write_ready <= write_arm;
      axil_read_ready  <= read_arm;
    end
  end

  // CAPTURE
  reg        access_valid_s1;
  reg        access_write_s1;
  reg        access_strobe_full_s1;
  reg [15:0] access_address_s1;
  reg [31:0] access_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_ready <= 1'b0;
      axil_read_first <= 1'b0;
      access_valid_s1 <= 1'b0;
      access_write_s1 <= 1'b0;
      access_strobe_full_s1 <= 1'b0;
      access_address_s1 <= 16'd0;
      access_data_s1 <= 32'd0;
    end else begin
      axil_ready <= 1'b1;
      access_valid_s1 <= write_go || read_go;
      if (write_go) begin
        axil_read_first <= 1'b1;
        access_write_s1 <= 1'b1;
        access_strobe_full_s1 <= s_axil_wstrb == 4'hF;
        access_address_s1 <= {s_axil_awaddr[15:2], 2'b00};
        access_data_s1 <= s_axil_wdata;
      end else if (read_go) begin
        axil_read_first <= 1'b0;
        access_write_s1 <= 1'b0;
        access_strobe_full_s1 <= 1'b1;
        access_address_s1 <= {s_axil_araddr[15:2], 2'b00};
        access_data_s1 <= 32'd0;
      end
    end
  end

  // DECODE
  wire [7:0] page;
  wire       in_channel;
  wire       in_global;
  wire       in_fe;
  wire       in_profile;
  wire       in_ring;
  wire       in_unit;
  wire       in_known;
  wire [1:0] ring_index;

  assign page = access_address_s1[15:8];
  assign in_channel = access_address_s1 >= REG_CHANNEL_BASE;
  assign in_global = page == PAGE_GLOBAL;
  assign in_fe = page == PAGE_FE;
  assign in_profile = page == PAGE_PROFILE;
  assign ring_index = access_address_s1[6:5];
  assign in_ring = page == PAGE_RING && !access_address_s1[7] && ring_index < ML_RINGS[1:0];
  assign in_unit = (page == PAGE_FE_UNIT && access_address_s1[7:6] < ML_BANDS[1:0]) ||
      (page >= PAGE_LOOP && page <= PAGE_TIME) ||
      (page == PAGE_TABLE && access_address_s1[7:2] <= TABLE_LAST[7:2]);
  assign in_known = in_channel || in_global || in_fe || in_profile || in_ring || in_unit;

  reg access_reject_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_access_valid_s2 <= 1'b0;
      access_reject_s2 <= 1'b0;
      host_select_global_s2 <= 1'b0;
      host_select_fe_s2 <= 1'b0;
      host_select_profile_s2 <= 1'b0;
      host_select_ring_s2 <= 3'd0;
      host_select_channel_s2 <= 1'b0;
      host_select_unit_s2 <= 1'b0;
    end else begin
      host_access_valid_s2 <= access_valid_s1 && access_strobe_full_s1 && in_known;
      access_reject_s2 <= access_valid_s1 && !(access_strobe_full_s1 && in_known);
      if (access_valid_s1) begin
        host_select_global_s2 <= in_global;
        host_select_fe_s2 <= in_fe;
        host_select_profile_s2 <= in_profile;
        host_select_ring_s2 <= {3{in_ring}} & (3'd1 << ring_index);
        host_select_channel_s2 <= in_channel;
        host_select_unit_s2 <= in_unit;
      end
    end
  end

  assign host_access_write_s2 = access_write_s1;
  assign host_access_address_s2 = access_address_s1;
  assign host_access_data_s2 = access_data_s1;

  // Protection and the byte offset within a word are ignored.
  wire unused_axil_bits;

  assign unused_axil_bits = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  // RESPONSE
  // Channel and unit accesses answer later. At most one access is in flight,
  // so at most one of the answers is present in a cycle.
  reg         response_wait_s3;
  wire        response_ready;
  wire        response_error;
  wire [31:0] response_data;
  wire        deferred_error;
  wire [31:0] deferred_data;

  assign deferred_error = channel_done ? channel_error : unit_error;
  assign deferred_data = channel_done ? channel_read_data : unit_read_data;
  assign response_ready = access_reject_s2 || response_wait_s3 || channel_done || unit_done;
  assign response_error = access_reject_s2 || (response_wait_s3 ? host_error_s3 : deferred_error);
  assign response_data = access_reject_s2 ? 32'd0 :
      (response_wait_s3 ? host_read_data_s3 : deferred_data);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_wait_s3 <= 1'b0;
      axil_busy <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp <= 2'b00;
      s_axil_rvalid <= 1'b0;
      s_axil_rdata <= 32'd0;
      s_axil_rresp <= 2'b00;
    end else begin
      response_wait_s3 <= host_access_valid_s2 && !host_select_channel_s2 && !host_select_unit_s2;
      if (write_arm || read_arm) begin
        axil_busy <= 1'b1;
      end else if ((s_axil_bvalid && s_axil_bready) || (s_axil_rvalid && s_axil_rready)) begin
        axil_busy <= 1'b0;
      end
      if (response_ready && access_write_s1) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= response_error ? ML_AXI_RESP_SLVERR : ML_AXI_RESP_OKAY;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
      if (response_ready && !access_write_s1) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rdata  <= response_error ? 32'd0 : response_data;
        s_axil_rresp  <= response_error ? ML_AXI_RESP_SLVERR : ML_AXI_RESP_OKAY;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

endmodule
