module ml_multipath_tb;
  import ml_model_pkg::*;
  import ml_multipath_pkg::*;

  localparam int Band = ML_BAND_L1;
  localparam int Loops = 2;
  localparam int FirstBlock = 1000;
  localparam int UpdateLead = 8;  // blocks from the dump epoch to the effective block
  localparam int DumpGapMax = 41;  // blocks between dumps at 1 ms
  localparam int DrainLimit = 64;
  localparam real RequiredRatio = 1.25 / 10.0;
  localparam real LockLimit = 0.5;  // chips

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ENGINE PORT
  logic [ML_PROFILES*PBUS_BITS-1:0] profile_bus;
  logic eng_slot_start;
  logic [ML_CHANNEL_BITS-1:0] eng_channel;
  logic [31:0] eng_block;
  logic [ML_GENERATION_BITS-1:0] eng_generation;
  logic eng_activate;
  logic eng_pending;
  logic eng_replaced;
  logic eng_overrun;
  logic eng_load_valid;
  logic [ML_CTX_INDEX_BITS-1:0] eng_load_index;
  logic [ML_CTX_WORD_BITS-1:0] eng_load_data;
  logic eng_sample_valid;
  logic [ML_SAMPLE_BITS-1:0] eng_sample_data;
  logic [ML_BLOCK_SAMPLE_BITS-1:0] eng_sample_index;
  logic eng_sample_last;
  logic eng_drained;
  logic eng_store_request;
  logic [ML_CTX_INDEX_BITS-1:0] eng_store_index;
  logic [ML_CTX_WORD_BITS-1:0] eng_store_data;
  logic eng_promoted;
  logic dump_valid;
  logic [1:0] dump_beat;
  logic [ML_BEAT_BITS-1:0] dump_data;
  logic capture_valid;

  // Only the capture pulse is checked, because the latch stays disarmed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic dump_raw_log;
  logic [ML_CHANNEL_BITS-1:0] capture_channel;
  logic [ML_GENERATION_BITS-1:0] capture_generation;
  logic [CAPTURE_BITS-1:0] capture_data;
  /* verilator lint_on UNUSEDSIGNAL */

  ml_corr #(
      .BAND(Band)
  ) u_corr (
      .clk                (clk),
      .rst_n              (rst_n),
      .profile_bus        (profile_bus),
      .eng_slot_start     (eng_slot_start),
      .eng_channel        (eng_channel),
      .eng_block          (eng_block),
      .eng_generation     (eng_generation),
      .eng_activate       (eng_activate),
      .eng_pending        (eng_pending),
      .eng_replaced       (eng_replaced),
      .eng_overrun        (eng_overrun),
      .eng_load_valid     (eng_load_valid),
      .eng_load_index     (eng_load_index),
      .eng_load_data      (eng_load_data),
      .eng_sample_valid   (eng_sample_valid),
      .eng_sample_data    (eng_sample_data),
      .eng_sample_index   (eng_sample_index),
      .eng_sample_last    (eng_sample_last),
      .eng_drained        (eng_drained),
      .eng_store_request  (eng_store_request),
      .eng_store_index    (eng_store_index),
      .eng_store_data     (eng_store_data),
      .eng_promoted       (eng_promoted),
      .dump_valid         (dump_valid),
      .dump_beat          (dump_beat),
      .dump_data          (dump_data),
      .dump_raw_log       (dump_raw_log),
      .latch_armed        (1'b0),
      .latch_block        (32'd0),
      .latch_position     (9'd0),
      .capture_valid      (capture_valid),
      .capture_channel    (capture_channel),
      .capture_generation (capture_generation),
      .capture_data       (capture_data),
      .table_reg_request  (1'b0),
      .ureg_write         (1'b0),
      .ureg_address       ('0),
      .ureg_write_data    ('0),
      .table_reg_done     (),
      .table_reg_error    (),
      .table_reg_read_data(),
      .table_busy         (1'b0)
  );

  // MONITORS
  // Store data is taken in the cycle after its request. Dumps are assembled
  // from their beats.
  int unsigned promoted_pulses;
  int unsigned beat_errors;
  int unsigned capture_pulses;
  logic store_pending_q;
  logic [ML_CTX_INDEX_BITS-1:0] store_index_q;
  logic [ML_CTX_WORD_BITS-1:0] stored_word[ML_CTX_WORDS];
  logic [ML_RECORD_BITS-1:0] dump_assembly;
  logic [ML_RECORD_BITS-1:0] dump_queue[$];
  int next_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      promoted_pulses <= 0;
      beat_errors <= 0;
      capture_pulses <= 0;
      store_pending_q <= 1'b0;
      next_beat <= 0;
    end else begin
      if (eng_promoted) promoted_pulses <= promoted_pulses + 1;
      if (capture_valid) capture_pulses <= capture_pulses + 1;
      store_pending_q <= eng_store_request;
      store_index_q   <= eng_store_index;
      if (store_pending_q) stored_word[store_index_q] <= eng_store_data;
      if (dump_valid) begin
        if (int'(dump_beat) != next_beat) beat_errors <= beat_errors + 1;
        dump_assembly[ML_BEAT_BITS*dump_beat+:ML_BEAT_BITS] <= dump_data;
        if (dump_beat == 2'(ML_RECORD_BEATS - 1)) begin
          dump_queue.push_back({dump_data, dump_assembly[ML_RECORD_BITS-ML_BEAT_BITS-1:0]});
          next_beat <= 0;
        end else begin
          next_beat <= int'(dump_beat) + 1;
        end
      end
    end
  end

  // BENCH STATE
  // The bench holds each channel's context as the scheduler's SRAM would.
  ml_multipath_signal signal;
  ml_multipath_loop loops[Loops];
  ml_ctx contexts[Loops];
  bit activate_due[Loops];
  bit pending[Loops];
  bit measuring;
  int errors;
  int sweep_dumps[Loops];

  function void error(string message);
    errors++;
    if (errors <= 20) $display("ERROR: %s", message);
  endfunction

  task automatic reset_port();
    eng_slot_start <= 1'b0;
    eng_channel <= '0;
    eng_block <= '0;
    eng_generation <= '0;
    eng_activate <= 1'b0;
    eng_pending <= 1'b0;
    eng_replaced <= 1'b0;
    eng_overrun <= 1'b0;
    eng_load_valid <= 1'b0;
    eng_load_index <= '0;
    eng_load_data <= '0;
    eng_sample_valid <= 1'b0;
    eng_sample_data <= '0;
    eng_sample_index <= '0;
    eng_sample_last <= 1'b0;
    eng_store_request <= 1'b0;
    eng_store_index <= '0;
  endtask

  // ONE SLOT
  // Slot start, words 0 to 9, the block, drain, then words 3 to 9 back.
  task automatic run_slot(int c, int block, bit [7:0] samples[ML_BLOCK_SAMPLES]);
    ml_ctx ctx = contexts[c];
    int unsigned pulses_before = promoted_pulses;
    int wait_cycles = 0;

    eng_slot_start <= 1'b1;
    eng_channel <= ML_CHANNEL_BITS'(c);
    eng_block <= 32'(block);
    eng_generation <= ML_GENERATION_BITS'(c + 1);
    eng_activate <= activate_due[c];
    eng_pending <= pending[c];
    eng_replaced <= 1'b0;
    eng_overrun <= 1'b0;
    @(posedge clk);
    eng_slot_start <= 1'b0;

    for (int w = 0; w < ML_CTX_WORDS; w++) begin
      eng_load_valid <= 1'b1;
      eng_load_index <= ML_CTX_INDEX_BITS'(w);
      eng_load_data  <= ctx.pack(w);
      @(posedge clk);
    end
    eng_load_valid <= 1'b0;

    for (int n = 0; n < ML_BLOCK_SAMPLES; n++) begin
      eng_sample_valid <= 1'b1;
      eng_sample_data  <= samples[n];
      eng_sample_index <= ML_BLOCK_SAMPLE_BITS'(n);
      eng_sample_last  <= (n == ML_BLOCK_SAMPLES - 1);
      @(posedge clk);
    end
    eng_sample_valid <= 1'b0;
    eng_sample_last  <= 1'b0;

    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!eng_drained && wait_cycles < DrainLimit);
    if (!eng_drained) error($sformatf("channel %0d block %0d: eng_drained not seen", c, block));

    // Word 9 is read off the port in its data cycle.
    for (int w = CTX_FIRST_DYNAMIC; w < ML_CTX_WORDS; w++) begin
      eng_store_request <= 1'b1;
      eng_store_index   <= ML_CTX_INDEX_BITS'(w);
      @(posedge clk);
    end
    eng_store_request <= 1'b0;
    @(negedge clk);
    for (int w = CTX_FIRST_DYNAMIC; w < ML_CTX_WORDS - 1; w++) ctx.unpack(w, stored_word[w]);
    ctx.unpack(ML_CTX_WORDS - 1, eng_store_data);

    if (promoted_pulses != pulses_before) pending[c] = 1'b0;
    activate_due[c] = 1'b0;
    @(posedge clk);
  endtask

  // LOOP UPDATE
  // Every dump of the slot gives one estimate, and the new code rate is
  // written to the pending lanes for the block eight after the epoch, as the
  // loop processor does.
  function automatic void close_loop(int c);
    ml_multipath_loop loop = loops[c];
    ml_ctx ctx = contexts[c];

    while (dump_queue.size() > 0) begin
      bit [ML_RECORD_BITS-1:0] record = dump_queue.pop_front();
      int block = int'(record[DUMP_BLOCK_LSB+:ML_BLOCK_TAG_BITS]);
      int channel = int'(record[REC_CHANNEL_LSB+:ML_CHANNEL_BITS]);
      real estimate;

      if (channel != c) error($sformatf("dump of channel %0d in the slot of %0d", channel, c));
      if (record[DUMP_LATE_BIT] || record[DUMP_REPLACED_BIT] || record[DUMP_OVERRUN_BIT] ||
          record[DUMP_GAP_LSB+:ML_COUNT_SAT_BITS] != 0) begin
        error($sformatf("%s: dump at block %0d has flags or gaps", loop.name, block));
      end
      if (loop.last_dump_block >= 0 && ((block - loop.last_dump_block) & 32'hFFFF) > DumpGapMax)
        error($sformatf("%s: dumps at blocks %0d and %0d", loop.name, loop.last_dump_block, block));
      loop.last_dump_block = block;
      sweep_dumps[c]++;
      if (record[DUMP_STARTED_BIT]) continue;

      estimate = loop.discriminate(record);
      loop.add_estimate(estimate, measuring);
      loop.update(estimate);
      if (pending[c])
        error($sformatf("%s: update at block %0d replaces another", loop.name, block));
      ctx.lane[CTX_LANE_PEND_CARRIER] = signal.carrier_rate;
      ctx.lane[CTX_LANE_PEND_CODE] = loop.code_rate;
      ctx.lane[CTX_LANE_PEND_BLOCK] = 32'((block + UpdateLead) & 32'hFFFF);
      pending[c] = 1'b1;
    end
  endfunction

  // Replica minus direct path in chips, from the stored code phase, which is
  // the phase before the first sample of the next block.
  function automatic real code_error(int c);
    ml_ctx ctx = contexts[c];
    real replica = real'(ctx.chip_count % ml_multipath_signal::CodeChips) +
        real'(ctx.code_fraction) / 4294967296.0;
    real difference = replica - signal.phase_chips();
    while (difference > 511.5) difference -= 1023.0;
    while (difference < -511.5) difference += 1023.0;
    return difference;
  endfunction

  task automatic run_blocks(inout int block, input int blocks);
    bit [7:0] samples[ML_BLOCK_SAMPLES];
    for (int b = 0; b < blocks; b++) begin
      signal.fill(samples);
      for (int c = 0; c < Loops; c++) begin
        run_slot(c, block, samples);
        close_loop(c);
        loops[c].add_error(code_error(c), measuring);
      end
      block++;
    end
  endtask

  // SWEEP DELAYS
  // Hundredths of a chip. The full sweep steps 0.05 chip, and 0.01 chip near
  // zero and one chip, where the gated error changes fastest.
  function automatic void sweep_delays(string sweep, ref int delays[$]);
    delays.delete();
    if (sweep == "full") begin
      for (int h = 0; h <= 150; h++)
      if (h % 5 == 0 || h <= 12 || (h >= 97 && h <= 108)) delays.push_back(h);
    end else begin
      delays = '{5, 25, 75};
    end
  endfunction

  task automatic run_test();
    int unsigned seed = 1;
    string sweep = "short";
    string gated_kind = "centre";
    real doppler = 0.0;
    real carrier_hz = 1234.0;
    real bandwidth = 20.0;
    real noise = 1.5;
    real reflection = 0.5;
    int filter = 1;
    real settle_ms = 50.0;
    real average_ms = 40.0;
    int dither_shift = 4;
    int gate_half = 13;
    int settle_blocks;
    int average_blocks;
    int block = FirstBlock;
    int delays[$];
    int single_delay;
    real wide_peak = 0.0;
    real gated_peak = 0.0;
    real wide_peak_delay = 0.0;
    real gated_peak_delay = 0.0;
    string wide_peak_phase = "in phase";
    string gated_peak_phase = "in phase";
    real doppler_used;
    real limit;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("sweep=%s", sweep));
    void'($value$plusargs("gated=%s", gated_kind));
    void'($value$plusargs("doppler=%f", doppler));
    void'($value$plusargs("carrier=%f", carrier_hz));
    void'($value$plusargs("bandwidth=%f", bandwidth));
    void'($value$plusargs("noise=%f", noise));
    void'($value$plusargs("reflection=%f", reflection));
    void'($value$plusargs("filter=%d", filter));
    void'($value$plusargs("settle_ms=%f", settle_ms));
    void'($value$plusargs("average_ms=%f", average_ms));
    void'($value$plusargs("dither=%d", dither_shift));
    void'($value$plusargs("gate=%d", gate_half));
    void'($urandom(seed));
    if (gated_kind != "centre" && gated_kind != "flanks")
      $fatal(1, "unknown gated kind %s", gated_kind);
    settle_blocks  = $rtoi(settle_ms * 20460.0 / ML_BLOCK_SAMPLES + 0.999);
    average_blocks = $rtoi(average_ms * 20460.0 / ML_BLOCK_SAMPLES + 0.999);
    sweep_delays(sweep, delays);
    if ($value$plusargs("delay=%d", single_delay)) delays = '{single_delay};

    // Signal and channels
    signal = new(ML_LFSR_BITS'(10'h3FF), ML_LFSR_BITS'(10'h155));
    signal.sigma = noise;
    signal.reflection_amplitude = reflection;
    signal.filter = filter != 0;
    doppler_used = signal.set_doppler(doppler);
    signal.set_carrier(carrier_hz);
    loops[0] = new("wide", ml_multipath_loop::KindWide, bandwidth);
    loops[1] = new(
        $sformatf(
            "gated %s", gated_kind
        ),
        gated_kind == "flanks" ? ml_multipath_loop::KindFlanks : ml_multipath_loop::KindGated,
        bandwidth
    );
    for (int c = 0; c < Loops; c++) begin
      bit [31:0] args[3];
      ml_ctx ctx = new();
      ctx.set_cfg(ml_test_profiles::ProfileCa, 1, dither_shift, gate_half, 1'b0);
      ml_multipath_loop::configure(ctx, gate_half);
      ctx.lane[CTX_LANE_INIT0] = 32'h3FF;
      ctx.lane[CTX_LANE_INIT1] = 32'h155;
      loops[c].set_aid(signal.engine_rate());
      ctx.lane[CTX_LANE_PEND_CARRIER] = signal.carrier_rate;
      ctx.lane[CTX_LANE_PEND_CODE] = loops[c].code_rate;
      ctx.lane[CTX_LANE_PEND_BLOCK] = '0;

      // INIT leaves chip 2 on the prompt, so a chip count of 2 makes the
      // count equal the code phase within the period.
      args = '{32'd0, 32'h0F00_0000, 32'd2};
      ml_cgen_model::init(ctx, ml_test_profiles::ca(), Band, c, args);
      contexts[c] = ctx;
      activate_due[c] = 1'b1;
      pending[c] = 1'b0;
    end
    signal.align(2, 32'h0F00_0000);

    $display(
        "multipath: sweep %s, reflection %.2f, code Doppler %.4f chip/s, carrier %.1f Hz, noise %.2f, filter %0d",
        sweep, reflection, doppler_used, carrier_hz, noise, filter);
    $display(
        "multipath: dither shift %0d, gate half width %0d/256 chip, Bn %.1f Hz, %0d+%0d blocks a point",
        dither_shift, gate_half, bandwidth, settle_blocks, average_blocks);

    rst_n = 1'b0;
    reset_port();
    profile_bus = ml_test_profiles::bus();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // SWEEP
    for (int antiphase = 0; antiphase < 2; antiphase++) begin
      foreach (delays[i]) begin
        real delay = real'(delays[i]) / 100.0;
        real wide_mean;
        real gated_mean;

        signal.set_reflection(delay, antiphase[0]);
        measuring = 1'b0;
        run_blocks(block, settle_blocks);
        foreach (loops[c]) begin
          loops[c].clear();
          sweep_dumps[c] = 0;
        end
        measuring = 1'b1;
        run_blocks(block, average_blocks);
        measuring = 1'b0;

        foreach (loops[c]) begin
          if (sweep_dumps[c] < $rtoi(average_ms) - 1)
            error($sformatf("%s: %0d dumps at delay %.2f", loops[c].name, sweep_dumps[c], delay));
        end
        wide_mean  = loops[0].mean_error();
        gated_mean = loops[1].mean_error();
        $display("curve %s %.2f wide %.5f gated %.5f (spread %.5f %.5f, discriminators %.5f %.5f)",
                 antiphase != 0 ? "out" : "in ", delay, wide_mean, gated_mean,
                 loops[0].error_max - loops[0].error_min, loops[1].error_max - loops[1].error_min,
                 loops[0].mean_estimate(), loops[1].mean_estimate());
        if ((wide_mean < 0.0 ? -wide_mean : wide_mean) > wide_peak) begin
          wide_peak = wide_mean < 0.0 ? -wide_mean : wide_mean;
          wide_peak_delay = delay;
          wide_peak_phase = antiphase != 0 ? "antiphase" : "in phase";
        end
        if ((gated_mean < 0.0 ? -gated_mean : gated_mean) > gated_peak) begin
          gated_peak = gated_mean < 0.0 ? -gated_mean : gated_mean;
          gated_peak_delay = delay;
          gated_peak_phase = antiphase != 0 ? "antiphase" : "in phase";
        end
      end
    end

    // FIGURE AND CHECKS
    limit = RequiredRatio * wide_peak;
    $display("peak wide %.5f chip at delay %.2f chip, %s", wide_peak, wide_peak_delay,
             wide_peak_phase);
    $display("peak gated %.5f chip at delay %.2f chip, %s", gated_peak, gated_peak_delay,
             gated_peak_phase);
    $display("figure: gated peak %.5f, limit 1.25 x wide / 10 = %.5f, ratio to wide %.4f",
             gated_peak, limit, wide_peak > 0.0 ? gated_peak / wide_peak : 0.0);
    foreach (loops[c]) begin
      if (loops[c].worst_error > LockLimit)
        error($sformatf("%s: code error reached %.3f chip", loops[c].name, loops[c].worst_error));
    end
    if (beat_errors != 0) error("dump beats out of order");
    if (capture_pulses != 0) error("capture pulse with the latch disarmed");
    if (wide_peak == 0.0) error("no wide error measured");
    if (gated_peak > limit)
      error($sformatf("gated peak %.5f chip exceeds %.5f chip", gated_peak, limit));

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  endtask

  initial run_test();
endmodule
