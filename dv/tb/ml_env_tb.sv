`timescale 1ps / 1ps

module ml_env_tb;
  import ml_env_pkg::*;

  logic clk = 0;
  logic rst_n = 0;

  ml_axil_if axil_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ml_axi_if axi_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ml_env_responder responder (
      .axil(axil_if),
      .axi (axi_if)
  );

  initial forever #940 clk = ~clk;

  // CODE CHECKS
  function automatic longint unsigned natural_period(bit [26:0] taps, bit [26:0] start,
                                                     longint unsigned limit);
    bit [26:0] state = start;
    longint unsigned steps = 0;
    do begin
      state = galois_step(state, taps);
      steps++;
    end while (state != start && steps < limit);
    return steps;
  endfunction

  function automatic int unsigned ones_in_period(bit [26:0] taps, bit [26:0] start,
                                                 int unsigned period);
    bit [26:0] state = start;
    int unsigned ones = 0;
    repeat (period) begin
      ones += state[0];
      state = galois_step(state, taps);
    end
    return ones;
  endfunction

  // Arm references of one satellite must repeat with the code period and not sooner
  task automatic check_composite(ml_kind_e kind, int arm, int unsigned period);
    ml_profile profile = new(kind);
    bit [26:0] init[ML_LFSRS];
    ml_code_gen code;
    int references[ML_ARMS];
    bit ms_start;
    int chips[$];
    bit shorter = 1;
    satellite_init(kind, 5, init);
    code = new(profile, init);
    repeat (2 * period) begin
      code.next_chip(references, ms_start);
      chips.push_back(references[arm]);
    end
    for (int k = 0; k < period; k++)
      if (chips[k] != chips[k+period]) begin
        fail($sformatf("kind %0d arm %0d: chip %0d differs one period later", kind, arm, k));
        break;
      end
    for (int k = 0; k < period; k++) if (chips[k] != chips[k+period/2]) shorter = 0;
    check(!shorter, $sformatf("kind %0d arm %0d repeats within half its period", kind, arm));
    check_count++;
  endtask

  task automatic test_codes();
    bit [26:0] init[ML_LFSRS];
    check_equal("G1 period", natural_period(TAPS_G1, 27'h3FF, 5000), 1023);
    check_equal("G2 period", natural_period(TAPS_G2, 27'h3FF, 5000), 1023);
    check_equal("XA period", natural_period(TAPS_XA, 27'h1FFF, 20000), 8191);
    check_equal("XB period", natural_period(TAPS_XB, 27'h1FFF, 20000), 8191);
    check_equal("G1 ones", ones_in_period(TAPS_G1, 27'h3FF, 1023), 512);
    check_equal("XB ones", ones_in_period(TAPS_XB, 27'h1FFF, 8191), 4096);
    check_equal("CM period", natural_period(TAPS_CM, 27'h1, 64'd200_000_000), 134217727);
    check_equal("CL period", natural_period(TAPS_CL, 27'h1, 64'd200_000_000), 134217727);
    for (int prn = 1; prn <= 32; prn++) begin
      satellite_init(KIND_L5, prn, init);
      check(init[1] != 0 && init[2] != 0 && init[1] != init[2], "L5 XB initial states");
      satellite_init(KIND_L2C, prn, init);
      check(init[0] != 0 && init[1] != 0, "L2C initial states");
    end

    check_composite(KIND_CA, ML_ARM_DATA, 1023);
    check_composite(KIND_L2C, ML_ARM_DATA, 20460);
    check_composite(KIND_L5, ML_ARM_DATA, 102300);
    check_composite(KIND_L5, ML_ARM_PILOT, 204600);
    check_composite(KIND_DETECT, ML_ARM_PILOT, 1023);

    // CL short cycle and the chip slots of L2C
    begin
      ml_profile profile = new(KIND_L2C);
      ml_code_gen code;
      int references[ML_ARMS];
      bit ms_start;
      bit [26:0] cl_state;
      satellite_init(KIND_L2C, 9, init);
      code = new(profile, init);
      for (int chip = 0; chip < 2 * CL_LENGTH; chip++) begin
        code.next_chip(references, ms_start);
        if (chip < 4096 && ((references[ML_ARM_DATA] != 0) == chip[0] ||
                            (references[ML_ARM_PILOT] != 0) != chip[0])) begin
          fail($sformatf("L2C chip %0d on the wrong arm", chip));
          break;
        end
        if (chip > 0 && chip < 2 * CL_LENGTH - 2 && code.state[0] == init[0] && chip % 2 == 1)
          fail($sformatf("CL returned to its initial state after %0d chips", chip));
      end
      check_equal("CL state after 767,250 CL chips", code.state[0], init[0]);
      check_equal("CM counter after its short cycles", code.counter[1], (CL_LENGTH) % CM_LENGTH);
    end
  endtask

  // QUANTIZER
  task automatic test_quantizer();
    check_equal("quantize 0.5", ml_rf_gen::quantize(0.5), 0);
    check_equal("quantize -0.5", ml_rf_gen::quantize(-0.5), 4'hF);
    check_equal("quantize 14.9", ml_rf_gen::quantize(14.9), 7);
    check_equal("quantize 40", ml_rf_gen::quantize(40.0), 7);
    check_equal("quantize -40", ml_rf_gen::quantize(-40.0), 4'h8);
    check_equal("quantize 3.2", ml_rf_gen::quantize(3.2), 1);
  endtask

  // RF STATISTICS
  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  task automatic test_rf();
    ml_rf_gen rf = new(5);
    ml_satellite satellite = new(KIND_CA, 3, 0, 7);
    bit [3:0] codes[2*ML_BANDS];
    real sum = 0.0, square = 0.0;
    int histogram[16];
    satellite.amplitude = 0.0;
    rf.add(0, satellite);
    repeat (40920) begin
      int level;
      rf.next(codes);
      level = 2 * int'(signed'(codes[0])) + 1;
      sum += real'(level);
      square += real'(level * level);
      histogram[codes[0]]++;
    end
    check(magnitude(sum / 40920.0) < 0.1, $sformatf("RF mean %f", sum / 40920.0));
    check(magnitude($sqrt(square / 40920.0) - 3.3) < 0.4, $sformatf(
          "RF rms %f", $sqrt(square / 40920.0)));
    check(histogram[4'h8] < 40 && histogram[4'h7] < 40, "RF clips too often");
    check_equal("satellite chips in 1 ms", satellite.code.ms_count, 1);
  endtask

  // AXI4-LITE DRIVER AGAINST THE REGISTER FILE
  task automatic test_axil(ml_axil_driver axil);
    bit [31:0] model[16];
    bit [31:0] data;
    bit [1:0] response;
    ml_random random = new(3);
    for (int index = 0; index < 16; index++) model[index] = 0;
    repeat (400) begin
      int index = random.range(0, 15);
      if (random.chance(50)) begin
        bit [31:0] value = random.next();
        bit [ 3:0] strobe = random.chance(80) ? 4'hF : 4'(random.range(0, 14));
        axil.write(16'(4 * index), value, response, strobe);
        check_equal("register write response", response, strobe == 4'hF ? 0 : 2);
        if (strobe == 4'hF) model[index] = value;
      end else begin
        axil.read(16'(4 * index), data, response);
        check_equal("register read", data, model[index]);
        check_equal("register read response", response, ML_AXI_RESP_OKAY);
      end
    end
    axil.read(16'h0100, data, response);
    check_equal("undefined read response", response, ML_AXI_RESP_SLVERR);
  endtask

  // AXI4 MEMORY MODEL AGAINST THE RECORD WRITER
  task automatic test_memory(ml_axi_memory memory);
    memory.b_delay_max = 40;
    memory.error_burst = 7;
    memory.error_response = 2'b11;
    responder.records_to_send = 40;
    wait (responder.responses == 40);
    repeat (10) @(negedge clk);
    check_equal("bursts accepted", memory.bursts_accepted, 40);
    for (int record = 0; record < 40; record++) begin
      bit [511:0] data = memory.read_record(32'h100 + 32'(64 * record));
      for (int beat = 0; beat < 4; beat++)
      if (record != 7)
        check_equal($sformatf("record %0d beat %0d", record, beat), data[128*beat+:64],
                    responder.pattern(record, beat) [63:0]);
      check_equal($sformatf("response %0d", record), responder.response_log[record],
                  record == 7 ? 2'b11 : 2'b00);
    end
    check(memory.max_outstanding > 1, "memory never held two responses");
  endtask

  initial begin
    automatic ml_axil_driver axil = new(axil_if, 1);
    automatic ml_axi_memory  memory = new(axi_if, 2);
    $timeformat(-9, 3, " ns", 0);
    axil.idle();
    memory.reset_state();
    repeat (5) @(negedge clk);
    rst_n = 1;
    fork
      memory.run();
    join_none
    test_codes();
    test_quantizer();
    test_rf();
    test_axil(axil);
    test_memory(memory);
    final_report("env_selftest");
    $finish;
  end
endmodule
