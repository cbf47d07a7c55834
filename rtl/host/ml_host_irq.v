// Interrupt status, enables and the level interrupt output.
module ml_host_irq (
    clk,
    rst_n,
    host_access_valid_s2,
    host_access_write_s2,
    host_select_global_s2,
    host_access_address_s2,
    host_access_data_s2,
    irq_read_data_s3,
    irq_event,
    irq
);

  `include "ml_regs.vh"
  `include "ml_sizes.vh"

  input wire clk;
  input wire rst_n;

  input wire host_access_valid_s2;
  input wire host_access_write_s2;
  input wire host_select_global_s2;
  input wire [ML_AXIL_ADDR_BITS-1:0] host_access_address_s2;
  input wire [ML_AXIL_DATA_BITS-1:0] host_access_data_s2;

  output reg [ML_AXIL_DATA_BITS-1:0] irq_read_data_s3;

  input wire [IRQ_BITS-1:0] irq_event;

  output reg irq;

  reg  [IRQ_BITS-1:0] irq_status;
  reg  [IRQ_BITS-1:0] irq_enable;

  wire                irq_status_hit;
  wire                irq_enable_hit;
  wire [IRQ_BITS-1:0] irq_clear;

  wire                unused_access_bits;

  assign unused_access_bits = ^{host_access_address_s2[15:8], host_access_data_s2[31:IRQ_BITS]};

  // DECODE
  assign irq_status_hit = host_access_valid_s2 && host_select_global_s2 &&
      host_access_address_s2[7:0] == REG_IRQ_STATUS[7:0];
  assign irq_enable_hit = host_access_valid_s2 && host_select_global_s2 &&
      host_access_address_s2[7:0] == REG_IRQ_ENABLE[7:0];

  // An event in the cycle of a clear wins, so no event is lost.
  assign irq_clear = (irq_status_hit && host_access_write_s2) ?
      host_access_data_s2[IRQ_BITS-1:0] : {IRQ_BITS{1'b0}};

  // STATUS AND ENABLE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {IRQ_BITS{1'b0}};
      irq_enable <= {IRQ_BITS{1'b0}};
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_event;
      if (irq_enable_hit && host_access_write_s2) begin
        irq_enable <= host_access_data_s2[IRQ_BITS-1:0];
      end
    end
  end

  // READ DATA
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_read_data_s3 <= 32'd0;
    end else if (irq_status_hit && !host_access_write_s2) begin
      irq_read_data_s3 <= {{(32 - IRQ_BITS) {1'b0}}, irq_status};
    end else if (irq_enable_hit && !host_access_write_s2) begin
      irq_read_data_s3 <= {{(32 - IRQ_BITS) {1'b0}}, irq_enable};
    end else begin
      irq_read_data_s3 <= 32'd0;
    end
  end

  // OUTPUT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status & irq_enable);
    end
  end

endmodule
