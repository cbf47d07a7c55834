// Reset of the synthesized block from unknown state, in Icarus.
`timescale 1ps / 1ps

module ml_gate_reset_tb;

  `include "ml_sizes.vh"

  localparam integer CORE_PERIOD = 1880;
  localparam integer SAMPLE_PERIOD = 13 * CORE_PERIOD;
  localparam integer CONTROLS = 10;
  localparam integer RESET_CYCLES = 3 * 13;  // three sample periods
  localparam integer SETTLE_CYCLES = 8;  // synchronizers and the sample-side bridge
  localparam integer WATCH_CYCLES = 400;

  reg clk_core;
  reg clk_sample;
  reg rst_core_n;
  reg rst_sample_n;
  reg [ML_RF_BITS-1:0] rf_l1_i;
  reg [ML_RF_BITS-1:0] rf_l1_q;
  reg [ML_RF_BITS-1:0] rf_l2_i;
  reg [ML_RF_BITS-1:0] rf_l2_q;
  reg [ML_RF_BITS-1:0] rf_l5_i;
  reg [ML_RF_BITS-1:0] rf_l5_q;
  reg event_in;

  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire [ML_AXI_RESP_BITS-1:0] s_axil_bresp;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire [ML_AXIL_DATA_BITS-1:0] s_axil_rdata;
  wire [ML_AXI_RESP_BITS-1:0] s_axil_rresp;
  wire m_axi_awvalid;
  wire [ML_AXI_ID_BITS-1:0] m_axi_awid;
  wire [ML_AXI_ADDR_BITS-1:0] m_axi_awaddr;
  wire [ML_AXI_LEN_BITS-1:0] m_axi_awlen;
  wire [ML_AXI_SIZE_BITS-1:0] m_axi_awsize;
  wire [ML_AXI_BURST_BITS-1:0] m_axi_awburst;
  wire [ML_AXI_CACHE_BITS-1:0] m_axi_awcache;
  wire [ML_AXI_PROT_BITS-1:0] m_axi_awprot;
  wire m_axi_wvalid;
  wire [ML_AXI_DATA_BITS-1:0] m_axi_wdata;
  wire [ML_AXI_DATA_BITS/8-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_bready;
  wire irq;
  wire pps;

  // Idle host and memory
  ml_baseband dut (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .clk_sample    (clk_sample),
      .rst_sample_n  (rst_sample_n),
      .rf_l1_i       (rf_l1_i),
      .rf_l1_q       (rf_l1_q),
      .rf_l2_i       (rf_l2_i),
      .rf_l2_q       (rf_l2_q),
      .rf_l5_i       (rf_l5_i),
      .rf_l5_q       (rf_l5_q),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr ({ML_AXIL_ADDR_BITS{1'b0}}),
      .s_axil_awprot ({ML_AXI_PROT_BITS{1'b0}}),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  ({ML_AXIL_DATA_BITS{1'b0}}),
      .s_axil_wstrb  ({ML_AXIL_DATA_BITS/8{1'b0}}),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr ({ML_AXIL_ADDR_BITS{1'b0}}),
      .s_axil_arprot ({ML_AXI_PROT_BITS{1'b0}}),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b1),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b1),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     ({ML_AXI_ID_BITS{1'b0}}),
      .m_axi_bresp   ({ML_AXI_RESP_BITS{1'b0}}),
      .irq           (irq),
      .pps           (pps),
      .event_in      (event_in)
  );

  // CLOCKS
  initial begin
    clk_core = 1'b0;
    forever #(CORE_PERIOD / 2) clk_core = ~clk_core;
  end

  initial begin
    clk_sample = 1'b0;
    forever #(SAMPLE_PERIOD / 2) clk_sample = ~clk_sample;
  end

  // RF NOISE
  always @(posedge clk_sample) begin
    {rf_l1_i, rf_l1_q, rf_l2_i, rf_l2_q} <= $random;
    {rf_l5_i, rf_l5_q} <= $random;
  end

  // CONTROL OUTPUTS
  wire [CONTROLS-1:0] controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    irq,
    pps
  };
  // Outputs that must be low while the core is in reset
  wire [CONTROLS-1:0] low_in_reset = 10'b11_1111_1110;

  function [8*16-1:0] control_name;
    input integer index;
    begin
      case (index)
        9: control_name = "s_axil_awready";
        8: control_name = "s_axil_wready";
        7: control_name = "s_axil_bvalid";
        6: control_name = "s_axil_arready";
        5: control_name = "s_axil_rvalid";
        4: control_name = "m_axi_awvalid";
        3: control_name = "m_axi_wvalid";
        2: control_name = "m_axi_bready";
        1: control_name = "irq";
        default: control_name = "pps";
      endcase
    end
  endfunction

  integer errors;
  reg [CONTROLS-1:0] reported;
  reg in_core_reset;
  reg watching;

  // One line for the first unknown or wrong cycle of each output
  always @(negedge clk_core) begin : check
    integer index;
    if (watching) begin
      for (index = 0; index < CONTROLS; index = index + 1) begin
        if (!reported[index] && controls[index] !== 1'b0 && controls[index] !== 1'b1) begin
          $display("ERROR: %0s is %b at %0t ps", control_name(index), controls[index], $time);
          reported[index] = 1'b1;
          errors = errors + 1;
        end else if (!reported[index] && in_core_reset && low_in_reset[index] &&
                     controls[index] !== 1'b0) begin
          $display("ERROR: %0s is high in core reset at %0t ps", control_name(index), $time);
          reported[index] = 1'b1;
          errors = errors + 1;
        end
      end
    end
  end

  task core_cycles;
    input integer count;
    begin
      repeat (count) @(posedge clk_core);
    end
  endtask

  // SEQUENCE
  // Every register starts unknown. The core reset is pulsed alone with the sample
  // reset high. With +reset=sample the sample reset is then pulsed alone while the
  // core runs, and the outputs are watched through it.
  reg [8*8-1:0] reset_name;
  initial begin
    errors = 0;
    reported = 0;
    watching = 1'b0;
    in_core_reset = 1'b0;
    event_in = 1'b0;
    rst_core_n = 1'b1;
    rst_sample_n = 1'b1;
    if (!$value$plusargs("reset=%s", reset_name)) reset_name = "core";
    core_cycles(4);

    rst_core_n = 1'b0;
    core_cycles(2);
    in_core_reset = 1'b1;
    watching = 1'b1;
    core_cycles(RESET_CYCLES);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    core_cycles(2);
    in_core_reset = 1'b0;
    core_cycles(SETTLE_CYCLES + WATCH_CYCLES);

    if (reset_name == "sample") begin
      @(negedge clk_core);
      rst_sample_n = 1'b0;
      core_cycles(RESET_CYCLES);
      @(negedge clk_core);
      rst_sample_n = 1'b1;
      core_cycles(SETTLE_CYCLES + WATCH_CYCLES);
    end else if (reset_name != "core") begin
      $display("ERROR: unknown +reset=%0s", reset_name);
      errors = errors + 1;
    end

    if (errors == 0) $display("TEST PASSED: %0s reset, every control output known", reset_name);
    else $display("TEST FAILED: %0s reset, %0d errors", reset_name, errors);
    $finish;
  end

endmodule
