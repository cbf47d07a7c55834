module ml_host_tb;

  // REGISTER MAP VALUES
  localparam logic [31:0] ID_VALUE = 32'h4D47_4E53;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;
  localparam int BANDS = 3;
  localparam int CMD_BITS = 116;
  localparam int RESULT_BITS = 45;
  localparam int PROFILE_BITS = 289;
  localparam int PROFILE_REGS = 14;
  localparam logic [31:0] IRQ_ALL = 32'h7FFF_FFFF;
  localparam logic [31:0] IRQ_ENTRY_LATE = 32'h4000_0000;
  localparam int SOURCES = 7;

  localparam logic [15:0] A_ID = 16'h000;
  localparam logic [15:0] A_VERSION = 16'h004;
  localparam logic [15:0] A_CTRL = 16'h008;
  localparam logic [15:0] A_STATUS = 16'h00C;
  localparam logic [15:0] A_BLOCK = 16'h010;
  localparam logic [15:0] A_IRQ_STATUS = 16'h014;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h018;
  localparam logic [15:0] A_FE_START = 16'h020;
  localparam logic [15:0] A_FE_RESTARTS = 16'h02C;
  localparam logic [15:0] A_OVERRUNS = 16'h030;
  localparam logic [15:0] A_CMD_STATUS = 16'h040;
  localparam logic [15:0] A_CMD_REJECTS = 16'h050;
  localparam logic [15:0] A_CMD_ARG0 = 16'h060;
  localparam logic [15:0] A_CMD_ARG1 = 16'h064;
  localparam logic [15:0] A_CMD_ARG2 = 16'h068;
  localparam logic [15:0] A_DUMP_DROPS = 16'h070;
  localparam logic [15:0] A_STALE_DROPS = 16'h074;

  localparam int R_ADDR = 'h00;
  localparam int R_SIZE = 'h04;
  localparam int R_WRITE = 'h08;
  localparam int R_READ = 'h0C;
  localparam int R_CTRL = 'h10;
  localparam int R_STATUS = 'h14;
  localparam int R_DROPS = 'h18;
  localparam int R_MARK = 'h1C;

  // Command opcodes and the command and result word layout.
  localparam logic [3:0] OP_WRITE = 0, OP_ENABLE = 1, OP_DISABLE = 2, OP_PARK = 3;
  localparam logic [3:0] OP_INIT = 4, OP_SLEW = 5, OP_START = 6, OP_NCO = 7;
  localparam logic [3:0] OP_CL_PHASE = 8, OP_READ = 9, OP_OVERLAY = 10;

  // Table page of the L1 band
  localparam logic [15:0] A_TABLE_INDEX = 16'hA00;
  localparam logic [15:0] A_TABLE_DATA = 16'hA04;
  localparam logic [15:0] A_TABLE_STATUS = 16'hA08;

  function automatic logic [15:0] ring_address(int ring, int offset);
    return 16'('h400 + 32 * ring + offset);
  endfunction

  function automatic logic [15:0] channel_address(int band, int channel, int offset);
    return 16'('h8000 + 'h2000 * band + 'h100 * channel + offset);
  endfunction

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // The reset falls once at the start, so the asynchronous reset is seen.
  initial #2 rst_n = 1'b0;

  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  logic s_axil_awvalid = 0, s_axil_awready;
  logic [15:0] s_axil_awaddr = 0;
  logic [ 2:0] s_axil_awprot = 0;
  logic s_axil_wvalid = 0, s_axil_wready;
  logic [31:0] s_axil_wdata = 0;
  logic [ 3:0] s_axil_wstrb = 0;
  logic s_axil_bvalid, s_axil_bready = 0;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 0, s_axil_arready;
  logic [15:0] s_axil_araddr = 0;
  logic [ 2:0] s_axil_arprot = 0;
  logic s_axil_rvalid, s_axil_rready = 0;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;

  logic m_axi_awvalid, m_axi_awready;
  logic [ 1:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic [ 3:0] m_axi_awcache;
  logic [ 2:0] m_axi_awprot;
  logic m_axi_wvalid, m_axi_wready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid, m_axi_bready;
  logic [1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic irq;

  logic [31:0] fe_block = 0;
  logic fe_block_boundary = 0;
  logic fe_running = 0;
  logic [31:0] fe_start_index = 0, fe_gap_count = 0, fe_slip_count = 0, fe_restart_count = 0;
  logic fe_stream_event = 0;
  logic [2:0] cfg_dc_enable;
  logic [11:0] cfg_dc_shift;
  logic [23:0] cfg_gain;
  logic [1155:0] profile_bus;

  logic sched_pass_start = 0;
  logic [2:0] host_cmd_valid, host_cmd_ready;
  logic [347:0] host_cmd_data;
  logic [  2:0] host_result_valid;
  logic [134:0] host_result_data;
  logic [ 14:0] status_channel;
  logic [ 95:0] status_word;
  logic [95:0] sched_cmd_status = 0, sched_reject_count = 0, sched_overrun_count = 0;
  logic [95:0] sched_stale_count = 0;
  logic [2:0] sched_reject_event = 0, sched_overrun_event = 0;
  logic [  2:0] sched_entry_late_event = 0;

  logic [  2:0] dump_valid;
  logic [  5:0] dump_beat;
  logic [383:0] dump_data;
  logic [  2:0] dump_raw_log;
  logic meas_record_valid, acq_record_valid, loop_record_valid, sym_record_valid;
  logic [1:0] meas_record_beat, acq_record_beat, loop_record_beat, sym_record_beat;
  logic [127:0] meas_record_data, acq_record_data, loop_record_data, sym_record_data;
  logic meas_record_ready, acq_record_ready, loop_record_ready, sym_record_ready;
  logic cfg_apply;

  // UNIT REGISTER BUS
  logic [2:0] fe_reg_request;
  logic loop_reg_request, sym_reg_request, acq_reg_request, time_reg_request;
  logic table_reg_request;
  logic ureg_write;
  logic [15:0] ureg_address;
  logic [31:0] ureg_write_data;
  logic [2:0] fe_reg_done = 0, fe_reg_error = 0;
  logic [95:0] fe_reg_read_data = 0;
  logic loop_reg_done = 0, loop_reg_error = 0;
  logic [31:0] loop_reg_read_data = 0;
  logic sym_reg_done = 0, sym_reg_error = 0;
  logic [31:0] sym_reg_read_data = 0;
  logic acq_reg_done = 0, acq_reg_error = 0;
  logic [31:0] acq_reg_read_data = 0;
  logic time_reg_done = 0, time_reg_error = 0;
  logic [31:0] time_reg_read_data = 0;
  logic table_reg_done = 0, table_reg_error = 0;
  logic [31:0] table_reg_read_data = 0;
  logic [2:0] fe_irq_event = 0, loop_irq_event = 0;
  logic [1:0] acq_irq_event = 0, sym_irq_event = 0, time_irq_event = 0;
  logic loop_stale_event = 0, sym_stale_event = 0;

  ml_host u_dut (.*);

  // RESULT BOOKKEEPING
  int errors = 0;
  int checks = 0;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // AXI4-LITE MANAGER
  int bready_delay_max = 0;

  task automatic axil_write_strobe(input logic [15:0] address, input logic [31:0] data,
                                   input logic [3:0] strobe, output logic [1:0] response);
    @(negedge clk);
    s_axil_awvalid = 1;
    s_axil_awaddr  = address;
    s_axil_wvalid  = 1;
    s_axil_wdata   = data;
    s_axil_wstrb   = strobe;
    do @(posedge clk); while (!(s_axil_awready && s_axil_wready));
    @(negedge clk);
    s_axil_awvalid = 0;
    s_axil_wvalid  = 0;
    repeat ($urandom_range(bready_delay_max, 0)) @(negedge clk);
    s_axil_bready = 1;
    do @(posedge clk); while (!s_axil_bvalid);
    response = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 0;
  endtask

  task automatic axil_write(input logic [15:0] address, input logic [31:0] data,
                            input logic [1:0] expected = OKAY);
    logic [1:0] response;
    axil_write_strobe(address, data, 4'hF, response);
    check(response == expected, $sformatf(
          "write 0x%04x response %0d, expected %0d", address, response, expected));
  endtask

  task automatic axil_read_raw(input logic [15:0] address, output logic [31:0] data,
                               output logic [1:0] response);
    @(negedge clk);
    s_axil_arvalid = 1;
    s_axil_araddr  = address;
    do @(posedge clk); while (!s_axil_arready);
    @(negedge clk);
    s_axil_arvalid = 0;
    repeat ($urandom_range(bready_delay_max, 0)) @(negedge clk);
    s_axil_rready = 1;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    response = s_axil_rresp;
    @(negedge clk);
    s_axil_rready = 0;
  endtask

  task automatic axil_read(input logic [15:0] address, output logic [31:0] data);
    logic [1:0] response;
    axil_read_raw(address, data, response);
    check(response == OKAY, $sformatf("read 0x%04x response %0d", address, response));
  endtask

  task automatic expect_read(input logic [15:0] address, input logic [31:0] expected,
                             input logic [1:0] expected_response = OKAY);
    logic [31:0] data;
    logic [ 1:0] response;
    axil_read_raw(address, data, response);
    check(response == expected_response, $sformatf(
          "read 0x%04x response %0d, expected %0d", address, response, expected_response));
    check(data == expected, $sformatf(
          "read 0x%04x returned 0x%08x, expected 0x%08x", address, data, expected));
  endtask

  // SCHEDULER MODEL
  // Commands are accepted with a controllable stall and answered in order
  // after a random delay. READ returns a value made from band, channel and
  // lane, so a misrouted result is seen.
  typedef struct {
    int band;
    logic [CMD_BITS-1:0] word;
  } command_t;

  command_t command_log[$];
  logic [CMD_BITS-1:0] result_queue[BANDS][$];
  int result_time[BANDS][$];
  bit sched_stall[BANDS];
  int sched_ready_percent = 100;
  int result_delay_max = 6;

  function automatic logic [31:0] lane_value(int band, int channel, int lane);
    return 32'hC0DE_0000 ^ {4'h0, band[3:0], channel[7:0], lane[7:0], 4'h5, band[3:0]};
  endfunction

  function automatic logic [31:0] status_value(int band, int channel);
    return 32'h0000_0200 | (band << 4) | (channel & 7) | (channel << 20);
  endfunction

  logic [  2:0] sched_ready_q = 0;
  logic [  2:0] result_valid_q = 0;
  logic [134:0] result_data_q = 0;
  logic [ 95:0] status_word_q = 0;

  assign host_cmd_ready = sched_ready_q;
  assign host_result_valid = result_valid_q;
  assign host_result_data = result_data_q;
  assign status_word = status_word_q;

  always @(posedge clk) begin
    for (int band = 0; band < BANDS; band++) begin
      logic [CMD_BITS-1:0] word;
      word = host_cmd_data[band*CMD_BITS+:CMD_BITS];
      status_word_q[band*32+:32] <= status_value(band, int'(status_channel[band*5+:5]));
      if (host_cmd_valid[band] && sched_ready_q[band]) begin
        command_log.push_back('{band, word});
        result_queue[band].push_back(word);
        result_time[band].push_back(cycle + 2 + $urandom_range(result_delay_max, 0));
      end
      sched_ready_q[band]  <= !sched_stall[band] && ($urandom_range(99, 0) < sched_ready_percent);
      result_valid_q[band] <= 1'b0;
      if (result_queue[band].size() > 0 && result_time[band][0] <= cycle) begin
        logic [CMD_BITS-1:0] done;
        logic [RESULT_BITS-1:0] result;
        done = result_queue[band].pop_front();
        void'(result_time[band].pop_front());
        result = '0;
        result[35+:4] = done[107+:4];
        result[39+:5] = done[102+:5];
        if (done[107+:4] == OP_READ) begin
          result[31:0] = lane_value(band, int'(done[102+:5]), int'(done[96+:6]));
        end
        result_valid_q[band] <= 1'b1;
        result_data_q[band*RESULT_BITS+:RESULT_BITS] <= result;
      end
    end
  end

  // MEMORY MODEL
  // Bursts are stored by address. A response code can be forced for one
  // address, and the ready and response timing can be held or randomized.
  typedef struct {
    logic [1:0]  id;
    logic [31:0] address;
  } write_address_t;

  typedef struct {
    logic [1:0] id;
    logic [1:0] response;
    int         time_due;
  } response_t;

  logic [127:0] memory[logic [31:0]];
  logic [31:0] burst_log_address[$];
  logic [511:0] burst_log_record[$];
  int memory_writes = 0;
  write_address_t address_queue[$];
  logic [127:0] beat_queue[$];
  response_t response_queue[$];
  bit memory_stall = 0;
  bit response_hold = 0;
  int memory_ready_percent = 100;
  int response_delay_max = 4;
  logic [31:0] error_address = 32'hFFFF_FFC0;
  logic [1:0] error_code = SLVERR;
  int memory_beat = 0;

  logic awready_q = 0, wready_q = 0, bvalid_q = 0;
  logic [1:0] bid_q = 0, bresp_q = 0;

  assign m_axi_awready = awready_q;
  assign m_axi_wready = wready_q;
  assign m_axi_bvalid = bvalid_q;
  assign m_axi_bid = bid_q;
  assign m_axi_bresp = bresp_q;

  always @(posedge clk) begin
    if (m_axi_awvalid && m_axi_awready) begin
      check(
          m_axi_awlen == 3 && m_axi_awsize == 4 && m_axi_awburst == 2'b01 &&
                m_axi_awcache == 4'b0011 && m_axi_awprot == 0,
          "AW attributes");
      address_queue.push_back('{m_axi_awid, m_axi_awaddr});
    end
    if (m_axi_wvalid && m_axi_wready) begin
      check(m_axi_wstrb == 16'hFFFF, "write strobes");
      check(m_axi_wlast == (memory_beat == 3), "wlast position");
      memory_beat = (memory_beat + 1) % 4;
      beat_queue.push_back(m_axi_wdata);
    end
    while (address_queue.size() > 0 && beat_queue.size() >= 4) begin
      write_address_t request;
      logic [1:0] code;
      request = address_queue.pop_front();
      for (int beat = 0; beat < 4; beat++) begin
        memory[request.address+16*beat] = beat_queue.pop_front();
      end
      memory_writes++;
      begin
        logic [511:0] burst;
        for (int beat = 0; beat < 4; beat++) burst[beat*128+:128] = memory[request.address+16*beat];
        burst_log_address.push_back(request.address);
        burst_log_record.push_back(burst);
      end
      code = (request.address == error_address) ? error_code : OKAY;
      response_queue.push_back('{request.id, code, cycle + 1 + $urandom_range(response_delay_max, 0)
                               });
    end
    if (bvalid_q && m_axi_bready) bvalid_q <= 1'b0;
    if ((!bvalid_q || m_axi_bready) && !response_hold && response_queue.size() > 0 &&
        response_queue[0].time_due <= cycle) begin
      response_t response;
      response = response_queue.pop_front();
      bvalid_q <= 1'b1;
      bid_q <= response.id;
      bresp_q <= response.response;
    end
    awready_q <= !memory_stall && ($urandom_range(99, 0) < memory_ready_percent);
    wready_q  <= !memory_stall && ($urandom_range(99, 0) < memory_ready_percent);
  end

  // RECORD SOURCES
  // Each source sends four beats on consecutive cycles without waiting.
  logic source_valid[SOURCES];
  logic [1:0] source_beat[SOURCES];
  logic [127:0] source_data[SOURCES];
  logic source_keep[SOURCES];
  int source_sequence[SOURCES];

  initial begin
    for (int source = 0; source < SOURCES; source++) begin
      source_valid[source] = 0;
      source_beat[source] = 0;
      source_data[source] = 0;
      source_keep[source] = 0;
      source_sequence[source] = 0;
    end
  end

  for (genvar band = 0; band < BANDS; band++) begin : g_dump
    assign dump_valid[band] = source_valid[band];
    assign dump_beat[band*2+:2] = source_beat[band];
    assign dump_data[band*128+:128] = source_data[band];
    assign dump_raw_log[band] = source_keep[band];
  end
  assign meas_record_valid = source_valid[3];
  assign meas_record_beat  = source_beat[3];
  assign meas_record_data  = source_data[3];
  assign acq_record_valid  = source_valid[4];
  assign acq_record_beat   = source_beat[4];
  assign acq_record_data   = source_data[4];
  assign loop_record_valid = source_valid[5];
  assign loop_record_beat  = source_beat[5];
  assign loop_record_data  = source_data[5];
  assign sym_record_valid  = source_valid[6];
  assign sym_record_beat   = source_beat[6];
  assign sym_record_data   = source_data[6];

  function automatic logic [511:0] make_record(int source, int number);
    logic [511:0] record;
    for (int word = 0; word < 16; word++) begin
      record[word*32+:32] = {source[3:0], number[11:0], word[3:0], 12'hA5C} ^ (word * 32'h0101_0001);
    end
    return record;
  endfunction

  task automatic send_record(input int source, input bit keep, output logic [511:0] record);
    record = make_record(source, source_sequence[source]);
    source_sequence[source]++;
    for (int beat = 0; beat < 4; beat++) begin
      @(negedge clk);
      source_valid[source] = 1;
      source_beat[source]  = beat[1:0];
      source_data[source]  = record[beat*128+:128];
      source_keep[source]  = keep;
    end
    @(negedge clk);
    source_valid[source] = 0;
    source_keep[source]  = 0;
  endtask

  function automatic logic [511:0] memory_record(logic [31:0] address);
    logic [511:0] record;
    for (int beat = 0; beat < 4; beat++) begin
      if (memory.exists(address + 16 * beat)) begin
        record[beat*128+:128] = memory[address+16*beat];
      end else begin
        record[beat*128+:128] = 'x;
      end
    end
    return record;
  endfunction

  task automatic wait_ring_write(input int ring, input logic [31:0] expected,
                                 input int limit = 2000);
    logic [31:0] value;
    int waited = 0;
    do begin
      axil_read(ring_address(ring, R_WRITE), value);
      waited++;
    end while (value != expected && waited < limit);
    check(value == expected, $sformatf("ring %0d R_WRITE %0d, expected %0d", ring, value, expected
          ));
  endtask

  task automatic wait_idle_memory();
    int waited = 0;
    while ((address_queue.size() > 0 || response_queue.size() > 0 || bvalid_q ||
            m_axi_awvalid || m_axi_wvalid) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(20);
  endtask

  task automatic expect_irq_bits(input logic [31:0] mask, input logic [31:0] expected,
                                 input string what);
    logic [31:0] status;
    axil_read(A_IRQ_STATUS, status);
    check((status & mask) == expected, $sformatf(
          "%s: IRQ_STATUS 0x%05x masked 0x%05x, expected 0x%05x", what, status, mask, expected));
  endtask

  task automatic configure_ring(input int ring, input logic [31:0] base, input int size,
                                input int mark);
    axil_write(ring_address(ring, R_CTRL), 0);
    axil_write(ring_address(ring, R_ADDR), base);
    axil_write(ring_address(ring, R_SIZE), size);
    axil_write(ring_address(ring, R_READ), 0);
    axil_write(ring_address(ring, R_MARK), mark);
    axil_write(ring_address(ring, R_CTRL), 1);
  endtask

  // SECTIONS
  task automatic test_reset_values();
    expect_read(A_ID, ID_VALUE);
    expect_read(A_VERSION, VERSION_VALUE);
    expect_read(A_CTRL, 0);
    expect_read(A_STATUS, 0);
    expect_read(A_IRQ_STATUS, 0);
    expect_read(A_IRQ_ENABLE, 0);
    expect_read(A_CMD_ARG0, 0);
    expect_read(A_DUMP_DROPS, 0);
    for (int band = 0; band < BANDS; band++) begin
      expect_read(16'(16'h100 + 16 * band), 32'h0000_00A1);
      expect_read(16'(16'h104 + 16 * band), 32'h0000_0040);
    end
    for (int reg_index = 0; reg_index < PROFILE_REGS; reg_index++) begin
      expect_read(16'('h200 + 64 * 3 + 4 * reg_index), 0);
    end
    for (int ring = 0; ring < 3; ring++) begin
      for (int offset = 0; offset < 32; offset += 4) expect_read(ring_address(ring, offset), 0);
    end
    check(cfg_dc_enable == 3'b111 && cfg_dc_shift == {3{4'd10}} && cfg_gain == {3{8'd64}},
          "active front-end settings after reset");
    check(profile_bus == '0, "active profiles after reset");
    check(!irq, "irq low after reset");
  endtask

  task automatic test_status_registers();
    fe_block = 32'h0001_2345;
    fe_running = 1;
    fe_start_index = 32'h0000_0007;
    fe_restart_count = 32'd3;
    sched_overrun_count = {32'd33, 32'd22, 32'd11};
    sched_cmd_status = {32'h0003_0201, 32'h0002_0105, 32'h0001_1F30};
    sched_reject_count = {32'd9, 32'd8, 32'd7};
    sched_stale_count = {32'd5, 32'd4, 32'd3};
    wait_cycles(4);
    expect_read(A_BLOCK, 32'h0001_2345);
    expect_read(A_STATUS, 32'h2);
    expect_read(A_FE_START, 7);
    expect_read(A_FE_RESTARTS, 3);
    for (int band = 0; band < BANDS; band++) begin
      expect_read(16'(A_OVERRUNS + 4 * band), 11 * (band + 1));
      expect_read(16'(A_CMD_REJECTS + 4 * band), 7 + band);
      expect_read(16'(A_CMD_STATUS + 4 * band), sched_cmd_status[band*32+:32]);
    end
    expect_read(A_STALE_DROPS, 12);
    sched_stale_count = {32'hFFFF_FFF0, 32'h10, 32'h1};
    wait_cycles(4);
    expect_read(A_STALE_DROPS, 32'hFFFF_FFFF);
    sched_stale_count = 0;
    axil_write(A_ID, 32'h1234_5678);
    expect_read(A_ID, ID_VALUE);
    axil_write(A_BLOCK, 32'h1);
    expect_read(A_BLOCK, 32'h0001_2345);
  endtask

  task automatic test_slverr();
    logic [15:0] undefined[$] = '{
        16'h01C,
        16'h03C,
        16'h04C,
        16'h05C,
        16'h06C,
        16'h078,
        16'h0FC,
        16'h108,
        16'h10C,
        16'h130,
        16'h134,
        16'h1F0,
        16'h238,
        16'h23C,
        16'h2F8,
        16'h3C0,
        16'h3FC,
        16'h460,
        16'h47C,
        16'h480,
        16'h4FC,
        16'h500,
        16'hA0C,
        16'hA10,
        16'hAFC,
        16'hB00,
        16'h1000,
        16'h7FFC
    };
    logic [1:0] response;
    foreach (undefined[index]) begin
      expect_read(undefined[index], 0, SLVERR);
      axil_write(undefined[index], 32'hFFFF_FFFF, SLVERR);
    end

    // partial strobes change nothing
    axil_write(A_CMD_ARG0, 32'h1111_1111);
    axil_write_strobe(A_CMD_ARG0, 32'h2222_2222, 4'h7, response);
    check(response == SLVERR, "partial write response");
    axil_write_strobe(A_CMD_ARG0, 32'h2222_2222, 4'h0, response);
    check(response == SLVERR, "empty strobe response");
    expect_read(A_CMD_ARG0, 32'h1111_1111);

    // address bits 1:0 are ignored
    expect_read(16'(A_ID + 3), ID_VALUE);
  endtask

  task automatic test_channel_errors();
    int logged = command_log.size();
    axil_write(channel_address(0, 0, 4 * 12), 1, SLVERR);
    axil_write(channel_address(1, 5, 4 * 39), 1, SLVERR);
    axil_write(channel_address(0, 24, 0), 1, SLVERR);
    axil_write(channel_address(2, 31, 'hC4), 1, SLVERR);
    axil_write(16'hE000, 1, SLVERR);
    axil_write(16'hE000 + 16'hC4, 1, SLVERR);
    axil_write(channel_address(0, 0, 'hA4), 1, SLVERR);
    axil_write(channel_address(1, 3, 'hBC), 1, SLVERR);
    axil_write(channel_address(0, 0, 'hE8), 1, SLVERR);
    axil_write(channel_address(2, 0, 4 * 13), 1, SLVERR);
    axil_write(channel_address(0, 0, 'hFC), 1, SLVERR);
    expect_read(channel_address(0, 24, 0), 0, SLVERR);
    expect_read(channel_address(1, 30, 'hC0), 0, SLVERR);
    expect_read(16'hE100, 0, SLVERR);
    expect_read(channel_address(0, 0, 'hBC), 0, SLVERR);
    expect_read(channel_address(1, 0, 'hA4), 0, SLVERR);
    expect_read(channel_address(2, 0, 'hE8), 0, SLVERR);
    wait_cycles(10);
    check(command_log.size() == logged, "a refused access became a command");
  endtask

  task automatic expect_command(input int band, input logic [3:0] op, input int channel,
                                input int lane, input logic [31:0] arg0, input logic [31:0] arg1,
                                input logic [31:0] arg2);
    command_t entry;
    if (command_log.size() == 0) begin
      check(0, $sformatf("no command logged for op %0d", op));
      return;
    end
    entry = command_log.pop_front();
    check(entry.band == band, $sformatf("command band %0d, expected %0d", entry.band, band));
    check(entry.word[107+:4] == op, $sformatf("command op %0d, expected %0d", entry.word[107+:4], op
          ));
    check(int'(entry.word[102+:5]) == channel, "command channel");
    check(entry.word[115] == 1'b0, "command source is host");
    if (op == OP_WRITE || op == OP_READ) check(int'(entry.word[96+:6]) == lane, "command lane");
    check(entry.word[0+:32] == arg0, $sformatf("command arg0 0x%08x", entry.word[0+:32]));
    check(entry.word[32+:32] == arg1, $sformatf("command arg1 0x%08x", entry.word[32+:32]));
    check(entry.word[64+:32] == arg2, $sformatf("command arg2 0x%08x", entry.word[64+:32]));
  endtask

  task automatic test_channel_commands();
    logic [31:0] value;
    bit finished;

    axil_write(A_CMD_ARG0, 32'hA0A0_0001);
    axil_write(A_CMD_ARG1, 32'hA1A1_0002);
    axil_write(A_CMD_ARG2, 32'hA2A2_0003);
    command_log.delete();

    // WRITE lanes and every command register
    axil_write(channel_address(1, 7, 0), 32'h0008_0C85);
    expect_command(1, OP_WRITE, 7, 0, 32'hA0A0_0001, 32'hA1A1_0002, 32'h0008_0C85);
    axil_write(channel_address(2, 23, 4 * 11), 32'h0000_1234);
    expect_command(2, OP_WRITE, 23, 11, 32'hA0A0_0001, 32'hA1A1_0002, 32'h0000_1234);
    axil_write(channel_address(0, 3, 'hC4), 32'h55);
    expect_command(0, OP_ENABLE, 3, 0, 32'hA0A0_0001, 32'hA1A1_0002, 32'h55);
    axil_write(channel_address(0, 3, 'hC8), 32'h0);
    expect_command(0, OP_DISABLE, 3, 0, 32'hA0A0_0001, 32'hA1A1_0002, 32'h0);
    axil_write(channel_address(0, 3, 'hCC), 32'h0);
    expect_command(0, OP_PARK, 3, 0, 32'hA0A0_0001, 32'hA1A1_0002, 32'h0);
    axil_write(channel_address(0, 3, 'hD0), 32'hDEAD);
    expect_command(0, OP_INIT, 3, 0, 32'hA0A0_0001, 32'hA1A1_0002, 32'hA2A2_0003);
    axil_write(channel_address(0, 3, 'hD4), 32'h00FF_FFFF);
    expect_command(0, OP_SLEW, 3, 0, 32'hA0A0_0001, 32'hA1A1_0002, 32'h00FF_FFFF);
    axil_write(channel_address(0, 3, 'hD8), 32'h0000_0100);
    expect_command(0, OP_START, 3, 0, 32'hA0A0_0001, 32'hA1A1_0002, 32'h0000_0100);
    axil_write(channel_address(0, 3, 'hDC), 32'h0000_0200);
    expect_command(0, OP_NCO, 3, 0, 32'hA0A0_0001, 32'hA1A1_0002, 32'h0000_0200);
    axil_write(channel_address(0, 3, 'hE0), 32'h0010_0005);
    expect_command(0, OP_CL_PHASE, 3, 0, 32'hA0A0_0001, 32'hA1A1_0002, 32'h0010_0005);
    axil_write(channel_address(0, 17, 'hE4), 32'h0042_0707);
    expect_command(0, OP_OVERLAY, 17, 0, 32'hA0A0_0001, 32'hA1A1_0002, 32'h0042_0707);

    // the pilot Weil lane 40 is written like a configuration lane
    axil_write(channel_address(0, 21, 'hA0), 32'h0400_2A5B);
    expect_command(0, OP_WRITE, 21, 40, 32'hA0A0_0001, 32'hA1A1_0002, 32'h0400_2A5B);
    axil_write(channel_address(2, 0, 'hA0), 32'h07FF_FFFF);
    expect_command(2, OP_WRITE, 0, 40, 32'hA0A0_0001, 32'hA1A1_0002, 32'h07FF_FFFF);

    // arguments are taken when the command is queued
    axil_write(A_CMD_ARG2, 32'h0BAD_0BAD);
    axil_write(channel_address(2, 0, 'hD0), 0);
    expect_command(2, OP_INIT, 0, 0, 32'hA0A0_0001, 32'hA1A1_0002, 32'h0BAD_0BAD);

    // status and write-only registers
    expect_read(channel_address(1, 9, 'hC0), status_value(1, 9));
    expect_read(channel_address(2, 23, 'hC0), status_value(2, 23));
    axil_write(channel_address(1, 9, 'hC0), 32'hFFFF);
    for (int offset = 'hC4; offset <= 'hE4; offset += 4) begin
      expect_read(channel_address(0, 1, offset), 0);
    end
    wait_cycles(10);
    check(command_log.size() == 0, "status or write-only access became a command");

    // lane reads, behind queued writes whose results are still due
    result_delay_max = 30;
    for (int lane = 0; lane < 40; lane += 13) begin
      axil_write(channel_address(2, 4, 0), lane);
      axil_write(channel_address(2, 4, 4), lane);
      expect_read(channel_address(2, 4, 4 * lane), lane_value(2, 4, lane));
    end
    expect_read(channel_address(0, 23, 4 * 39), lane_value(0, 23, 39));
    expect_read(channel_address(0, 5, 4 * 40), lane_value(0, 5, 40));
    expect_read(channel_address(1, 23, 4 * 40), lane_value(1, 23, 40));
    result_delay_max = 6;
    command_log.delete();

    // a write waits for a full queue
    sched_stall[1] = 1;
    finished = 0;
    fork
      begin
        axil_write(channel_address(1, 2, 8), 32'h0123_4567);
        finished = 1;
      end
      begin
        wait_cycles(60);
        check(!finished, "write answered while the command queue was full");
        check(host_cmd_valid[1] && !s_axil_bvalid, "command not held while the queue was full");
        sched_stall[1] = 0;
      end
    join
    check(finished, "write not answered after the queue drained");
    expect_command(1, OP_WRITE, 2, 2, 32'hA0A0_0001, 32'hA1A1_0002, 32'h0123_4567);

    // a read waits as well
    sched_stall[2] = 1;
    finished = 0;
    fork
      begin
        expect_read(channel_address(2, 1, 4 * 20), lane_value(2, 1, 20));
        finished = 1;
      end
      begin
        wait_cycles(40);
        check(!finished, "read answered before its command was queued");
        sched_stall[2] = 0;
      end
    join
    command_log.delete();
  endtask

  function automatic logic [PROFILE_BITS-1:0] expected_profile(logic [31:0] values[PROFILE_REGS]);
    logic [PROFILE_BITS-1:0] bus;
    bus = '0;
    bus[0+:27] = values[0][26:0];
    bus[27+:27] = values[1][26:0];
    bus[54+:27] = values[2][26:0];
    bus[81+:20] = values[3][19:0];
    bus[101+:14] = values[4][13:0];
    bus[115+:13] = values[5][12:0];
    bus[128+:9] = {values[6][10:8], values[6][5:0]};
    bus[137+:10] = {values[7][12:8], values[7][4:0]};
    bus[147+:14] = values[8][13:0];
    bus[161+:5] = values[8][20:16];
    bus[166+:20] = values[9][19:0];
    bus[186+:5] = values[9][28:24];
    bus[191+:20] = values[10][19:0];
    bus[211+:5] = values[10][28:24];
    bus[216+:2] = values[11][1:0];
    bus[218+:2] = values[11][3:2];
    bus[220+:2] = values[11][5:4];
    bus[222+:2] = values[11][7:6];
    bus[224+:7] = values[11][14:8];
    bus[231+:14] = values[11][29:16];
    bus[245+:32] = values[12];
    bus[277] = values[13][0];
    bus[278+:11] = values[13][26:16];
    return bus;
  endfunction

  function automatic logic [31:0] profile_readback(int index, logic [31:0] value);
    case (index)
      0, 1, 2: return value & 32'h07FF_FFFF;
      3: return value & 32'h000F_FFFF;
      4: return value & 32'h0000_3FFF;
      5: return value & 32'h0000_1FFF;
      6: return value & 32'h0000_073F;
      7: return value & 32'h0000_1F1F;
      8: return value & 32'h001F_3FFF;
      11: return value & 32'h3FFF_7FFF;
      12: return value;
      13: return value & 32'h07FF_0001;
      default: return value & 32'h1F0F_FFFF;
    endcase
  endfunction

  typedef enum {
    PULSE_BOUNDARY,
    PULSE_PASS_START,
    PULSE_STREAM,
    PULSE_REJECT0,
    PULSE_REJECT1,
    PULSE_OVERRUN2
  } pulse_t;

  task automatic pulse(input pulse_t which);
    for (int level = 1; level >= 0; level--) begin
      @(negedge clk);
      case (which)
        PULSE_BOUNDARY: fe_block_boundary = level[0];
        PULSE_PASS_START: sched_pass_start = level[0];
        PULSE_STREAM: fe_stream_event = level[0];
        PULSE_REJECT0: sched_reject_event[0] = level[0];
        PULSE_REJECT1: sched_reject_event[1] = level[0];
        default: sched_overrun_event[2] = level[0];
      endcase
    end
  endtask

  task automatic test_commit();
    logic [31:0] values[4][PROFILE_REGS];
    logic [1155:0] profiles_before;
    logic [1155:0] profiles_expected;

    for (int profile = 0; profile < 4; profile++) begin
      for (int index = 0; index < PROFILE_REGS; index++) begin
        values[profile][index] = $urandom();
        axil_write(16'('h200 + 64 * profile + 4 * index), values[profile][index]);
      end
    end
    for (int profile = 0; profile < 4; profile++) begin
      for (int index = 0; index < PROFILE_REGS; index++) begin
        expect_read(16'('h200 + 64 * profile + 4 * index), profile_readback(
                    index, values[profile][index]));
      end
      profiles_expected[profile*PROFILE_BITS+:PROFILE_BITS] = expected_profile(values[profile]);
    end
    axil_write(16'h100, 32'hFFFF_FF30);
    axil_write(16'h104, 32'h0000_0180);
    axil_write(16'h114, 32'h0000_00C8);
    axil_write(16'h120, 32'h0000_00F1);
    expect_read(16'h100, 32'h0000_0030);
    expect_read(16'h104, 32'h0000_0080);
    expect_read(16'h120, 32'h0000_00F1);
    profiles_before = profile_bus;
    check(cfg_gain == {3{8'd64}} && profile_bus == '0, "shadow writes reached the active settings");

    // request, then the boundary, then the pass start
    axil_write(A_CTRL, 1);
    expect_read(A_CTRL, 1);
    expect_read(A_STATUS, 32'h3);
    axil_write(A_CTRL, 1);
    wait_cycles(20);
    check(cfg_gain == {3{8'd64}}, "front end changed before the block boundary");
    pulse(PULSE_PASS_START);
    wait_cycles(3);
    check(profile_bus == profiles_before, "profiles changed at a pass start before the boundary");
    expect_read(A_CTRL, 1);

    @(negedge clk);
    fe_block_boundary = 1;
    @(posedge clk);
    #1;
    check(
        cfg_gain == {8'd64, 8'hC8, 8'h80} && cfg_dc_shift == {4'd15, 4'd10, 4'd3} &&
              cfg_dc_enable == 3'b110,
        "front-end settings not taken at the boundary edge");
    @(negedge clk);
    fe_block_boundary = 0;
    check(profile_bus == profiles_before, "profiles changed at the block boundary");
    expect_read(A_CTRL, 1);
    expect_irq_bits(32'h8000, 0, "commit interrupt before the pass start");

    @(negedge clk);
    sched_pass_start = 1;
    @(posedge clk);
    #1;
    check(profile_bus == profiles_expected, "profiles not taken at the pass start");
    @(negedge clk);
    sched_pass_start = 0;
    expect_read(A_CTRL, 0);
    expect_read(A_STATUS, 32'h2);
    expect_irq_bits(32'h8000, 32'h8000, "commit interrupt");
    axil_write(A_IRQ_STATUS, 32'h8000);
    expect_irq_bits(32'h8000, 0, "commit interrupt cleared");

    // without a request the boundary and pass start do nothing
    axil_write(16'h104, 32'h0000_0011);
    pulse(PULSE_BOUNDARY);
    pulse(PULSE_PASS_START);
    wait_cycles(3);
    check(cfg_gain[7:0] == 8'h80, "front end changed without a commit");
    expect_read(16'h104, 32'h11);
  endtask

  task automatic test_interrupts();
    axil_write(A_IRQ_STATUS, IRQ_ALL);
    expect_read(A_IRQ_STATUS, 0);
    axil_write(A_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_read(A_IRQ_ENABLE, IRQ_ALL);
    axil_write(A_IRQ_ENABLE, 32'h0000_1000);

    pulse(PULSE_REJECT1);
    pulse(PULSE_OVERRUN2);
    pulse(PULSE_STREAM);
    wait_cycles(2);
    expect_irq_bits(IRQ_ALL, 32'h2_2800, "scheduler and stream events");
    check(!irq, "irq high for a disabled source");
    pulse(PULSE_REJECT0);
    wait_cycles(3);
    check(irq, "irq low with an enabled source set");
    axil_write(A_IRQ_STATUS, 32'h0000_1000);
    wait_cycles(2);
    check(!irq, "irq high after the clear");
    expect_irq_bits(IRQ_ALL, 32'h2_2800, "clear of one bit");

    // an event held through the clear leaves the bit set
    @(negedge clk);
    sched_reject_event[2] = 1;
    axil_write(A_IRQ_STATUS, 32'h0000_4000);
    expect_irq_bits(32'h4000, 32'h4000, "event during clear");
    @(negedge clk);
    sched_reject_event[2] = 0;
    axil_write(A_IRQ_STATUS, IRQ_ALL);
    expect_irq_bits(IRQ_ALL, 0, "clear all");

    // a late CL or overlay entry of any band sets bit 30
    axil_write(A_IRQ_ENABLE, IRQ_ENTRY_LATE);
    for (int band = 0; band < BANDS; band++) begin
      @(negedge clk);
      sched_entry_late_event[band] = 1;
      @(negedge clk);
      sched_entry_late_event[band] = 0;
      wait_cycles(3);
      check(irq, $sformatf("irq low after a late entry of band %0d", band));
      expect_irq_bits(IRQ_ALL, IRQ_ENTRY_LATE, $sformatf("late entry of band %0d", band));
      axil_write(A_IRQ_STATUS, IRQ_ENTRY_LATE);
      wait_cycles(2);
      check(!irq, "irq high after the late entry bit was cleared");
    end
    @(negedge clk);
    sched_entry_late_event = 3'b101;
    @(negedge clk);
    sched_entry_late_event = 0;
    expect_irq_bits(IRQ_ALL, IRQ_ENTRY_LATE, "late entries of two bands in one cycle");
    axil_write(A_IRQ_STATUS, IRQ_ALL);
    axil_write(A_IRQ_ENABLE, 0);
  endtask

  task automatic test_ring_registers();
    axil_write(ring_address(1, R_ADDR), 32'h1234_567F);
    expect_read(ring_address(1, R_ADDR), 32'h1234_5640);
    axil_write(ring_address(1, R_SIZE), 1);
    axil_write(ring_address(1, R_CTRL), 1, SLVERR);
    expect_read(ring_address(1, R_CTRL), 0);
    axil_write(ring_address(1, R_SIZE), 0);
    axil_write(ring_address(1, R_CTRL), 1, SLVERR);
    axil_write(ring_address(1, R_SIZE), 8);
    axil_write(ring_address(1, R_READ), 8, SLVERR);
    axil_write(ring_address(1, R_READ), 32'h0001_0003, SLVERR);
    expect_read(ring_address(1, R_READ), 0);
    axil_write(ring_address(1, R_READ), 5);
    axil_write(ring_address(1, R_MARK), 32'h0001_0006);
    expect_read(ring_address(1, R_MARK), 6);
    axil_write(ring_address(1, R_CTRL), 1);
    expect_read(ring_address(1, R_CTRL), 1);
    expect_read(ring_address(1, R_WRITE), 5);
    axil_write(ring_address(1, R_ADDR), 0, SLVERR);
    axil_write(ring_address(1, R_SIZE), 3, SLVERR);
    expect_read(ring_address(1, R_ADDR), 32'h1234_5640);
    expect_read(ring_address(1, R_SIZE), 8);
    axil_write(ring_address(1, R_WRITE), 2);
    expect_read(ring_address(1, R_WRITE), 5);
    axil_write(ring_address(1, R_READ), 7);
    expect_read(ring_address(1, R_READ), 7);
    axil_write(ring_address(1, R_CTRL), 0);
    axil_write(ring_address(1, R_CTRL), 1);
    expect_read(ring_address(1, R_WRITE), 7);
    axil_write(ring_address(1, R_CTRL), 0);
  endtask

  // Sends records on one source and checks the ring contents in order.
  task automatic test_ring_basic();
    logic [511:0] records[$];
    logic [511:0] record;
    logic [31:0] base = 32'h8000_1000;

    configure_ring(0, base, 8, 7);
    expect_read(ring_address(0, R_WRITE), 0);

    // only raw-logged dumps reach the ring
    send_record(0, 1, record);
    records.push_back(record);
    send_record(1, 0, record);
    send_record(2, 1, record);
    records.push_back(record);
    send_record(1, 1, record);
    records.push_back(record);
    wait_ring_write(0, 3);
    wait_idle_memory();
    check(memory_writes == 3, $sformatf("%0d memory writes, expected 3", memory_writes));
    for (int index = 0; index < 3; index++) begin
      check(memory_record(base + 64 * index) == records[index], $sformatf(
            "ring 0 record %0d contents", index));
    end
    expect_read(ring_address(0, R_DROPS), 0);
    expect_read(A_DUMP_DROPS, 0);
    axil_write(ring_address(0, R_CTRL), 0);
  endtask

  task automatic test_ring_full_and_wrap();
    logic [511:0] record;
    logic [511:0] kept[$];
    logic [31:0] base = 32'h0004_0000;
    int ring_size = 4;

    memory.delete();
    memory_writes = 0;
    axil_write(A_IRQ_STATUS, IRQ_ALL);
    configure_ring(0, base, ring_size, 3);

    // size 4 holds three records, the rest are dropped
    for (int index = 0; index < 5; index++) begin
      send_record(index % 3, 1, record);
      if (index < 3) kept.push_back(record);
    end
    wait_ring_write(0, 3);
    wait_idle_memory();
    expect_read(ring_address(0, R_DROPS), 2);
    check(memory_writes == 3, $sformatf("%0d memory writes, expected 3", memory_writes));
    for (int index = 0; index < 3; index++) begin
      check(memory_record(base + 64 * index) == kept[index], $sformatf("full ring record %0d", index
            ));
    end
    expect_irq_bits(32'h1C1, 32'h41, "ring 0 drop and watermark at level 3");

    // software takes two records, two more wrap around to index 0
    axil_write(A_IRQ_STATUS, IRQ_ALL);
    axil_write(ring_address(0, R_READ), 2);
    send_record(2, 1, record);
    kept.push_back(record);
    send_record(0, 1, record);
    kept.push_back(record);
    wait_ring_write(0, 1);
    wait_idle_memory();
    check(memory_record(base + 64 * 3) == kept[3], "record at index 3");
    check(memory_record(base + 64 * 0) == kept[4], "record wrapped to index 0");
    expect_read(ring_address(0, R_DROPS), 2);
    expect_irq_bits(32'h1C1, 32'h1, "watermark after the wrap");

    // ring now full again (level 3 with R_READ 2, R_WRITE 1)
    send_record(1, 1, record);
    wait_idle_memory();
    expect_read(ring_address(0, R_DROPS), 3);
    expect_read(ring_address(0, R_WRITE), 1);

    // disabled ring drops and counts
    axil_write(ring_address(0, R_CTRL), 0);
    axil_write(A_IRQ_STATUS, IRQ_ALL);
    send_record(0, 1, record);
    wait_idle_memory();
    expect_read(ring_address(0, R_DROPS), 4);
    expect_irq_bits(32'h1FF, 32'h40, "drop on a disabled ring");
  endtask

  task automatic test_error_response();
    logic [511:0] record;
    logic [511:0] kept[$];
    logic [31:0] base = 32'h0010_0000;
    logic [31:0] value;

    memory.delete();
    memory_writes = 0;
    axil_write(A_IRQ_STATUS, IRQ_ALL);
    configure_ring(0, base, 16, 100);
    axil_write(ring_address(0, R_DROPS - 0), 0);
    error_address = base + 64 * 1;
    error_code = SLVERR;

    // hold the responses so that records are in flight behind the failure
    response_hold = 1;
    for (int index = 0; index < 4; index++) begin
      send_record(index % 3, 1, record);
      kept.push_back(record);
    end
    wait_cycles(60);
    response_hold = 0;
    wait_idle_memory();
    expect_read(ring_address(0, R_WRITE), 1);
    expect_read(ring_address(0, R_STATUS), 32'h0000_000B);
    expect_read(ring_address(0, R_DROPS), 4 + 2);
    expect_irq_bits(32'h1FF, 32'h48, "error and drop interrupts");

    // later records are dropped and counted
    send_record(2, 1, record);
    wait_idle_memory();
    expect_read(ring_address(0, R_DROPS), 4 + 3);
    check(memory_writes == 4, "a record was written after the halt");

    // the error bit is cleared by writing one, the halt by a restart
    axil_write(ring_address(0, R_STATUS), 32'h2);
    expect_read(ring_address(0, R_STATUS), 32'h0000_0009);
    axil_write(ring_address(0, R_CTRL), 0);
    axil_write(ring_address(0, R_READ), 1);
    axil_write(ring_address(0, R_CTRL), 1);
    expect_read(ring_address(0, R_STATUS), 32'h0000_0008);
    expect_read(ring_address(0, R_WRITE), 1);
    error_address = 32'hFFFF_FFC0;
    send_record(0, 1, record);
    wait_ring_write(0, 2);
    wait_idle_memory();
    check(memory_record(base + 64 * 1) == record, "record after the restart");

    // a DECERR is recorded as well
    error_address = base + 64 * 2;
    error_code = DECERR;
    send_record(1, 1, record);
    wait_idle_memory();
    expect_read(ring_address(0, R_STATUS), 32'h0000_000F);
    expect_read(ring_address(0, R_WRITE), 2);
    error_address = 32'hFFFF_FFC0;
    axil_write(ring_address(0, R_CTRL), 0);
    axil_write(ring_address(0, R_STATUS), 32'h2);
  endtask

  task automatic test_back_pressure();
    logic [511:0] record;
    logic [511:0] kept[$];
    logic [31:0] base = 32'h0020_0000;
    int sent = 0;

    memory.delete();
    memory_writes = 0;
    axil_write(A_IRQ_STATUS, IRQ_ALL);
    configure_ring(0, base, 64, 60);
    memory_stall = 1;

    // three bands at once: sixteen records a band fit in the intake
    for (int round = 0; round < 18; round++) begin
      logic [511:0] band_record[3];
      fork
        send_record(0, 1, band_record[0]);
        send_record(1, 1, band_record[1]);
        send_record(2, 1, band_record[2]);
      join
      for (int band = 0; band < 3; band++) kept.push_back(band_record[band]);
      wait_cycles($urandom_range(3, 0));
    end
    wait_cycles(20);
    check(memory_writes == 0, "memory written while stalled");
    // once released, the held records leave at one beat a cycle
    begin
      int start_cycle = cycle;
      memory_stall = 0;
      wait_cycles(2);
      while (memory_writes < 40 && cycle - start_cycle < 1000) @(posedge clk);
      check(memory_writes >= 40, "records not written after the release");
      check(cycle - start_cycle <= 4 * 40 + 30, $sformatf(
            "40 records took %0d cycles with memory always ready", cycle - start_cycle));
    end
    wait_idle_memory();

    // the manager holds a few records past the intake, so some of the
    // first 54 are written beyond the intake depth
    begin
      logic [31:0] written;
      logic [31:0] dropped;
      int found;
      axil_read(ring_address(0, R_WRITE), written);
      axil_read(A_DUMP_DROPS, dropped);
      check(written + dropped == 54, $sformatf("%0d written and %0d dropped of 54", written, dropped
            ));
      check(dropped >= 3 && dropped <= 6, $sformatf("%0d intake drops", dropped));
      check(written == memory_writes, "R_WRITE does not match the bursts written");
      expect_irq_bits(32'h1_0000, 32'h1_0000, "dump drop interrupt");

      // every written record is one that was sent, each band in order
      found = 0;
      for (int band = 0; band < 3; band++) begin
        int last_index = -1;
        for (int index = 0; index < int'(written); index++) begin
          logic [511:0] stored;
          stored = memory_record(base + 64 * index);
          for (int sent_index = 0; sent_index < kept.size(); sent_index++) begin
            if (sent_index % 3 == band && kept[sent_index] == stored) begin
              check(sent_index > last_index, "band records out of order");
              last_index = sent_index;
              found++;
            end
          end
        end
      end
      check(found == int'(written), $sformatf("%0d of %0d ring records recognised", found, written
            ));
    end
    axil_write(ring_address(0, R_CTRL), 0);
  endtask

  // UNIT PAGES
  // Each unit page answers after its own delay. The time page never answers,
  // so its accesses end in the time-out with SLVERR.
  // A delay of 63 puts the answer 64 cycles after the request, the last one allowed.
  int unit_delay[8] = '{3, 9, 1, 20, 5, 63, 0, 7};
  int unit_requests[8];
  logic unit_request_seen[8];
  bit table_silent = 0;
  bit table_refuse_writes = 0;

  initial begin
    for (int unit = 0; unit < 8; unit++) begin
      unit_requests[unit] = 0;
      unit_request_seen[unit] = 0;
    end
  end

  always @(posedge clk) begin
    logic [7:0] requests;
    requests = {
      table_reg_request,
      time_reg_request,
      acq_reg_request,
      sym_reg_request,
      loop_reg_request,
      fe_reg_request
    };
    check($countones(requests) <= 1, "two unit requests in one cycle");
    for (int unit = 0; unit < 8; unit++) begin
      if (requests[unit]) begin
        unit_requests[unit]++;
        check(!unit_request_seen[unit], "unit request while one is open");
        if (unit < 6 || (unit == 7 && !table_silent)) begin
          unit_request_seen[unit] = 1;
          fork
            answer_unit(unit, ureg_write, ureg_address, ureg_write_data);
          join_none
        end
      end
    end
  end

  task automatic answer_unit(input int unit, input logic write, input logic [15:0] address,
                             input logic [31:0] data);
    logic [31:0] answer;
    logic error;
    answer = write ? 32'd0 : {address, data[15:0] ^ 16'(unit)};
    error  = unit == 7 ? write && table_refuse_writes : address[5:0] == 6'h3C;
    repeat (unit_delay[unit]) @(posedge clk);
    @(negedge clk);
    case (unit)
      0, 1, 2: begin
        fe_reg_done[unit] = 1;
        fe_reg_error[unit] = error;
        fe_reg_read_data[unit*32+:32] = answer;
      end
      3: begin
        loop_reg_done = 1;
        loop_reg_error = error;
        loop_reg_read_data = answer;
      end
      4: begin
        sym_reg_done = 1;
        sym_reg_error = error;
        sym_reg_read_data = answer;
      end
      7: begin
        table_reg_done = 1;
        table_reg_error = error;
        table_reg_read_data = answer;
      end
      default: begin
        acq_reg_done = 1;
        acq_reg_error = error;
        acq_reg_read_data = answer;
      end
    endcase
    @(negedge clk);
    fe_reg_done = 0;
    loop_reg_done = 0;
    sym_reg_done = 0;
    acq_reg_done = 0;
    table_reg_done = 0;
    table_reg_error = 0;
    table_reg_read_data = 0;
    fe_reg_read_data = 0;
    loop_reg_read_data = 0;
    sym_reg_read_data = 0;
    acq_reg_read_data = 0;
    unit_request_seen[unit] = 0;
  endtask

  task automatic test_unit_pages();
    logic [15:0] bases[7] = '{16'h300, 16'h340, 16'h380, 16'h600, 16'h700, 16'h800, 16'h900};
    int requests_before[7];
    logic [15:0] address;
    foreach (bases[unit]) requests_before[unit] = unit_requests[unit];
    for (int unit = 0; unit < 7; unit++) begin
      address = bases[unit] + 16'h10;
      if (unit == 6) begin
        expect_read(address, 0, SLVERR);
        axil_write(address, 32'h1234_5678, SLVERR);
      end else begin
        expect_read(address, {address, 16'(unit)});
        axil_write(address, 32'h1234_5678);
        expect_read(bases[unit] + 16'h3C, 0, SLVERR);
        axil_write(bases[unit] + 16'h3C, 1, SLVERR);
      end
    end
    foreach (bases[unit]) begin
      check(unit_requests[unit] - requests_before[unit] == (unit == 6 ? 2 : 4),
            "unit request count");
    end
    check(ureg_write_data == 32'h1234_5678, "unit write data");

    // the unit events reach their interrupt bits, the stale events STALE_DROPS
    axil_write(A_IRQ_STATUS, IRQ_ALL);
    @(negedge clk);
    loop_irq_event = 3'b101;
    acq_irq_event = 2'b10;
    sym_irq_event = 2'b01;
    time_irq_event = 2'b11;
    fe_irq_event = 3'b010;
    loop_stale_event = 1;
    sym_stale_event = 1;
    @(negedge clk);
    loop_irq_event = 0;
    acq_irq_event = 0;
    sym_irq_event = 0;
    time_irq_event = 0;
    fe_irq_event = 0;
    sym_stale_event = 0;
    @(negedge clk);
    loop_stale_event = 0;
    wait_cycles(4);
    expect_irq_bits(IRQ_ALL,
                    32'h1000_0000 | 32'h0600_0000 | 32'h0080_0000 | 32'h0040_0000 | 32'h0014_0000,
                    "unit events");
    expect_read(A_STALE_DROPS, 3);
    axil_write(A_IRQ_STATUS, IRQ_ALL);
  endtask

  // The table page goes to the L1 band's table port for its three registers
  // only. An error answer is SLVERR, and an unanswered access times out.
  task automatic test_table_page();
    logic [15:0] registers[3] = '{A_TABLE_INDEX, A_TABLE_DATA, A_TABLE_STATUS};
    int counts_before[8];
    int silent_before;
    foreach (counts_before[unit]) counts_before[unit] = unit_requests[unit];
    foreach (registers[index]) begin
      expect_read(registers[index], {registers[index], 16'h0007});
      check(ureg_address == registers[index] && !ureg_write, "table read on the unit bus");
      axil_write(registers[index], 32'h8765_4321 + index);
      check(
          ureg_address == registers[index] && ureg_write && ureg_write_data == 32'h8765_4321 +
            index,
          "table write on the unit bus");
    end
    check(unit_requests[7] - counts_before[7] == 6, "table requests for the three registers");
    for (int unit = 0; unit < 7; unit++) begin
      check(unit_requests[unit] == counts_before[unit], "table access reached another unit");
    end

    // a write the band refuses, while reads still pass
    table_refuse_writes = 1;
    axil_write(A_TABLE_DATA, 32'h0000_FFFF, SLVERR);
    expect_read(A_TABLE_DATA, {A_TABLE_DATA, 16'h0007});
    axil_write(A_TABLE_STATUS, 0, SLVERR);
    table_refuse_writes = 0;
    axil_write(A_TABLE_DATA, 32'h0000_FFFF);

    // other offsets never reach the band
    counts_before[7] = unit_requests[7];
    expect_read(16'hA0C, 0, SLVERR);
    axil_write(16'hA40, 1, SLVERR);
    expect_read(16'hAFC, 0, SLVERR);
    check(unit_requests[7] == counts_before[7], "undefined table offset reached the band");

    // a band that does not answer gives SLVERR after the unit limit
    table_silent  = 1;
    silent_before = cycle;
    expect_read(A_TABLE_INDEX, 0, SLVERR);
    check(cycle - silent_before >= 64, "table time-out came early");
    axil_write(A_TABLE_DATA, 32'h1, SLVERR);
    table_silent = 0;
    expect_read(A_TABLE_STATUS, {A_TABLE_STATUS, 16'h0007});
  endtask

  // The loop processor's and the symbol path's records go to the dump ring
  // in order with the dumps, and their ready follows the intake.
  task automatic test_unit_sources();
    logic [511:0] record_loop;
    logic [511:0] record_sym;
    memory.delete();
    configure_ring(0, 32'h0050_0000, 8, 0);
    check(loop_record_ready && sym_record_ready && meas_record_ready && acq_record_ready,
          "source ready when empty");
    send_record(5, 0, record_loop);
    wait_ring_write(0, 1);
    send_record(6, 0, record_sym);
    wait_ring_write(0, 2);
    wait_idle_memory();
    check(memory_record(32'h0050_0000) == record_loop, "loop record in the dump ring");
    check(memory_record(32'h0050_0040) == record_sym, "symbol record in the dump ring");
    axil_write(ring_address(0, R_CTRL), 0);
  endtask

  // INTAKE MODEL
  // An intake holds 16 records and releases one only after its last beat has
  // gone to the W channel. While wready stays low nothing is released, so each
  // intake keeps its first 16 records and drops the rest. Dump-ring drops of
  // the loop processor and the symbol path count in R_DROPS of ring 0, those
  // of the measurement and acquisition sources in rings 1 and 2.
  localparam int INTAKE_RECORDS = 16;
  int model_held[SOURCES];
  int model_ring_drops[3];

  function automatic int source_ring(int source);
    return source == 3 ? 1 : source == 4 ? 2 : 0;
  endfunction

  function automatic bit model_offer(int source);
    if (model_held[source] < INTAKE_RECORDS) begin
      model_held[source]++;
      return 1'b1;
    end
    model_ring_drops[source_ring(source)]++;
    return 1'b0;
  endfunction

  // Cycles in which the loop and symbol intakes both drop, so the directed
  // case below is known to have reached them.
  int double_drop_cycles = 0;

  always @(posedge clk) begin
    if (u_dut.queue_drop[5] && u_dut.queue_drop[6]) double_drop_cycles++;
  end

  // The loop, symbol and measurement intakes fill behind a stalled W channel,
  // then the loop and symbol records drop in one cycle, and each drop counts.
  task automatic test_same_cycle_drops();
    int sources[3] = '{3, 5, 6};
    logic [31:0] bases[2] = '{32'h0060_0000, 32'h0070_0000};
    int first_number[SOURCES];
    int kept_count[SOURCES];
    int last_number[SOURCES];
    int ring_bursts[2];
    logic [31:0] drops_before[2];
    logic [31:0] drops_after;

    wait_idle_memory();
    memory.delete();
    memory_writes = 0;
    burst_log_address.delete();
    burst_log_record.delete();
    for (int ring = 0; ring < 3; ring++) model_ring_drops[ring] = 0;
    foreach (sources[index]) begin
      model_held[sources[index]]   = 0;
      kept_count[sources[index]]   = 0;
      first_number[sources[index]] = source_sequence[sources[index]];
    end
    configure_ring(0, bases[0], 64, 63);
    configure_ring(1, bases[1], 64, 63);
    axil_write(A_IRQ_STATUS, IRQ_ALL);
    for (int ring = 0; ring < 2; ring++) axil_read(ring_address(ring, R_DROPS), drops_before[ring]);
    memory_stall = 1;
    wait_cycles(4);

    // fill the three intakes
    for (int round = 0; round < INTAKE_RECORDS; round++) begin
      logic [511:0] record[3];
      fork
        send_record(3, 1, record[0]);
        send_record(5, 1, record[1]);
        send_record(6, 1, record[2]);
      join
      foreach (sources[index]) kept_count[sources[index]] += int'(model_offer(sources[index]));
    end
    wait_cycles(4);
    check(!meas_record_ready && !loop_record_ready && !sym_record_ready,
          "intake ready high with 16 records held");

    // loop and symbol records in one cycle, with a measurement record beside
    // them, then a loop record alone
    begin
      logic [511:0] record[3];
      int drops_seen = double_drop_cycles;
      fork
        send_record(3, 1, record[0]);
        send_record(5, 1, record[1]);
        send_record(6, 1, record[2]);
      join
      foreach (sources[index]) kept_count[sources[index]] += int'(model_offer(sources[index]));
      send_record(5, 1, record[1]);
      kept_count[5] += int'(model_offer(5));
      check(double_drop_cycles == drops_seen + 1, $sformatf(
            "%0d cycles with both dump-ring intakes dropping, expected 1",
            double_drop_cycles - drops_seen
            ));
    end
    wait_cycles(4);
    for (int ring = 0; ring < 2; ring++) begin
      axil_read(ring_address(ring, R_DROPS), drops_after);
      check(drops_after - drops_before[ring] == model_ring_drops[ring], $sformatf(
            "ring %0d R_DROPS rose by %0d, expected %0d",
            ring,
            drops_after - drops_before[ring],
            model_ring_drops[ring]
            ));
    end
    expect_irq_bits(32'h1C0, 32'h0C0, "drop interrupts of rings 0 and 1");

    // the held records are written in order once the memory takes them
    memory_stall = 0;
    wait_ring_write(0, 2 * INTAKE_RECORDS);
    wait_ring_write(1, INTAKE_RECORDS);
    wait_idle_memory();
    foreach (sources[index]) last_number[sources[index]] = first_number[sources[index]] - 1;
    ring_bursts = '{0, 0};
    foreach (burst_log_record[index]) begin
      int source;
      int number;
      int ring;
      source = int'(burst_log_record[index][31:28]);
      number = int'(burst_log_record[index][27:16]);
      ring   = source == 3 ? 1 : 0;
      check((source == 3 || source == 5 || source == 6) && burst_log_record[index] == make_record(
            source, number), $sformatf("burst %0d does not hold a record that was sent", index));
      check(burst_log_address[index] == bases[ring] + 64 * ring_bursts[ring], $sformatf(
            "burst %0d at 0x%08x", index, burst_log_address[index]));
      check(number == last_number[source] + 1, $sformatf(
            "source %0d wrote record %0d after %0d", source, number, last_number[source]));
      last_number[source] = number;
      ring_bursts[ring]++;
    end
    foreach (sources[index]) begin
      check(
          last_number[sources[index]] - first_number[sources[index]] + 1 ==
                kept_count[sources[index]],
          $sformatf(
          "source %0d wrote %0d records, expected %0d",
          sources[index],
          last_number[sources[index]] - first_number[sources[index]] + 1,
          kept_count[sources[index]]
          ));
    end
    axil_write(ring_address(0, R_CTRL), 0);
    axil_write(ring_address(1, R_CTRL), 0);
    axil_write(A_IRQ_STATUS, IRQ_ALL);
  endtask

  // A lane read queued in the cycle that an earlier command's result arrives
  // must skip exactly the results still owed to the commands before it. The
  // gap and the result delays are swept so that the two meet many times.
  task automatic test_result_crossing();
    int saved = result_delay_max;
    result_delay_max = 12;
    for (int trial = 0; trial < 80; trial++) begin
      int lane = trial % 12;
      int channel = (trial + 5) % 24;
      axil_write(channel_address(0, trial % 24, 4 * lane), 32'h1000 + trial);
      wait_cycles(trial % 9);
      expect_read(channel_address(0, channel, 4 * lane), lane_value(0, channel, lane));
    end
    result_delay_max = saved;
    wait_cycles(40);
    command_log.delete();
  endtask

  task automatic test_other_rings();
    logic [511:0] record_meas;
    logic [511:0] record_acq;
    logic [ 31:0] value;

    memory.delete();
    configure_ring(1, 32'h0030_0000, 2, 0);
    configure_ring(2, 32'h0040_0000, 3, 5);
    axil_write(A_IRQ_STATUS, IRQ_ALL);
    fork
      send_record(3, 1, record_meas);
      send_record(4, 1, record_acq);
    join
    wait_ring_write(1, 1);
    wait_ring_write(2, 1);
    wait_idle_memory();
    check(memory_record(32'h0030_0000) == record_meas, "measurement ring record");
    check(memory_record(32'h0040_0000) == record_acq, "acquisition ring record");
    expect_irq_bits(32'h1FF, 32'h2, "ring 1 watermark only");

    // size 2 holds one record
    send_record(3, 1, record_meas);
    wait_idle_memory();
    expect_read(ring_address(1, R_DROPS), 1);
    expect_irq_bits(32'h1FF, 32'h82, "ring 1 drop");
    axil_write(ring_address(1, R_CTRL), 0);
    axil_write(ring_address(2, R_CTRL), 0);
  endtask

  // Three bands send at random while software consumes at random. Every
  // kept record is either written in ring order or counted as a drop, and
  // each band's records stay in order.
  task automatic test_random_traffic();
    logic [31:0] base = 32'h0050_0000;
    logic [31:0] written;
    logic [31:0] read_index = 0;
    logic [31:0] drops;
    logic [31:0] intake_drops;
    logic [31:0] earlier_drops;
    int size = 12;
    int kept = 0;
    int last_number[3];
    bit sources_done = 0;

    memory.delete();
    memory_writes = 0;
    burst_log_address.delete();
    burst_log_record.delete();
    configure_ring(0, base, size, 4);
    axil_read(A_DUMP_DROPS, intake_drops);
    axil_read(ring_address(0, R_DROPS), earlier_drops);
    memory_ready_percent = 60;
    response_delay_max = 25;
    bready_delay_max = 3;
    fork
      begin
        fork
          for (int round = 0; round < 30; round++) begin
            logic [511:0] record;
            bit keep = 1'($urandom_range(3, 0) != 0);
            send_record(0, keep, record);
            kept += int'(keep);
            wait_cycles($urandom_range(30, 0));
          end
          for (int round = 0; round < 30; round++) begin
            logic [511:0] record;
            bit keep = 1'($urandom_range(3, 0) != 0);
            send_record(1, keep, record);
            kept += int'(keep);
            wait_cycles($urandom_range(30, 0));
          end
          for (int round = 0; round < 30; round++) begin
            logic [511:0] record;
            bit keep = 1'($urandom_range(3, 0) != 0);
            send_record(2, keep, record);
            kept += int'(keep);
            wait_cycles($urandom_range(30, 0));
          end
        join
        sources_done = 1;
      end
      begin
        while (!sources_done) begin
          axil_read(ring_address(0, R_WRITE), written);
          if (written != read_index && $urandom_range(2, 0) == 0) begin
            read_index = written;
            axil_write(ring_address(0, R_READ), read_index);
          end
        end
      end
    join
    wait_idle_memory();
    memory_ready_percent = 100;
    response_delay_max = 4;
    bready_delay_max = 0;

    axil_read(ring_address(0, R_WRITE), written);
    axil_read(ring_address(0, R_DROPS), drops);
    expect_read(A_DUMP_DROPS, intake_drops);
    check(memory_writes > size, $sformatf("only %0d records written", memory_writes));
    check(int'(written) == memory_writes % size, "R_WRITE does not match the records written");
    check(memory_writes + int'(drops - earlier_drops) == kept, $sformatf(
          "%0d written and %0d dropped of %0d kept", memory_writes, drops - earlier_drops, kept));
    for (int band = 0; band < 3; band++) last_number[band] = -1;
    foreach (burst_log_record[index]) begin
      int source;
      int number;
      source = int'(burst_log_record[index][31:28]);
      number = int'(burst_log_record[index][27:16]);
      check(burst_log_address[index] == base + 64 * (index % size), $sformatf(
            "burst %0d at 0x%08x", index, burst_log_address[index]));
      check(source < 3 && burst_log_record[index] == make_record(source, number), $sformatf(
            "burst %0d does not hold a record that was sent", index));
      if (source < 3) begin
        check(number > last_number[source], "band records out of order");
        last_number[source] = number;
      end
    end
    axil_write(ring_address(0, R_CTRL), 0);
  endtask

  // SOFTWARE HEADER
  // The C header is compiled into the testbench and compared with the
  // addresses and record fields written out here.
  import "DPI-C" function int unsigned header_register(
    input string name,
    input int first,
    input int second
  );
  import "DPI-C" function int header_record_field(
    input bit [511:0] record,
    input int which,
    input int index
  );

  task automatic test_software_header();
    string globals[$] = '{
        "ID",
        "VERSION",
        "CTRL",
        "STATUS",
        "BLOCK",
        "IRQ_STATUS",
        "IRQ_ENABLE",
        "FE_START",
        "FE_GAPS",
        "FE_SLIPS",
        "FE_RESTARTS",
        "CMD_ARG0",
        "CMD_ARG1",
        "CMD_ARG2",
        "DUMP_DROPS",
        "STALE_DROPS",
        "TABLE_INDEX",
        "TABLE_DATA",
        "TABLE_STATUS"
    };
    int unsigned offsets[$] = '{
        'h00,
        'h04,
        'h08,
        'h0C,
        'h10,
        'h14,
        'h18,
        'h20,
        'h24,
        'h28,
        'h2C,
        'h60,
        'h64,
        'h68,
        'h70,
        'h74,
        'hA00,
        'hA04,
        'hA08
    };
    int unsigned channel_offsets[10] = '{
        'hC0,
        'hC4,
        'hC8,
        'hCC,
        'hD0,
        'hD4,
        'hD8,
        'hDC,
        'hE0,
        'hE4
    };
    int unsigned irq_lsb[9] = '{0, 3, 6, 9, 12, 15, 16, 17, 30};
    // Values of the specification, in the order of the header's CONSTANT list
    int unsigned constants[23] = '{
        10,
        40,
        41,
        0,
        1,
        2,
        0,
        1,
        3,
        512,
        1,
        'h7FFF_FFFF,
        5,
        3,
        8,
        41,
        16320,
        0,
        1,
        2,
        3,
        4,
        5
    };
    int unsigned ring_offsets[8] = '{
        R_ADDR,
        R_SIZE,
        R_WRITE,
        R_READ,
        R_CTRL,
        R_STATUS,
        R_DROPS,
        R_MARK
    };
    logic [511:0] record;

    foreach (globals[index]) begin
      check(header_register(globals[index], 0, 0) == offsets[index], {
            "header offset of ", globals[index]});
    end
    for (int band = 0; band < BANDS; band++) begin
      check(header_register("OVERRUNS", band, 0) == 'h30 + 4 * band, "header OVERRUNS");
      check(header_register("CMD_STATUS", band, 0) == 'h40 + 4 * band, "header CMD_STATUS");
      check(header_register("CMD_REJECTS", band, 0) == 'h50 + 4 * band, "header CMD_REJECTS");
      check(header_register("FE_CTRL", band, 0) == 'h100 + 16 * band, "header FE_CTRL");
      check(header_register("FE_GAIN", band, 0) == 'h104 + 16 * band, "header FE_GAIN");
      for (int irq_index = 0; irq_index < 5; irq_index++) begin
        check(header_register("IRQ", band, irq_index) == 1 << (irq_lsb[irq_index] + band),
              "header interrupt bit");
      end
    end
    for (int irq_index = 5; irq_index < 9; irq_index++) begin
      check(header_register("IRQ", 0, irq_index) == 1 << irq_lsb[irq_index],
            "header interrupt bit");
    end
    for (int profile = 0; profile < 4; profile++) begin
      for (int index = 0; index < PROFILE_REGS; index++) begin
        check(header_register("PROFILE", profile, index) == 'h200 + 64 * profile + 4 * index,
              "header profile register");
      end
    end
    for (int ring = 0; ring < 3; ring++) begin
      for (int index = 0; index < 8; index++) begin
        check(header_register("RING", ring, index) == 32'(ring_address(ring, ring_offsets[index])),
              "header ring register");
      end
    end
    for (int band = 0; band < BANDS; band++) begin
      for (int channel = 0; channel < 24; channel += 23) begin
        check(header_register("LANE", 32 * band + channel, 39) == 32'(channel_address(
              band, channel, 4 * 39)), "header lane");
        check(header_register("LANE", 32 * band + channel, 40) == 32'(channel_address(
              band, channel, 'hA0)), "header Weil lane");
        for (int index = 0; index < 10; index++) begin
          check(header_register("CHANNEL", 32 * band + channel, index) == 32'(channel_address(
                band, channel, channel_offsets[index])), "header channel register");
        end
      end
    end

    // constants and field packing of the Weil and L1C registers
    foreach (constants[index]) begin
      check(header_register("CONSTANT", index, 0) == constants[index], $sformatf(
            "header constant %0d", index));
    end
    // the entry state of CH_STATUS in bits 18:16
    for (int trial = 0; trial < 20; trial++) begin
      logic [31:0] word = $urandom();
      check(header_register("CHST_ENTRY", int'(word), 0) == 32'(word[18:16]),
            "header CH_STATUS entry field");
    end
    for (int trial = 0; trial < 50; trial++) begin
      logic [31:0] a = $urandom();
      logic [31:0] b = $urandom();
      logic [31:0] weil;
      logic [31:0] packed_fields;
      // WEIL: arms 1:0, modulations 3:2 and 5:4, overlay 7:6, pad 14:8, length 29:16
      weil = {2'b00, b[20:7], 1'b0, b[6:0], a[7:0]};
      check(header_register("PWEIL", int'(a[7:0]), int'(b[20:0])) == weil, "header WEIL fields");
      check(header_register("POVERLAY", int'(a[0]), int'(b[10:0])) == {5'd0, b[10:0], 15'd0, a[0]},
            "header OVERLAY fields");
      // w 12:0 and p 26:13
      packed_fields = {5'd0, b[13:0], a[12:0]};
      check(header_register("WEIL_ARM", int'(a[12:0]), int'(b[13:0])) == packed_fields,
            "header Weil lane fields");
      check(header_register("OVERLAY_LFSR", int'(a[10:0]), int'(b[10:0])
            ) == {10'd0, b[10:0], a[10:0]}, "header overlay LFSR fields");
      check(header_register("CH_OVERLAY_DATA", int'(a[10:0]), int'(b[15:0])
            ) == {b[15:0], 5'd0, a[10:0]}, "header overlay request data");
      check(header_register("NCO_DATA", int'(a[15:0]), int'(b[1:0])) == {14'd0, b[1:0], a[15:0]},
            "header NCO data with a code move");
      check(header_register("CORR_BOC11", int'($signed(a[10:0])), int'(b[0])
            ) == {18'd0, 1'b1, 1'b0, b[0], a[10:0]}, "header BOC(1,1)-only correlator field");
    end

    // soft symbols of an L1C record, symbol i in bits 64 + 8i, two's complement
    for (int trial = 0; trial < 20; trial++) begin
      for (int word = 0; word < 16; word++) record[word*32+:32] = $urandom();
      for (int i = 0; i < 8; i++) begin
        logic signed [7:0] symbol = record[64+8*i+:8];
        check(header_record_field(record, 6, i) == int'(symbol), "header soft symbol");
      end
    end

    // correlator fields of a dump, I at 80 + 54k and Q at 107 + 54k
    for (int trial = 0; trial < 20; trial++) begin
      for (int word = 0; word < 16; word++) record[word*32+:32] = $urandom();
      for (int k = 0; k < 8; k++) begin
        logic signed [26:0] in_phase;
        logic signed [26:0] quadrature;
        in_phase   = record[80+54*k+:27];
        quadrature = record[107+54*k+:27];
        check(header_record_field(record, 0, k) == int'(in_phase), "header correlator I field");
        check(header_record_field(record, 1, k) == int'(quadrature), "header correlator Q field");
      end
      check(header_record_field(record, 2, 0) == int'(record[3:0]), "header record type");
      check(header_record_field(record, 3, 0) == int'(record[34:19]), "header dump epoch");
      check(header_record_field(record, 4, 0) == int'(record[59:51]), "header dump position");
      check(header_record_field(record, 5, 0) == int'(record[14:11]), "header generation");
    end
  endtask

  // FIRST ACCESS AFTER RESET
  task automatic test_first_cycle_access();
    logic [31:0] data;
    @(negedge clk);
    rst_n = 0;
    s_axil_arvalid = 1;
    s_axil_araddr = A_ID;
    wait_cycles(3);
    check(!s_axil_arready && !s_axil_rvalid, "handshake during reset");
    @(negedge clk);
    rst_n = 1;
    do @(posedge clk); while (!s_axil_arready);
    @(negedge clk);
    s_axil_arvalid = 0;
    s_axil_rready  = 1;
    do @(posedge clk); while (!s_axil_rvalid);
    check(s_axil_rdata == ID_VALUE && s_axil_rresp == OKAY, "first access after reset");
    @(negedge clk);
    s_axil_rready = 0;
  endtask

  // A ring disabled with records in flight refuses a new R_SIZE until they
  // have committed, because their commits wrap R_WRITE at the size.
  task automatic test_size_in_flight();
    logic [511:0] record;
    logic [511:0] kept[$];
    logic [31:0] base = 32'h0020_0000;

    memory.delete();
    error_address = 32'hFFFF_FFC0;
    configure_ring(0, base, 8, 100);
    response_hold = 1;
    for (int index = 0; index < 2; index++) begin
      send_record(0, 1, record);
      kept.push_back(record);
    end
    while (response_queue.size() < 2) @(posedge clk);
    axil_write(ring_address(0, R_CTRL), 0);
    axil_write(ring_address(0, R_SIZE), 4, SLVERR);
    expect_read(ring_address(0, R_SIZE), 8);
    axil_write(ring_address(0, R_ADDR), base);
    response_hold = 0;
    wait_idle_memory();
    expect_read(ring_address(0, R_WRITE), 2);
    for (int index = 0; index < 2; index++) begin
      check(memory_record(base + 64 * index) == kept[index], $sformatf(
            "record %0d committed while disabled", index));
    end
    axil_write(ring_address(0, R_SIZE), 4);
    expect_read(ring_address(0, R_SIZE), 4);
  endtask

  // A response that reaches the ring in the cycle of a restart belongs to a
  // record from before the restart, so it is a drop and records no error. The
  // failing response is released at growing offsets from the enable write
  // until one trial puts both in the same cycle.
  int restart_cycle = -1;
  int response_cycle = -1;

  always @(posedge clk) begin
    if (u_dut.g_ring[0].u_ring.host_access_valid_s2 &&
        u_dut.g_ring[0].u_ring.host_access_write_s2 &&
        u_dut.g_ring[0].u_ring.host_select_ring_s2 &&
        u_dut.g_ring[0].u_ring.host_access_address_s2[4:0] == 5'(R_CTRL) &&
        u_dut.g_ring[0].u_ring.host_access_data_s2[0]) begin
      restart_cycle <= cycle;
    end
    if (u_dut.g_ring[0].u_ring.ring_response_valid) response_cycle <= cycle;
  end

  task automatic test_restart_response();
    logic [511:0] record;
    logic [31:0] base = 32'h0030_0000;
    logic [31:0] drops_before;
    logic [31:0] drops_after;
    logic [31:0] status;
    int met = 0;

    memory.delete();
    error_address = base;
    error_code = SLVERR;
    for (int offset = 0; offset < 16; offset++) begin
      configure_ring(0, base, 8, 100);
      axil_write(ring_address(0, R_STATUS), 32'h2);
      response_hold = 1;
      send_record(0, 1, record);
      while (response_queue.size() < 1) @(posedge clk);
      wait_cycles(8);
      axil_write(ring_address(0, R_CTRL), 0);
      axil_read(ring_address(0, R_DROPS), drops_before);
      fork
        axil_write(ring_address(0, R_CTRL), 1);
        begin
          wait_cycles(offset);
          response_hold = 0;
        end
      join
      wait_idle_memory();
      axil_read(ring_address(0, R_DROPS), drops_after);
      axil_read(ring_address(0, R_STATUS), status);
      expect_read(ring_address(0, R_WRITE), 0);
      if (response_cycle < restart_cycle) begin
        check(drops_after == drops_before && status[1], $sformatf(
              "offset %0d: error before the restart, drops %0d to %0d, status 0x%x",
              offset,
              drops_before,
              drops_after,
              status
              ));
      end else begin
        check(drops_after == drops_before + 1 && !status[1] && !status[0], $sformatf(
              "offset %0d: response at or after the restart, drops %0d to %0d, status 0x%x",
              offset,
              drops_before,
              drops_after,
              status
              ));
      end
      if (response_cycle == restart_cycle) met++;
    end
    check(met > 0, "no response arrived in the cycle of a restart");
    error_address = 32'hFFFF_FFC0;
    axil_write(ring_address(0, R_CTRL), 0);
    axil_write(ring_address(0, R_STATUS), 32'h2);
  endtask

  // MAIN
  initial begin
    for (int band = 0; band < BANDS; band++) sched_stall[band] = 0;
    wait_cycles(5);
    test_first_cycle_access();
    $display("cycle %0d: test_first_cycle_access done, %0d errors", cycle, errors);
    test_reset_values();
    $display("cycle %0d: test_reset_values done, %0d errors", cycle, errors);
    test_status_registers();
    $display("cycle %0d: test_status_registers done, %0d errors", cycle, errors);
    test_slverr();
    $display("cycle %0d: test_slverr done, %0d errors", cycle, errors);
    test_channel_errors();
    $display("cycle %0d: test_channel_errors done, %0d errors", cycle, errors);
    test_channel_commands();
    $display("cycle %0d: test_channel_commands done, %0d errors", cycle, errors);
    test_commit();
    $display("cycle %0d: test_commit done, %0d errors", cycle, errors);
    test_interrupts();
    $display("cycle %0d: test_interrupts done, %0d errors", cycle, errors);
    test_ring_registers();
    $display("cycle %0d: test_ring_registers done, %0d errors", cycle, errors);
    test_ring_basic();
    $display("cycle %0d: test_ring_basic done, %0d errors", cycle, errors);
    test_ring_full_and_wrap();
    $display("cycle %0d: test_ring_full_and_wrap done, %0d errors", cycle, errors);
    test_error_response();
    $display("cycle %0d: test_error_response done, %0d errors", cycle, errors);
    test_back_pressure();
    $display("cycle %0d: test_back_pressure done, %0d errors", cycle, errors);
    test_other_rings();
    $display("cycle %0d: test_other_rings done, %0d errors", cycle, errors);
    test_unit_pages();
    $display("cycle %0d: test_unit_pages done, %0d errors", cycle, errors);
    test_unit_sources();
    $display("cycle %0d: test_unit_sources done, %0d errors", cycle, errors);
    test_table_page();
    $display("cycle %0d: test_table_page done, %0d errors", cycle, errors);
    test_same_cycle_drops();
    $display("cycle %0d: test_same_cycle_drops done, %0d errors", cycle, errors);
    test_result_crossing();
    $display("cycle %0d: test_result_crossing done, %0d errors", cycle, errors);
    test_random_traffic();
    $display("cycle %0d: test_random_traffic done, %0d errors", cycle, errors);
    test_software_header();
    $display("cycle %0d: test_software_header done, %0d errors", cycle, errors);
    test_size_in_flight();
    $display("cycle %0d: test_size_in_flight done, %0d errors", cycle, errors);
    test_restart_response();
    $display("cycle %0d: test_restart_response done, %0d errors", cycle, errors);
    wait_cycles(20);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("TEST FAILED (%0d errors in %0d checks)", errors, checks);
    end
    $finish;
  end

  initial begin
    #20000000;
    $display("TEST FAILED (time-out)");
    $finish;
  end

endmodule
