// Bring-up bench of the acquisition unit with C/A snapshots of known code phase and Doppler.
module ml_acq_smoke_tb;

  import ml_acq_smoke_pkg::*;

  localparam int SAMPLE_GAP = 4;  // cycles between acquisition samples
  localparam int TIMEOUT_CYCLES = 20_000_000;
  localparam logic [15:0] PAGE = 16'h0800;

  logic clk = 0;
  logic rst_n = 0;

  always #1 clk = ~clk;

  // DUT PORTS
  logic         acq_reg_request = 0;
  logic         ureg_write = 0;
  logic [ 15:0] ureg_address = 0;
  logic [ 31:0] ureg_write_data = 0;
  wire          acq_reg_done;
  wire          acq_reg_error;
  wire  [ 31:0] acq_reg_read_data;
  logic [863:0] profile_bus = 0;
  logic [  2:0] acq_valid = 0;
  logic [ 23:0] acq_sample = 0;
  logic [ 95:0] acq_index = 0;
  logic         loop_job_valid = 0;
  wire          loop_job_ready;
  logic [191:0] loop_job_data = 0;
  wire          acq_loop_valid;
  wire  [159:0] acq_loop_data;
  wire          acq_record_valid;
  wire  [  1:0] acq_record_beat;
  wire  [127:0] acq_record_data;
  logic         acq_record_ready = 1;
  wire  [  1:0] acq_irq_event;

  ml_acq u_acq (
      .clk              (clk),
      .rst_n            (rst_n),
      .acq_reg_request  (acq_reg_request),
      .ureg_write       (ureg_write),
      .ureg_address     (ureg_address),
      .ureg_write_data  (ureg_write_data),
      .acq_reg_done     (acq_reg_done),
      .acq_reg_error    (acq_reg_error),
      .acq_reg_read_data(acq_reg_read_data),
      .profile_bus      (profile_bus),
      .track_valid      (3'b000),
      .track_sample     (24'd0),
      .track_index      (96'd0),
      .acq_valid        (acq_valid),
      .acq_sample       (acq_sample),
      .acq_index        (acq_index),
      .loop_job_valid   (loop_job_valid),
      .loop_job_ready   (loop_job_ready),
      .loop_job_data    (loop_job_data),
      .acq_loop_valid   (acq_loop_valid),
      .acq_loop_data    (acq_loop_data),
      .acq_record_valid (acq_record_valid),
      .acq_record_beat  (acq_record_beat),
      .acq_record_data  (acq_record_data),
      .acq_record_ready (acq_record_ready),
      .acq_irq_event    (acq_irq_event)
  );


  // CHECKS
  int errors = 0;
  int checks = 0;

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("%t check failed: %s", $time, what);
    end
  endtask

  // RECORD MONITOR
  logic [511:0] record;
  logic [159:0] loop_result;
  int records = 0;
  int loop_results = 0;
  int done_events = 0;
  int reject_events = 0;
  longint cycle = 0;
  longint record_cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (acq_record_valid) begin
      record[128*acq_record_beat+:128] <= acq_record_data;
      if (acq_record_beat == 2'd3) begin
        records <= records + 1;
      end
      if (acq_record_beat == 2'd0) record_cycle <= cycle;
    end
    if (acq_loop_valid) begin
      loop_result  <= acq_loop_data;
      loop_results <= loop_results + 1;
    end
    if (acq_irq_event[0]) done_events <= done_events + 1;
    if (acq_irq_event[1]) reject_events <= reject_events + 1;
  end

  task automatic wait_record(int count);
    int waited = 0;
    while (records < count && waited < TIMEOUT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (records < count) $fatal(1, "no record after %0d cycles", TIMEOUT_CYCLES);
    @(posedge clk);
  endtask

  // REGISTER BUS
  task automatic reg_access(bit write, logic [7:0] offset, logic [31:0] data, output logic [31:0] read_data,
                            output bit error);
    @(posedge clk);
    acq_reg_request <= 1;
    ureg_write <= write;
    ureg_address <= PAGE | 16'(offset);
    ureg_write_data <= data;
    @(posedge clk);
    acq_reg_request <= 0;
    ureg_write_data <= 'x;
    while (!acq_reg_done) @(posedge clk);
    read_data = acq_reg_read_data;
    error = acq_reg_error;
  endtask

  task automatic reg_write(logic [7:0] offset, logic [31:0] data, bit expect_error = 0);
    logic [31:0] unused;
    bit error;
    reg_access(1, offset, data, unused, error);
    check(error == expect_error, $sformatf("write 0x%02h error %0d", offset, error));
  endtask

  task automatic reg_read(logic [7:0] offset, output logic [31:0] data, input bit expect_error = 0);
    bit error;
    reg_access(0, offset, 0, data, error);
    check(error == expect_error, $sformatf("read 0x%02h error %0d", offset, error));
  endtask

  task automatic post_job(job_t job, bit expect_error = 0);
    logic [191:0] words = job_words(job);
    for (int w = 0; w < 6; w++) reg_write(8'(4 * w), words[32*w+:32]);
    reg_write(8'h18, 0, expect_error);
  endtask

  // STIMULUS
  profile_t ca_profile;
  logic [7:0] snapshot[];
  int sample_index = 1000;
  bit stream_on = 0;
  int stream_base;

  function automatic void make_profile();
    ca_profile.taps = '{'h204, 'h26B, 0};
    ca_profile.short_cycle = '{0, 0, 0};
    ca_profile.lfsr_slots = '{3, 3, 0};
    ca_profile.restart = '{0, 0, 0};
    ca_profile.select = '{3, 0};
    ca_profile.arm_slots = '{3, 0};
    ca_profile.ms_chips = 1023;
    ca_profile.period_ms = 1;
  endfunction

  // Gaussian noise from a sum of twelve uniforms.
  function automatic real noise();
    real total = 0;
    for (int k = 0; k < 12; k++) total += $urandom_range(0, 65535) / 65536.0;
    return total - 6.0;
  endfunction

  function automatic logic [3:0] quantize(real value);
    int v = int'($floor(value + 0.5));
    if (v > 7) v = 7;
    if (v < -7) v = -7;
    return 4'(v);
  endfunction

  // Snapshot sample n carries chip floor(((n - lag) mod 2,046) / 2) at Doppler hz.
  function automatic void make_snapshot(job_t job, int length, real lag, real hz, real amplitude,
                                        real sigma);
    int chips[CHIPS];
    real phase0 = $urandom_range(0, 999) / 1000.0;
    job_t plain = job;
    plain.phase = 0;
    make_chips(ca_profile, plain, chips);
    snapshot = new[length];
    for (int n = 0; n < length; n++) begin
      real position = (n - lag) - 2046.0 * $floor((n - lag) / 2046.0);
      int chip_index = int'($floor(position / 2.0));
      real angle = 2.0 * 3.14159265358979 * (hz * n / 2.046e6 + phase0);
      real i_value = amplitude * chips[chip_index] * $cos(angle) + sigma * noise();
      real q_value = amplitude * chips[chip_index] * $sin(angle) + sigma * noise();
      snapshot[n] = {quantize(i_value), quantize(q_value)};
    end
  endfunction

  // Samples are streamed continuously on band 0; index i carries snapshot
  // sample i - stream_base and gap codes outside the snapshot.
  always @(posedge clk) begin
    acq_valid <= 3'b000;
    if (stream_on && cycle % longint'(SAMPLE_GAP) == 0) begin
      automatic int n = sample_index - stream_base;
      acq_valid[0] <= 1'b1;
      acq_index[31:0] <= 32'(sample_index);
      acq_sample[7:0] <= (n >= 0 && n < snapshot.size()) ? snapshot[n] : 8'h81;
      sample_index <= sample_index + 1;
    end
  end

  // Rate units of the first bin field and Hz at 2.046 Msps.
  function automatic real bin_hz(job_t job, int bin);
    longint rate = longint'(job.first_bin) * 256 + longint'(bin) * job.spacing * 4096;
    return rate * 2.046e6 / 4294967296.0;
  endfunction

  function automatic job_t ca_job(int bin_count, int noncoherent, int tag);
    job_t job;
    job.band = 0;
    job.mode = 0;
    job.profile = 0;
    job.arm = 0;
    job.now = 0;
    job.tag = tag;
    job.channel = 5;
    job.generation = 3;
    job.noncoherent = noncoherent;
    job.coherent = 1;
    job.init0 = 'h3FF;
    job.init1 = 'h155 + tag;
    job.init2 = 0;
    job.phase = 0;
    job.spacing = 128;
    job.first_bin = -(bin_count / 2) * 128 * 16;
    job.bin_count = bin_count;
    job.start = 0;
    return job;
  endfunction

  // ONE SEARCH
  // Streams a snapshot, runs the job from the host or the loop and compares
  // the record with the model and the peak with the stimulus. The replica
  // starts at chip job.phase, which moves the peak by two lags a chip.
  task automatic run_search(job_t job, bit from_loop, real lag, int true_bin, real offset_hz, real amplitude,
                            real sigma, bit measure, bit tolerant = 0);
    int length = 2046 * (job.noncoherent - 1) + 4096;
    int peak_lag = (int'(lag) + 2 * job.phase) % 2046;
    real hz = bin_hz(job, true_bin) + offset_hz;
    result_t expected;
    logic [511:0] expected_bits;
    longint last_sample_cycle;
    int records_before = records;

    make_snapshot(job, length, lag, hz, amplitude, sigma);
    stream_base = sample_index + 200;
    job.start = stream_base & 32'hFF_FFFF;

    if (from_loop) begin
      @(posedge clk);
      loop_job_data <= job_words(job);
      loop_job_valid <= 1;
      @(posedge clk);
      while (!loop_job_ready) @(posedge clk);
      loop_job_valid <= 0;
      @(posedge clk);
      check(!loop_job_ready, "loop ready with the slot occupied");
      post_job(job, 1);
    end else begin
      post_job(job);
    end

    search(ca_profile, job, snapshot, expected);
    expected_bits = record_bits(job, from_loop, expected, stream_base);

    while (sample_index < stream_base + length) @(posedge clk);
    last_sample_cycle = cycle;
    wait_record(records_before + 1);

    check(record[27:24] == 0, $sformatf("status %0d", record[27:24]));
    if (tolerant) begin
      // Found means within half a chip (one lag) and one bin of the truth.
      real lag_error = record[111:96] - (lag + 2 * job.phase);
      int bin_error = int'(record[127:112]) - true_bin;
      lag_error = lag_error - 2046.0 * $floor(lag_error / 2046.0 + 0.5);
      $display("TRIAL lag %0.2f bin %0d offset %0.1f Hz found lag %0d bin %0d hit=%0d", lag, true_bin,
               offset_hz, record[111:96], record[127:112],
               lag_error <= 1.0 && lag_error >= -1.0 && bin_error <= 1 && bin_error >= -1);
      check(lag_error <= 1.0 && lag_error >= -1.0, $sformatf("peak lag error %0.2f", lag_error));
      check(bin_error <= 1 && bin_error >= -1, $sformatf("peak bin error %0d", bin_error));
    end else begin
      check(record[111:96] == 16'(peak_lag), $sformatf("peak lag %0d, stimulus %0d", record[111:96], peak_lag));
      check(record[127:112] == 16'(true_bin), $sformatf("peak bin %0d, stimulus %0d", record[127:112],
                                                        true_bin));
    end
    check(record == expected_bits, "record differs from the model");
    if (record != expected_bits) begin
      $display("record   %h", record);
      $display("expected %h", expected_bits);
    end
    if (from_loop) begin
      check(loop_results > 0 && loop_result == record[159:0], "loop result differs from record bits 159:0");
    end
    $display("search: %0d bins x %0d ms, peak lag %0d bin %0d power %0d, noise %0d, exponent %0d",
             job.bin_count, job.noncoherent, record[111:96], record[127:112], record[159:128], record[95:64],
             record[33:28]);
    if (measure) begin
      real ms = (record_cycle - last_sample_cycle) / 531.96e3;
      $display("search time: %0d cycles after the last snapshot sample, %0.2f ms at 531.96 MHz",
               record_cycle - last_sample_cycle, ms);
      check(ms <= 12.0, $sformatf("C/A search takes %0.2f ms, figure 12 ms", ms));
    end
  endtask

  // REJECTED JOBS
  task automatic expect_reject(job_t job, int status);
    int records_before = records;
    post_job(job);
    wait_record(records_before + 1);
    check(record[27:24] == 4'(status), $sformatf("status %0d, expected %0d", record[27:24], status));
    check(record[511:28] == 0, "rejected record carries results");
  endtask

  task automatic test_rejects();
    job_t job;
    logic [31:0] value;
    int rejects_before = reject_events;

    job = ca_job(5, 2, 1);
    job.band = 3;
    expect_reject(job, 1);
    job = ca_job(5, 2, 2);
    job.mode = 3;
    expect_reject(job, 2);
    job = ca_job(5, 2, 3);
    job.mode = 2;
    expect_reject(job, 3);
    job = ca_job(5, 2, 4);
    job.bin_count = 0;
    expect_reject(job, 4);
    job = ca_job(5, 2, 5);
    job.bin_count = 65;
    expect_reject(job, 4);
    job = ca_job(5, 21, 6);
    expect_reject(job, 5);
    job = ca_job(5, 2, 7);
    job.coherent = 2;
    expect_reject(job, 5);
    job = ca_job(5, 2, 8);
    job.profile = 1;
    expect_reject(job, 6);
    check(reject_events == rejects_before + 8, "reject interrupts");

    // Start index already passed
    job = ca_job(5, 2, 9);
    job.start = (sample_index - 50) & 32'hFF_FFFF;
    expect_reject(job, 7);

    // Cancel while waiting for a distant start
    job = ca_job(5, 2, 10);
    job.start = (sample_index + 100000) & 32'hFF_FFFF;
    post_job(job);
    repeat (50) @(posedge clk);
    reg_read(8'h1C, value);
    check(value[1:0] == 2'b11, $sformatf("STATUS while waiting %h", value));
    begin
      automatic int records_before = records;
      reg_write(8'h28, 0);
      wait_record(records_before + 1);
      check(record[27:24] == 8 && record[511:28] == 0, $sformatf("cancelled record status %0d", record[27:24]));
    end
    reg_write(8'h28, 0);

    // Registers
    reg_write(8'h00, 32'hFFFF_FFFF);
    reg_read(8'h00, value);
    check(value == 32'h3FFF_FFFF, "JOB0 reserved bits");
    reg_write(8'h0C, 32'hFFFF_FFFF);
    reg_read(8'h0C, value);
    check(value == 32'h07FF_FFFF, "JOB3 reserved bits");
    reg_read(8'h24, value);
    check(value == 10, $sformatf("REJECTS %0d", value));
    reg_read(8'h1C, value);
    check(value[7:4] == 8 && value[15:8] == 10 && value[0] == 0, $sformatf("STATUS %h", value));
    reg_read(8'h2C, value, 1);
    reg_read(8'h28, value);
    check(value == 0, "CANCEL reads 0");
    reg_write(8'h40, 0, 1);
    reg_write(8'h20, 5);
    reg_read(8'h18, value);
    check(value == 0, "POST reads 0");
  endtask

  // RESET IN MID-SEARCH
  // A core reset during a search ends it without a record, clears the
  // registers, and the next job runs normally.
  task automatic test_reset();
    job_t job = ca_job(5, 2, 60);
    logic [31:0] value;
    int records_before = records;

    make_snapshot(job, 2046 + 4096, 100, 0.0, 1.5, 2.5);
    job.now = 1;
    post_job(job);
    repeat (40000) @(posedge clk);
    reg_read(8'h1C, value);
    check(value[0] == 1, "slot occupied before the reset");
    rst_n <= 0;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    acq_reg_request <= 1;
    ureg_write <= 0;
    ureg_address <= PAGE | 16'h1C;
    @(posedge clk);
    acq_reg_request <= 0;
    while (!acq_reg_done) @(posedge clk);
    check(!acq_reg_error && acq_reg_read_data == 0, "STATUS after the reset");
    reg_read(8'h00, value);
    check(value == 0, "JOB0 after the reset");
    reg_read(8'h20, value);
    check(value == 0, "DONE after the reset");
    repeat (200000) @(posedge clk);
    check(records == records_before, "record after a reset in mid-search");
    job.now = 0;
    run_search(job, 1, 777, 2, 20.0, 1.5, 2.5, 0);
  endtask

  // MAIN
  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "ca";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    make_profile();
    profile_bus[0+:216] = profile_bits(ca_profile);
    begin
      automatic profile_t other = ca_profile;
      other.ms_chips = 10230;
      profile_bus[216+:216] = profile_bits(other);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (5) @(posedge clk);
    stream_on <= 1;

    case (test)
      "ca": begin
        automatic job_t job = ca_job(41, 10, 17);
        automatic int lag = $urandom_range(2, 2045);
        automatic int bin = $urandom_range(0, 40);
        run_search(job, 0, lag, bin, 37.0, 2.0, 2.5, 1);
        check(done_events == 1, "done interrupt");
      end
      "short": begin
        // Loop jobs, a busy POST and a host job behind them
        automatic job_t job = ca_job(5, 3, 40);
        logic [31:0] value;
        for (int trial = 0; trial < 3; trial++) begin
          automatic int lag = $urandom_range(2, 1800);
          automatic int bin = $urandom_range(0, 4);
          job.phase = trial == 1 ? 100 : 0;
          run_search(job, trial != 1, lag, bin, -60.0, 1.5, 2.5, 0);
          job.tag++;
        end
        check(loop_results == 2, $sformatf("loop results %0d", loop_results));
        reg_read(8'h20, value);
        check(value == 3, $sformatf("DONE %0d", value));
      end
      "weak": begin
        // C/A at 38 dB-Hz: per-sample SNR -25.1 dB, noise sigma 2.5 levels
        automatic int trials = 2;
        automatic real sigma = 2.5;
        automatic real amplitude = sigma * $sqrt(2.0 * $pow(10.0, (38.0 - 10.0 * $log10(2.046e6)) / 10.0));
        void'($value$plusargs("trials=%d", trials));
        for (int trial = 0; trial < trials; trial++) begin
          automatic job_t job = ca_job(41, 10, 80 + trial);
          automatic real lag = $urandom_range(2000, 2043000) / 1000.0;
          automatic int bin = $urandom_range(1, 39);
          automatic int offset_step = $urandom_range(0, 2000);
          automatic real offset = (offset_step - 1000) / 1000.0 * 125.0;
          run_search(job, 0, lag, bin, offset, amplitude, sigma, 0, 1);
        end
      end
      "rejects": test_rejects();
      "reset": test_reset();
      default: $fatal(1, "unknown test %s", test);
    endcase

    repeat (20) @(posedge clk);
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d of %0d checks failed)", errors, checks);
    $finish;
  end

endmodule
