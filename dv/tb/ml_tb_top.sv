`timescale 1ps / 10fs

`include "ml_acq_ref_pkg.svh"

module ml_tb_top;
  import ml_env_pkg::*;

  localparam realtime CORE_PERIOD = 1879.84;  // 531.96 MHz
  localparam realtime CORE_HALF = CORE_PERIOD / 2.0;

  // CLOCKS AND RESETS
  logic    clk_core = 0;
  logic    clk_sample = 0;
  logic    rst_core_n = 1;
  logic    rst_sample_n = 1;
  logic    event_in = 0;
  wire     irq;
  wire     pps;
  wire     combined_reset_n = rst_core_n & rst_sample_n;
  realtime sample_phase_delay;
  int      sample_phase_cycle;

  ml_axil_if axil_if (
      .clk  (clk_core),
      .rst_n(rst_core_n)
  );
  ml_axi_if axi_if (
      .clk  (clk_core),
      .rst_n(rst_core_n)
  );
  ml_rf_if rf_if (.clk_sample(clk_sample));

  initial forever #(CORE_HALF) clk_core = ~clk_core;

  // Power-on reset. Flops start from random values, and one whose reset input
  // starts low sees no falling edge, so it is cleared only by the first clock edge.
  // Assertions are therefore off until two edges of each clock have passed in reset.
  initial begin
    $assertoff;
    #1;
    rst_core_n   = 0;
    rst_sample_n = 0;
    repeat (2) @(posedge clk_sample);
    $asserton;
  end

  // The sample clock follows every 13th core edge after a fixed delay, so the ratio is exact
  // and only the phase changes from test to test.
  initial begin
    automatic int seed = 1;
    automatic int unsigned phase_ps;
    void'($value$plusargs("seed=%d", seed));
    phase_ps = 100 + (32'(seed) * 32'd2654435761 >> 8) % 800;
    sample_phase_cycle = int'((32'(seed) * 32'd40503) % 13);
    void'($value$plusargs("sample_phase_ps=%d", phase_ps));
    void'($value$plusargs("sample_phase_cycle=%d", sample_phase_cycle));
    sample_phase_delay = realtime'(phase_ps);
    $display("clock: clk_sample at core edge %0d of 13 plus %0d ps", sample_phase_cycle, phase_ps);
    forever begin
      for (int edge_number = 0; edge_number < ML_SLOT_CYCLES; edge_number++) begin
        @(posedge clk_core);
        if (edge_number == sample_phase_cycle)
          fork
            #(sample_phase_delay) clk_sample = 1;
          join_none
        if (edge_number == (sample_phase_cycle + 6) % ML_SLOT_CYCLES)
          fork
            #(sample_phase_delay) clk_sample = 0;
          join_none
      end
    end
  end

  // SAMPLE EDGES AND RF HISTORY
  // rf_history[k] holds the six codes present at rising sample edge k.
  int unsigned sample_edges = 0;
  bit [23:0] rf_history[$];
  int unsigned combined_rises[$];  // sample edge count when the combined reset rose
  ml_rf_gen rf;

  always @(posedge clk_sample) sample_edges <= sample_edges + 1;

  // CLOCK RATIO
  realtime last_sample_edge = 0;
  always @(posedge clk_sample) begin
    automatic realtime spacing = $realtime - last_sample_edge;
    if (sample_edges > 1 && (spacing > 13.0 * CORE_PERIOD + 0.01 || spacing < 13.0 * CORE_PERIOD - 0.01))
      fail($sformatf("clk_sample period %f ps", spacing));
    last_sample_edge <= $realtime;
  end

  always @(posedge combined_reset_n) combined_rises.push_back(sample_edges);

  initial begin
    bit [3:0] codes[2*ML_BANDS];
    rf_history.push_back(0);  // present at the first edge
    forever begin
      @(negedge clk_sample);
      if (rf == null) codes = '{default: 4'h0};
      else rf.next(codes);
      rf_if.l1_i = codes[0];
      rf_if.l1_q = codes[1];
      rf_if.l2_i = codes[2];
      rf_if.l2_q = codes[3];
      rf_if.l5_i = codes[4];
      rf_if.l5_q = codes[5];
      rf_history.push_back({codes[5], codes[4], codes[3], codes[2], codes[1], codes[0]});
    end
  end

  initial begin
    rf_if.l1_i = 0;
    rf_if.l1_q = 0;
    rf_if.l2_i = 0;
    rf_if.l2_q = 0;
    rf_if.l5_i = 0;
    rf_if.l5_q = 0;
  end

  // DEVICE UNDER TEST
  ml_baseband dut (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .clk_sample    (clk_sample),
      .rst_sample_n  (rst_sample_n),
      .rf_l1_i       (rf_if.l1_i),
      .rf_l1_q       (rf_if.l1_q),
      .rf_l2_i       (rf_if.l2_i),
      .rf_l2_q       (rf_if.l2_q),
      .rf_l5_i       (rf_if.l5_i),
      .rf_l5_q       (rf_if.l5_q),
      .s_axil_awvalid(axil_if.awvalid),
      .s_axil_awready(axil_if.awready),
      .s_axil_awaddr (axil_if.awaddr),
      .s_axil_awprot (axil_if.awprot),
      .s_axil_wvalid (axil_if.wvalid),
      .s_axil_wready (axil_if.wready),
      .s_axil_wdata  (axil_if.wdata),
      .s_axil_wstrb  (axil_if.wstrb),
      .s_axil_bvalid (axil_if.bvalid),
      .s_axil_bready (axil_if.bready),
      .s_axil_bresp  (axil_if.bresp),
      .s_axil_arvalid(axil_if.arvalid),
      .s_axil_arready(axil_if.arready),
      .s_axil_araddr (axil_if.araddr),
      .s_axil_arprot (axil_if.arprot),
      .s_axil_rvalid (axil_if.rvalid),
      .s_axil_rready (axil_if.rready),
      .s_axil_rdata  (axil_if.rdata),
      .s_axil_rresp  (axil_if.rresp),
      .m_axi_awvalid (axi_if.awvalid),
      .m_axi_awready (axi_if.awready),
      .m_axi_awid    (axi_if.awid),
      .m_axi_awaddr  (axi_if.awaddr),
      .m_axi_awlen   (axi_if.awlen),
      .m_axi_awsize  (axi_if.awsize),
      .m_axi_awburst (axi_if.awburst),
      .m_axi_awcache (axi_if.awcache),
      .m_axi_awprot  (axi_if.awprot),
      .m_axi_wvalid  (axi_if.wvalid),
      .m_axi_wready  (axi_if.wready),
      .m_axi_wdata   (axi_if.wdata),
      .m_axi_wstrb   (axi_if.wstrb),
      .m_axi_wlast   (axi_if.wlast),
      .m_axi_bvalid  (axi_if.bvalid),
      .m_axi_bready  (axi_if.bready),
      .m_axi_bid     (axi_if.bid),
      .m_axi_bresp   (axi_if.bresp),
      .irq           (irq),
      .pps           (pps),
      .event_in      (event_in)
  );

  // PROBES INSIDE THE BLOCK
  // Every read of a net inside the block goes through these wires. The netlist holds
  // such buses only as single bits, so the gate build defines ML_GATE_NETLIST, ties the
  // wires low, and a test that needs them fails in probes_present.
`ifdef ML_GATE_NETLIST
  localparam bit INTERNAL_PROBES = 0;
  wire [ML_BANDS-1:0] probe_loop_cmd_valid = '0;
  wire [ML_BANDS-1:0] probe_loop_cmd_ready = '0;
  wire [ML_BANDS*CMD_BITS-1:0] probe_loop_cmd_data = '0;
  wire probe_loop_job_valid = 1'b0;
  wire probe_loop_job_ready = 1'b0;
  wire [ML_ACQ_JOB_BITS-1:0] probe_loop_job_data = '0;
`else
  localparam bit INTERNAL_PROBES = 1;
  wire [ML_BANDS-1:0] probe_loop_cmd_valid = dut.loop_cmd_valid;
  wire [ML_BANDS-1:0] probe_loop_cmd_ready = dut.loop_cmd_ready;
  wire [ML_BANDS*CMD_BITS-1:0] probe_loop_cmd_data = dut.loop_cmd_data;
  wire probe_loop_job_valid = dut.loop_job_valid;
  wire probe_loop_job_ready = dut.loop_job_ready;
  wire [ML_ACQ_JOB_BITS-1:0] probe_loop_job_data = dut.loop_job_data;
`endif

  // CORE EDGES AND PPS
  // At a falling edge, core_edges is the number of the rising edge that began the cycle.
  longint unsigned core_edges = 0;
  longint unsigned slot_base_edge;  // edge that begins slot 0 after the latest core reset
  bit pps_allowed = 0;  // set by a test that programs PPS
  bit pps_high = 0;
  longint unsigned pps_rises[$];
  longint unsigned pps_falls[$];

  always @(posedge clk_core) core_edges <= core_edges + 1;

  always @(negedge clk_core) begin
    if (pps === 1'b1 && !pps_high) pps_rises.push_back(core_edges);
    if (pps === 1'b0 && pps_high) pps_falls.push_back(core_edges);
    pps_high <= pps === 1'b1;
  end

  // PORT CHECKS
  always @(negedge clk_core) begin
    if (!pps_allowed && pps !== 1'b0) fail("pps is not held low");
    if (!rst_core_n && (axil_if.awready || axil_if.wready || axil_if.bvalid || axil_if.arready ||
                        axil_if.rvalid || irq))
      fail("AXI4-Lite ready or valid, or irq, high during core reset");
  end

  // RESET CONTROL
  // Resets are released a quarter period after a falling core edge, away from every edge.
  // The core leaves reset two edges after the rise, and the slot counter starts there.
  task automatic release_core_reset();
    @(negedge clk_core);
    #(CORE_HALF / 2.0) rst_core_n = 1;
    slot_base_edge = core_edges + 2;
  endtask

  task automatic release_sample_reset();
    @(negedge clk_core);
    #(CORE_HALF / 2.0) rst_sample_n = 1;
  endtask

  task automatic assert_core_reset();
    @(negedge clk_core);
    #(CORE_HALF / 2.0) rst_core_n = 0;
  endtask

  task automatic assert_sample_reset();
    @(negedge clk_core);
    #(CORE_HALF / 2.0) rst_sample_n = 0;
  endtask

  // Codes of input sample n, using the latest start; returns 0 for a slot before it
  function automatic bit sample_of_slot(int unsigned slot, int unsigned start_slot,
                                        int unsigned rise_index, output bit [23:0] codes);
    int unsigned edge_number;
    if (slot < start_slot) return 0;
    edge_number = combined_rises[rise_index] + 2 + (slot - start_slot);
    if (edge_number >= rf_history.size()) return 0;
    codes = rf_history[edge_number];
    return 1;
  endfunction

  // REGISTER HEADER CHECK
  import "DPI-C" function int ml_header_entries();
  import "DPI-C" function string ml_header_name(int index);
  import "DPI-C" function longint unsigned ml_header_value(int index);
  import "DPI-C" function int ml_header_missing();
  import "DPI-C" function int unsigned ml_header_record_field(
    input bit [511:0] record,
    int lsb,
    int width
  );
  import "DPI-C" function int ml_header_dump_corr(
    input bit [511:0] record,
    int k,
    int quadrature
  );

  // ENVIRONMENT
  ml_axil_driver axil;
  ml_axi_memory  memory;
  ml_firmware    firmware;

  `include "ml_tb_expect.svh"
  `include "ml_tb_regs_map.svh"
  `include "ml_tb_tests.svh"

  initial begin
    automatic string test_name = "host_regs";
    automatic int seed = 1;
    $timeformat(-9, 3, " ns", 0);
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    axil = new(axil_if, 64'(seed) * 3 + 1);
    memory = new(axi_if, 64'(seed) * 5 + 2);
    firmware = new(axil);
    axil.idle();
    memory.reset_state();
    fork
      memory.run();
    join_none
    run_test(test_name, seed);
    final_report(test_name);
    $finish;
  end
endmodule
