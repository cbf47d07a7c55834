// Bring-up bench of the acquisition unit with snapshots of known code phase and Doppler.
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
  `include "ml_profile.vh"
  logic [4*PBUS_BITS-1:0] profile_bus = 0;
  logic [  2:0] acq_valid = 0;
  logic [ 23:0] acq_sample = 0;
  logic [ 95:0] acq_index = 0;
  logic [  2:0] track_valid = 0;
  logic [ 23:0] track_sample = 0;
  logic [ 95:0] track_index = 0;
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
      .track_valid      (track_valid),
      .track_sample     (track_sample),
      .track_index      (track_index),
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
  profile_t l2c_profile;
  profile_t l5_profile;
  logic [7:0] snapshot[];
  int sample_index = 1000;
  bit stream_on = 0;
  int stream_base;
  int stream_band = 0;
  bit stream_track = 0;

  function automatic void make_profile();
    ca_profile.taps = '{'h204, 'h26B, 0};
    ca_profile.short_cycle = '{0, 0, 0};
    ca_profile.lfsr_slots = '{3, 3, 0};
    ca_profile.restart = '{0, 0, 0};
    ca_profile.select = '{3, 0};
    ca_profile.arm_slots = '{3, 0};
    ca_profile.ms_chips = 1023;
    ca_profile.period_ms = 1;

    // CL on odd chips in LFSR 0, CM on even chips in LFSR 1
    l2c_profile.taps = '{'h4C1_B2A5, 'h2A5_3C69, 0};
    l2c_profile.short_cycle = '{767250, 10230, 0};
    l2c_profile.lfsr_slots = '{2, 1, 0};
    l2c_profile.restart = '{0, 0, 0};
    l2c_profile.select = '{2, 1};
    l2c_profile.arm_slots = '{1, 2};
    l2c_profile.ms_chips = 1023;
    l2c_profile.period_ms = 20;

    // XA short-cycled, XB of I5 and Q5, all restarted every millisecond
    l5_profile.taps = '{'h1B00, 'h1D8E, 'h1D8E};
    l5_profile.short_cycle = '{8190, 0, 0};
    l5_profile.lfsr_slots = '{3, 3, 3};
    l5_profile.restart = '{1, 1, 1};
    l5_profile.select = '{3, 5};
    l5_profile.arm_slots = '{3, 3};
    l5_profile.ms_chips = 10230;
    l5_profile.period_ms = 1;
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
  // Aided searches take band 1 or 2, and L5 the tracking stream; the other
  // interface of that band stays idle.
  always @(posedge clk) begin
    acq_valid   <= 3'b000;
    track_valid <= 3'b000;
    if (stream_on && cycle % longint'(SAMPLE_GAP) == 0) begin
      automatic int n = sample_index - stream_base;
      automatic logic [7:0] value = (n >= 0 && n < snapshot.size()) ? snapshot[n] : 8'h81;
      if (stream_track) begin
        track_valid[stream_band] <= 1'b1;
        track_index[32*stream_band+:32] <= 32'(sample_index);
        track_sample[8*stream_band+:8] <= value;
      end else begin
        acq_valid[stream_band] <= 1'b1;
        acq_index[32*stream_band+:32] <= 32'(sample_index);
        acq_sample[8*stream_band+:8] <= value;
      end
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

    // One call site for every rejected job keeps the bench quick to build.
    job_t jobs[$];
    int statuses[$];

    job = ca_job(5, 2, 1);
    job.band = 3;
    jobs.push_back(job);
    statuses.push_back(1);
    job = ca_job(5, 2, 2);
    job.mode = 3;
    jobs.push_back(job);
    statuses.push_back(2);
    job = ca_job(5, 2, 3);
    job.mode = 2;
    jobs.push_back(job);
    statuses.push_back(2);
    job = ca_job(5, 2, 4);
    job.bin_count = 0;
    jobs.push_back(job);
    statuses.push_back(4);
    job = ca_job(5, 2, 5);
    job.bin_count = 65;
    jobs.push_back(job);
    statuses.push_back(4);
    job = ca_job(5, 21, 6);
    jobs.push_back(job);
    statuses.push_back(5);
    job = ca_job(5, 2, 7);
    job.coherent = 2;
    jobs.push_back(job);
    statuses.push_back(5);
    job = ca_job(5, 2, 8);
    job.profile = 1;
    jobs.push_back(job);
    statuses.push_back(6);
    job = ca_job(5, 2, 11);
    job.mode = 1;
    jobs.push_back(job);
    statuses.push_back(2);
    job = aided_job(1, 5, 12);
    job.band = 2;
    jobs.push_back(job);
    statuses.push_back(2);
    job = aided_job(1, 6, 13);
    jobs.push_back(job);
    statuses.push_back(4);
    job = aided_job(2, 6, 14);
    jobs.push_back(job);
    statuses.push_back(4);
    job = aided_job(1, 5, 15);
    job.coherent = 1;
    jobs.push_back(job);
    statuses.push_back(5);
    job = aided_job(1, 5, 16);
    job.noncoherent = 2;
    jobs.push_back(job);
    statuses.push_back(5);
    job = aided_job(2, 5, 17);
    job.coherent = 2;
    jobs.push_back(job);
    statuses.push_back(5);
    job = aided_job(2, 5, 18);
    job.profile = 2;
    jobs.push_back(job);
    statuses.push_back(6);
    job = aided_job(1, 5, 19);
    job.profile = 3;
    jobs.push_back(job);
    statuses.push_back(6);
    job = aided_job(1, 5, 20);
    job.arm = 1;
    job.profile = 0;
    jobs.push_back(job);
    statuses.push_back(6);
    for (int index = 0; index < jobs.size(); index++) expect_reject(jobs[index], statuses[index]);
    check(reject_events == rejects_before + 18, "reject interrupts");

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
    check(value == 32'hFFFF_FFFF, "JOB3 with the drift field reads back whole");
    reg_read(8'h24, value);
    check(value == 20, $sformatf("REJECTS %0d", value));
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

  // AIDED SEARCHES
  function automatic job_t aided_job(int mode, int bin_count, int tag);
    job_t job = ca_job(bin_count, 1, tag);
    job.band = mode;
    job.mode = mode;
    job.profile = mode + 1;
    job.coherent = mode == 1 ? 20 : 1;
    job.init0 = mode == 1 ? 'h12_3456 : 'h1FFF;
    job.init1 = mode == 1 ? 'h6_5A3C + tag : 'h0AB5 + tag;
    job.init2 = 'h1357;
    job.phase = 2000;
    job.spacing = mode == 1 ? 24 : 26;  // 46.8 Hz and 507.4 Hz
    job.first_bin = -(bin_count / 2) * job.spacing * 16;
    return job;
  endfunction

  // The signal carries both arms. Snapshot sample n holds composite chip
  // floor((n - lag) / 2) of the replica stream, so the peak is at lag.
  task automatic run_aided(int mode, int lag, int true_bin, real offset_hz, real amplitude, real sigma);
    job_t job = aided_job(mode, 5, 90 + mode);
    profile_t profile = mode == 1 ? l2c_profile : l5_profile;
    int segments = mode == 1 ? 20 : 10;
    int length = 2046 * (segments - 1) + 4096;
    real rate_hz = mode == 1 ? 2.046e6 : 20.46e6;
    real hz = bin_hz(job, true_bin) * rate_hz / 2.046e6 + offset_hz;
    real phase0 = $urandom_range(0, 999) / 1000.0;
    real figure = mode == 1 ? 3.0 : 2.0;
    int data_chips[];
    int pilot_chips[];
    job_t signal_job = job;
    result_t expected;
    logic [511:0] expected_bits;
    longint last_sample_cycle;
    int records_before = records;

    signal_job.phase = job.phase - 1024;
    make_stream(profile, signal_job, length / 2 + 1100, data_chips);
    signal_job.arm = 1;
    make_stream(profile, signal_job, length / 2 + 1100, pilot_chips);
    snapshot = new[length];
    for (int n = 0; n < length; n++) begin
      int chip = int'($floor((n - lag) / 2.0)) + 1024;
      real angle = 2.0 * 3.14159265358979 * (hz * n / rate_hz + phase0);
      real data_value = data_chips[chip] + (mode == 1 ? pilot_chips[chip] : 0);
      real quadrature = mode == 2 ? pilot_chips[chip] : 0;
      real i_value = amplitude * (data_value * $cos(angle) - quadrature * $sin(angle)) + sigma * noise();
      real q_value = amplitude * (data_value * $sin(angle) + quadrature * $cos(angle)) + sigma * noise();
      snapshot[n] = {quantize(i_value), quantize(q_value)};
    end

    stream_band = mode;
    stream_track = mode == 2;
    stream_base = sample_index + 200;
    // Aided CM names its start in tracking samples, ten to an acquisition sample
    job.start = (mode == 1 ? 10 * stream_base : stream_base) & 32'hFF_FFFF;
    post_job(job);
    search_aided(profile, job, snapshot, expected);
    expected_bits = record_bits(job, 0, expected, stream_base);

    while (sample_index < stream_base + length) @(posedge clk);
    last_sample_cycle = cycle;
    wait_record(records_before + 1);

    check(record[27:24] == 0, $sformatf("status %0d", record[27:24]));
    check(record[111:96] == 16'(lag), $sformatf("peak lag %0d, stimulus %0d", record[111:96], lag));
    check(record[127:112] == 16'(true_bin), $sformatf("peak bin %0d, stimulus %0d", record[127:112], true_bin));
    check(record == expected_bits, "record differs from the model");
    if (record != expected_bits) begin
      $display("record   %h", record);
      $display("expected %h", expected_bits);
    end
    $display("aided %s: peak lag %0d bin %0d power %0d, second %0d, noise %0d, exponent %0d, saturated %0d",
             mode == 1 ? "CM" : "L5", record[111:96], record[127:112], record[159:128], record[223:192],
             record[95:64], record[33:28], record[34]);
    begin
      automatic real ms = (record_cycle - last_sample_cycle) / 531.96e3;
      $display("search time: %0d cycles after the last snapshot sample, %0.2f ms at 531.96 MHz, figure %0.0f ms",
               record_cycle - last_sample_cycle, ms, figure);
      check(ms <= figure, $sformatf("aided search takes %0.2f ms, figure %0.0f ms", ms, figure));
    end
    stream_band = 0;
    stream_track = 0;
  endtask

  typedef struct {
    bit write;
    logic [7:0] offset;
    logic [31:0] data;
  } request_t;

  // JOB REGISTERS DURING THE SLOT COPY
  // Requests on consecutive cycles right after a POST: the slot must keep the
  // posted job, and the registers must return the new values.
  task automatic test_stage();
    job_t old_job = ca_job(1, 1, 'h21);
    job_t new_job = ca_job(1, 1, 'h22);
    logic [191:0] old_words;
    logic [191:0] new_words;
    logic [31:0] read_back[2];
    int records_before;
    request_t requests[6];

    old_job.now = 1;
    new_job.now = 1;
    new_job.bin_count = 0;
    old_words = job_words(old_job);
    new_words = job_words(new_job);
    for (int w = 0; w < 6; w++) reg_write(8'(4 * w), old_words[32*w+:32]);
    records_before = records;
    requests[0] = '{1, 8'h18, 0};
    requests[1] = '{1, 8'h00, new_words[31:0]};
    requests[2] = '{0, 8'h00, 0};
    requests[3] = '{1, 8'h14, new_words[191:160]};
    requests[4] = '{1, 8'h04, new_words[63:32]};
    requests[5] = '{0, 8'h14, 0};
    for (int index = 0; index <= 6; index++) begin
      @(posedge clk);
      if (index < 6) begin
        acq_reg_request <= 1;
        ureg_write <= requests[index].write;
        ureg_address <= PAGE | 16'(requests[index].offset);
        ureg_write_data <= requests[index].data;
      end else begin
        acq_reg_request <= 0;
      end
      @(negedge clk);
      if (index == 3) read_back[0] = acq_reg_read_data;
      if (index == 6) read_back[1] = acq_reg_read_data;
      if (index > 0) check(acq_reg_done && !acq_reg_error, $sformatf("request %0d answered", index - 1));
    end
    check(read_back[0] == new_words[31:0], $sformatf("JOB0 read during the copy %h", read_back[0]));
    check(read_back[1] == new_words[191:160], $sformatf("JOB5 read during the copy %h", read_back[1]));
    wait_record(records_before + 1);
    check(record[27:24] == 0 && record[23:16] == 8'h21, $sformatf("posted job: status %0d tag %h", record[27:24],
                                                                 record[23:16]));
    reg_write(8'h18, 0);
    wait_record(records_before + 2);
    check(record[27:24] == 4 && record[23:16] == 8'h22, $sformatf("staged job: status %0d tag %h", record[27:24],
                                                                 record[23:16]));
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
      profile_bus[PBUS_BITS+:216] = profile_bits(other);
    end
    profile_bus[2*PBUS_BITS+:216] = profile_bits(l2c_profile);
    profile_bus[3*PBUS_BITS+:216] = profile_bits(l5_profile);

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
      "cm", "l5": begin
        // A strong and a weaker signal, each off the bin centre
        for (int trial = 0; trial < 2; trial++) begin
          automatic int lag = $urandom_range(2, 2040);
          automatic int bin = $urandom_range(0, 4);
          run_aided(test == "cm" ? 1 : 2, lag, bin, trial == 0 ? 11.0 : -17.0, trial == 0 ? 1.0 : 0.7, 2.5);
        end
      end
      "rejects": test_rejects();
      "stage": test_stage();
      "reset": test_reset();
      default: $fatal(1, "unknown test %s", test);
    endcase

    repeat (20) @(posedge clk);
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d of %0d checks failed)", errors, checks);
    $finish;
  end

endmodule
