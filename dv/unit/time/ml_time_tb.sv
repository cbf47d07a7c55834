module ml_time_tb;
  import ml_time_tb_pkg::*;

  localparam int CyclesPerSample = 26;
  localparam int PassDelay = 4;  // pass start after the block's last tracking sample
  localparam int SlotCycles = 552;
  localparam int SlotLoadCycles = 14;
  localparam int Bands = 3;
  localparam int Channels = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic time_reg_request = 1'b0;
  logic ureg_write = 1'b0;
  logic [15:0] ureg_address = '0;
  logic [31:0] ureg_write_data = '0;
  logic time_reg_done;
  logic time_reg_error;
  logic [31:0] time_reg_read_data;
  logic event_in = 1'b0;
  logic pps;
  logic track_valid = 1'b0;
  logic [31:0] track_index = '0;
  logic sched_pass_start = 1'b0;
  logic latch_armed;
  logic [31:0] latch_block;
  logic [8:0] latch_position;
  logic [2:0] capture_valid = '0;
  logic [14:0] capture_channel = '0;
  logic [11:0] capture_generation = '0;
  logic [383:0] capture_data = '0;
  logic meas_record_valid;
  logic [1:0] meas_record_beat;
  logic [127:0] meas_record_data;
  logic meas_record_ready = 1'b1;
  logic [1:0] time_irq_event;

  ml_time u_time (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_reg_request  (time_reg_request),
      .ureg_write        (ureg_write),
      .ureg_address      (ureg_address),
      .ureg_write_data   (ureg_write_data),
      .time_reg_done     (time_reg_done),
      .time_reg_error    (time_reg_error),
      .time_reg_read_data(time_reg_read_data),
      .event_in          (event_in),
      .pps               (pps),
      .track_valid       (track_valid),
      .track_index       (track_index),
      .sched_pass_start  (sched_pass_start),
      .latch_armed       (latch_armed),
      .latch_block       (latch_block),
      .latch_position    (latch_position),
      .capture_valid     (capture_valid),
      .capture_channel   (capture_channel),
      .capture_generation(capture_generation),
      .capture_data      (capture_data),
      .meas_record_valid (meas_record_valid),
      .meas_record_beat  (meas_record_beat),
      .meas_record_data  (meas_record_data),
      .meas_record_ready (meas_record_ready),
      .time_irq_event    (time_irq_event)
  );

  // SCOREBOARD
  ml_time_model model = new();
  int unsigned seed = 1;
  int errors;
  int cycles_checked;
  int reads_checked;
  int writes_checked;
  int slverrs_checked;
  int pps_edges;
  int meas_records_checked;
  int event_records_checked;
  int full_latches;
  int empty_entries;
  int valid_entries;
  int frame_sets_applied;
  int frame_wraps;

  function automatic void error(string message);
    errors++;
    if (errors <= 30) $display("ERROR: seed %0d cycle %0d: %s", seed, cycles_checked, message);
  endfunction

  // STIMULUS STATE, DRIVEN AT THE FALLING EDGE
  bit timing_running;
  int sample_phase;
  bit [31:0] next_index;
  int pass_countdown;
  int skip_percent;  // passes dropped as overruns
  int ready_low_percent;
  int ready_hold;
  bit ready_forced_low;
  bit request_pending;
  bit expect_done;
  bit expect_write;
  bit expect_error;
  bit [31:0] expect_data;
  bit engines_on;
  int active_percent = 70;

  // Emulated engines: per band, the cycle and content of each capture of the pass
  typedef struct {
    int slot_at;
    int capture_at;
    int channel;
    bit [3:0] generation;
    bit [127:0] data;
  } capture_plan_t;
  capture_plan_t plans[Bands][$];
  int pass_cycle;
  bit pass_running;
  bit [22:0] pass_block;

  // The first slot starts in the cycle after the pass start, and the active
  // channels follow every SlotCycles. The latch inputs are sampled there.
  function automatic void plan_pass();
    for (int b = 0; b < Bands; b++) begin
      int slot = 0;
      plans[b].delete();
      for (int c = 0; c < Channels; c++) begin
        if ($urandom_range(99) < active_percent) begin
          capture_plan_t plan;
          plan.slot_at = slot * SlotCycles;
          plan.capture_at = -1;
          plan.channel = c;
          plan.generation = 4'($urandom);
          plan.data = {$urandom, $urandom, $urandom, $urandom};
          plans[b].push_back(plan);
          slot++;
        end
      end
    end
  endfunction

  // One record at a time, beats in order
  bit [511:0] record_shift;
  int record_next_beat;
  bit record_open;
  bit ready_before;  // ready high and no beat 3 in the cycle before

  // CYCLE CHECK
  always @(posedge clk) begin
    if (rst_n) begin
      automatic ml_time_inputs in = new();
      automatic bit event_sent = 1'b0;
      automatic bit latch_sent = 1'b0;
      automatic bit model_error;
      automatic bit [31:0] model_data;
      cycles_checked++;

      // Outputs of this cycle
      if (pps !== model.pps) error($sformatf("pps %b, model %b", pps, model.pps));
      if (pps && !model.pps) error("pps high early");
      if (latch_armed !== model.latch_armed()) error($sformatf("latch_armed %b", latch_armed));
      if (latch_block !== {9'd0, model.latch_block}) error("latch_block");
      if (latch_position !== model.latch_position) error("latch_position");
      if (time_irq_event !== model.irq)
        error($sformatf("time_irq_event %b, model %b", time_irq_event, model.irq));
      if (time_reg_done !== expect_done) error($sformatf("time_reg_done %b", time_reg_done));
      if (expect_done && time_reg_error !== expect_error)
        error($sformatf("error %b, model %b at %h", time_reg_error, expect_error, ureg_address));
      if (expect_done && time_reg_read_data !== expect_data)
        error($sformatf("read %h, model %h", time_reg_read_data, expect_data));
      if (expect_done) begin
        if (expect_error) slverrs_checked++;
        else if (expect_write) writes_checked++;
        else reads_checked++;
      end

      // Response due next cycle
      expect_done  = time_reg_request;
      expect_write = ureg_write;
      if (time_reg_request) begin
        model.access(ureg_write, ureg_address, ureg_write_data, model_error, model_data);
        expect_error = model_error;
        expect_data  = ureg_write || model_error ? 32'd0 : model_data;
      end

      // Records
      if (meas_record_valid) begin
        if (meas_record_beat == 2'd0) begin
          if (record_open) error("beat 0 inside a record");
          if (!ready_before) error("beat 0 without ready in the cycle before, or after a beat 3");
          record_open = 1'b1;
          record_next_beat = 0;
        end
        if (!record_open || int'(meas_record_beat) != record_next_beat)
          error($sformatf("beat %0d out of order", meas_record_beat));
        record_shift[128*meas_record_beat+:128] = meas_record_data;
        record_next_beat++;
        if (meas_record_beat == 2'd3) begin
          record_open = 1'b0;
          check_record(record_shift, event_sent, latch_sent);
        end
      end

      ready_before = meas_record_ready && !(meas_record_valid && meas_record_beat == 2'd3);

      in.track_valid = track_valid;
      in.track_index = track_index;
      in.pass_start = sched_pass_start;
      in.event_in = event_in;
      in.request = time_reg_request;
      in.write = ureg_write;
      in.address = ureg_address;
      in.write_data = ureg_write_data;
      for (int b = 0; b < Bands; b++) begin
        if (capture_valid[b]) begin
          automatic ml_time_capture capture = new();
          capture.band = b;
          capture.channel = int'(capture_channel[5*b+:5]);
          capture.generation = capture_generation[4*b+:4];
          capture.data = capture_data[128*b+:128];
          in.captures.push_back(capture);
        end
      end
      in.event_record_sent  = event_sent;
      in.latch_records_sent = latch_sent;
      if (pps && !model.pps) error("pps");
      if (track_valid && model.frame == 30_689_999 && model.started) frame_wraps++;
      if (track_valid && model.frame_armed && track_index == model.frame_set_sample)
        frame_sets_applied++;
      if (pps && !pps_was) pps_edges++;
      pps_was = pps;
      model.cycle(in);
    end else begin
      record_open = 1'b0;
      ready_before = 1'b0;
      expect_done = 1'b0;
      pps_was = 1'b0;
    end
  end

  bit pps_was;

  // MEETINGS
  // Events in the cycle of beat 3 of the slot's record and in the cycle after
  // it, and register requests one cycle before, in and one cycle after the
  // cycle in which record 23 of a latch leaves its beat 3
  int event_at_send;
  int event_after_send;
  int request_before_done;
  int request_at_done;
  int request_after_done;
  bit event_sent_before;
  bit latch_done_before;

  wire last_beat_formed = u_time.u_record.step_go && u_time.u_record.record_step == 3'd7 &&
      u_time.u_record.record_number == 5'd23;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_time.event_detect && u_time.event_sent) event_at_send++;
      if (u_time.event_detect && event_sent_before) event_after_send++;
      if (time_reg_request && last_beat_formed) request_before_done++;
      if (time_reg_request && u_time.latch_done) request_at_done++;
      if (time_reg_request && latch_done_before) request_after_done++;
      event_sent_before = u_time.event_sent;
      latch_done_before = u_time.latch_done;
    end else begin
      event_sent_before = 1'b0;
      latch_done_before = 1'b0;
    end
  end

  function automatic void check_record(bit [511:0] record, output bit event_sent,
                                       output bit latch_sent);
    event_sent = 1'b0;
    latch_sent = 1'b0;
    if (record[3:0] == 4'd5) begin
      event_sent = 1'b1;
      if (model.event_records.size() == 0) begin
        error($sformatf("unexpected event record %h", record[127:0]));
      end else begin
        bit [511:0] expected = model.event_records.pop_front();
        if (record !== expected)
          error($sformatf("event record %h, expected %h", record[127:0], expected[127:0]));
        event_records_checked++;
      end
    end else if (record[3:0] == 4'd4) begin
      latch_sent = record[61:57] == 5'd23;
      if (model.meas_records.size() == 0) begin
        error("unexpected measurement record");
      end else begin
        bit [511:0] expected = model.meas_records.pop_front();
        if (record !== expected) begin
          error($sformatf("measurement record %0d differs", expected[61:57]));
          for (int beat = 0; beat < 4; beat++)
          $display(
              "  beat %0d %h, expected %h", beat, record[128*beat+:128], expected[128*beat+:128]
          );
        end
        for (int k = 0; k < 3; k++) begin
          if (expected[64+144*k+11]) valid_entries++;
          else empty_entries++;
        end
        meas_records_checked++;
      end
    end else begin
      error($sformatf("record of type %0d", record[3:0]));
    end
  endfunction

  // TIMING AND ENGINES
  always @(negedge clk) begin
    track_valid <= 1'b0;
    sched_pass_start <= 1'b0;
    capture_valid <= '0;
    if (!rst_n) begin
      sample_phase   = 0;
      pass_countdown = 0;
      pass_running   = 1'b0;
    end else if (timing_running) begin
      if (sample_phase == 0) begin
        track_valid <= 1'b1;
        track_index <= next_index;
        if (next_index[8:0] == 9'd511) pass_countdown = PassDelay;
        next_index++;
      end
      sample_phase = sample_phase == CyclesPerSample - 1 ? 0 : sample_phase + 1;

      if (pass_countdown > 0 && --pass_countdown == 0) begin
        if ($urandom_range(99) >= skip_percent) begin
          sched_pass_start <= 1'b1;
          pass_running = engines_on;
          pass_cycle   = -1;
          pass_block   = next_index[31:9] - 23'd1;
          plan_pass();
        end
      end

      // Captures follow the engine rule on the latch inputs at each slot start
      if (pass_running) begin
        pass_cycle++;
        for (int b = 0; b < Bands; b++) begin
          foreach (plans[b][i]) begin
            if (plans[b][i].slot_at == pass_cycle)
              plans[b][i].capture_at = latch_armed && latch_block == {9'd0, pass_block} ?
                  pass_cycle + SlotLoadCycles + int'(latch_position) + 2 : -1;
            if (plans[b][i].capture_at == pass_cycle) begin
              capture_valid[b] <= 1'b1;
              capture_channel[5*b+:5] <= 5'(plans[b][i].channel);
              capture_generation[4*b+:4] <= plans[b][i].generation;
              capture_data[128*b+:128] <= plans[b][i].data;
            end
          end
        end
        if (pass_cycle > SlotCycles * Channels) pass_running = 1'b0;
      end

      // Ring readiness
      if (ready_forced_low) begin
        meas_record_ready <= 1'b0;
      end else if (ready_hold > 0) begin
        ready_hold--;
      end else begin
        meas_record_ready <= $urandom_range(99) >= ready_low_percent;
        ready_hold = $urandom_range(99) < 10 ? $urandom_range(40) : 0;
      end
    end
  end

  function automatic bit coin();
    return $urandom_range(1) != 0;
  endfunction

  // REGISTER ACCESS
  task automatic access (bit write, bit [7:0] offset, bit [31:0] data = 0);
    @(negedge clk);
    time_reg_request <= 1'b1;
    ureg_write <= write;
    ureg_address <= {8'h09, offset};
    ureg_write_data <= data;
    @(negedge clk);
    time_reg_request <= 1'b0;
    ureg_write <= 1'b0;
    ureg_write_data <= '0;
    repeat ($urandom_range(3)) @(negedge clk);
  endtask

  task automatic write_reg(bit [7:0] offset, bit [31:0] data);
    access (1'b1, offset, data);
  endtask

  task automatic read_reg(bit [7:0] offset);
    access (1'b0, offset);
  endtask

  task automatic read_all();
    bit [7:0] offsets[19] = '{
        8'h00,
        8'h04,
        8'h08,
        8'h0C,
        8'h10,
        8'h14,
        8'h20,
        8'h24,
        8'h28,
        8'h2C,
        8'h30,
        8'h40,
        8'h44,
        8'h48,
        8'h4C,
        8'h60,
        8'h64,
        8'h68,
        8'h6C
    };
    foreach (offsets[i]) read_reg(offsets[i]);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_samples(int count);
    wait_cycles(count * CyclesPerSample);
  endtask

  task automatic start_timing(bit [31:0] first_index);
    next_index = first_index;
    sample_phase = 0;
    timing_running = 1'b1;
  endtask

  task automatic do_reset(int cycles_held);
    @(negedge clk);
    rst_n <= 1'b0;
    timing_running = 1'b0;
    repeat (cycles_held) @(negedge clk);
    model.reset();
    rst_n <= 1'b1;
  endtask

  // TESTS
  task automatic test_basic();
    int unsigned target;
    start_timing(32'hFFFF_F000 + $urandom_range(2000));
    read_all();

    // Undefined addresses and illegal values
    for (int i = 0; i < 40; i++) begin
      bit [7:0] offset = 8'($urandom) & 8'hFC;
      access (coin(), offset, $urandom);
    end
    write_reg(8'h14, 30_690_000);
    write_reg(8'h14, 32'hFFFF_FFFF);
    write_reg(8'h28, 26);
    write_reg(8'h2C, {1'b0, 5'd26, 26'd100});
    write_reg(8'h2C, {1'b0, 5'd3, 26'd1});
    write_reg(8'h60, 32'h0080_0000);
    write_reg(8'h68, 32'd3);
    access (1'b0, 8'h00);

    // Frame set on time, across the index wrap
    for (int round = 0; round < 6; round++) begin
      target = model.time_sample + 32'($urandom_range(3, 60));
      write_reg(8'h10, target);
      write_reg(8'h14, round < 3 ? 30_689_999 - $urandom_range(4) : $urandom_range(30_689_999));
      read_reg(8'h0C);
      wait_samples($urandom_range(40, 80));
      read_all();
    end

    // Frame sets already past, or changed while armed
    for (int round = 0; round < 4; round++) begin
      write_reg(8'h10, model.time_sample - 32'($urandom_range(1, 1000)));
      write_reg(8'h14, $urandom_range(30_689_999));
      wait_samples(3);
      read_reg(8'h0C);
      write_reg(8'h10, model.time_sample + 32'($urandom_range(1, 20)));
      write_reg(8'h14, $urandom_range(30_689_999));
      write_reg(8'h10, model.time_sample + 32'($urandom_range(2, 20)));
      wait_samples(25);
      read_reg(8'h0C);
      read_reg(8'h08);
    end

    // Time reads in every cycle phase
    for (int i = 0; i < 200; i++) begin
      access (1'b0, coin() ? 8'h00 : (coin() ? 8'h04 : 8'h08));
      wait_cycles($urandom_range(30));
    end
    if (frame_sets_applied < 6 || frame_wraps < 3 || model.frame_sets_missed < 4)
      error($sformatf(
            "%0d frame sets applied, %0d missed, %0d frame wraps",
            frame_sets_applied,
            model.frame_sets_missed,
            frame_wraps
            ));
  endtask

  task automatic test_pps();
    start_timing($urandom);
    wait_samples(3);
    for (int round = 0; round < 30; round++) begin
      int period_samples = $urandom_range(2, 30);
      int period_cycles = $urandom_range(25);
      int width = $urandom_range(3) == 0 ? 0 : $urandom_range(1, period_samples * 26 + 40);
      write_reg(8'h20, 0);
      write_reg(8'h2C, {1'b0, 5'(period_cycles), 26'(period_samples)});
      write_reg(8'h30, width);
      write_reg(8'h28, $urandom_range(25));
      if (round % 7 == 3) write_reg(8'h24, model.time_sample - 32'($urandom_range(1, 5)));
      else write_reg(8'h24, model.time_sample + 32'($urandom_range(2, 10)));
      write_reg(8'h20, 1);
      for (int i = 0; i < 8; i++) begin
        wait_samples($urandom_range(1, period_samples));
        read_reg(coin() ? 8'h0C : 8'h20);
        if (round % 5 == 1 && i == 3) write_reg(8'h28, $urandom_range(25));
      end
      read_all();
    end
    write_reg(8'h20, 0);
    wait_samples(40);
    if (pps_edges < 60 || model.pps_edges_missed < 3)
      error($sformatf("%0d pps edges, %0d missed", pps_edges, model.pps_edges_missed));
  endtask

  task automatic toggle_events(int count, int spacing_max);
    for (int i = 0; i < count; i++) begin
      wait_cycles($urandom_range(2, spacing_max));
      event_in <= ~event_in;
    end
  endtask

  task automatic test_event();
    start_timing($urandom_range(100000));
    ready_low_percent = 30;
    wait_samples(2);
    toggle_events(6, 30);  // not enabled yet
    write_reg(8'h40, 32'd1);
    fork
      toggle_events(300, 60);
      begin
        for (int i = 0; i < 60; i++) begin
          read_reg(coin() ? 8'h44 : (coin() ? 8'h48 : 8'h4C));
          wait_cycles($urandom_range(100));
        end
      end
    join
    write_reg(8'h40, 32'd3);
    toggle_events(200, 12);
    ready_forced_low = 1'b1;
    toggle_events(40, 40);
    read_all();
    ready_forced_low = 1'b0;
    write_reg(8'h40, 32'd1);
    toggle_events(100, 200);
    wait_cycles(400);
    read_all();
    if (event_records_checked < 100 || model.event_drops == 0)
      error($sformatf("%0d event records, %0d drops", event_records_checked, model.event_drops));
  endtask

  // One latch: block relative to the pass in progress, position and activity
  task automatic run_latch(int ahead, int position, int active);
    bit [31:0] block = 32'(model.time_sample[31:9]) + 32'(ahead);
    active_percent = active;
    write_reg(8'h60, block & 32'h7F_FFFF);
    write_reg(8'h64, position);
    write_reg(8'h68, 32'd1);
    read_reg(8'h6C);
    write_reg(8'h68, 32'd1);  // arm again, refused
    write_reg(8'h60, 0);  // refused while armed
    while (model.latch_state != 0) begin
      wait_cycles($urandom_range(200, 2000));
      read_reg(coin() ? 8'h6C : 8'h44);
    end
    read_all();
  endtask

  task automatic test_latch();
    start_timing($urandom_range(1000) * 512);
    engines_on = 1'b1;
    write_reg(8'h40, 32'd1);
    wait_samples(600);
    fork
      toggle_events(60, 3000);
    join_none
    run_latch(2, 511, 100);
    full_latches++;
    run_latch(2, 0, 60);
    run_latch(3, $urandom_range(511), 30);
    run_latch(1, 511, 0);
    run_latch(0, 100, 70);  // block being filled
    run_latch(-1, 100, 70);  // block of the pass in progress, missed
    run_latch(-5, 7, 70);  // past, missed
    run_latch(2, $urandom_range(511), 90);
    skip_percent = 100;  // the latch block is dropped, missed at the next pass
    fork
      run_latch(2, 3, 70);
      begin
        wait_samples(2000);
        skip_percent = 0;
      end
    join

    // Cancel of an armed latch, and a cancel in capture that is ignored
    write_reg(8'h60, 32'(model.time_sample[31:9]) + 32'd3);
    write_reg(8'h68, 32'd1);
    wait_samples(10);
    write_reg(8'h68, 32'd2);
    read_reg(8'h6C);
    write_reg(8'h60, 32'(model.time_sample[31:9]) + 32'd2);
    write_reg(8'h68, 32'd1);
    while (model.latch_state != 2) wait_cycles(50);
    write_reg(8'h68, 32'd2);
    while (model.latch_state != 0) wait_cycles(200);
    for (int i = 0; i < 4; i++) run_latch($urandom_range(1, 3), $urandom_range(511), 80);
    wait_cycles(2000);
    if (model.latches_written < 10 || model.latches_missed < 3 || full_latches == 0)
      error($sformatf("%0d latches written, %0d missed", model.latches_written, model.latches_missed
            ));
  endtask

  // A request driven at this falling edge is seen in the current cycle.
  task automatic request_now(bit write, bit [7:0] offset, bit [31:0] data = 0);
    time_reg_request <= 1'b1;
    ureg_write <= write;
    ureg_address <= {8'h09, offset};
    ureg_write_data <= data;
    @(negedge clk);
    time_reg_request <= 1'b0;
    ureg_write <= 1'b0;
    ureg_write_data <= '0;
  endtask

  task automatic wait_latch_end(bit formed);
    int waited = 0;
    while (!(formed ? last_beat_formed : u_time.latch_done)) begin
      @(negedge clk);
      if (++waited > 200_000) begin
        error("latch never wrote its last record");
        return;
      end
    end
  endtask

  // Two events whose detections are 4 to 11 cycles apart, so the second falls
  // in the cycle of beat 3 of the first one's record or in the cycle after it.
  // Then register requests around the end of five latches.
  task automatic test_meet();
    start_timing($urandom_range(1000) * 512);
    ready_low_percent = 0;
    write_reg(8'h40, 32'd1);
    wait_samples(2);
    for (int round = 0; round < 48; round++) begin
      event_in <= 1'b1;
      wait_cycles(2);
      event_in <= 1'b0;
      wait_cycles(2 + round % 8);
      event_in <= 1'b1;
      wait_cycles(2);
      event_in <= 1'b0;
      wait_cycles($urandom_range(20, 40));
      if (round % 8 == 7) read_reg(8'h44);
    end
    read_all();

    for (int round = 0; round < 5; round++) begin
      write_reg(8'h60, 32'(model.time_sample[31:9]) + 32'd2);
      write_reg(8'h64, $urandom_range(511));
      write_reg(8'h68, 32'd1);
      case (round)
        0: begin
          wait_latch_end(1'b0);
          request_now(1'b1, 8'h68, 32'd1);
        end
        1: begin
          wait_latch_end(1'b0);
          request_now(1'b0, 8'h6C);
        end
        2: begin
          wait_latch_end(1'b1);
          request_now(1'b1, 8'h60, 32'(model.time_sample[31:9]));
        end
        3: begin
          wait_latch_end(1'b0);
          @(negedge clk);
          request_now(1'b1, 8'h64, $urandom_range(511));
        end
        default: begin
          wait_latch_end(1'b0);
          @(negedge clk);
          request_now(1'b1, 8'h68, 32'd1);
          wait_cycles(4);
          read_reg(8'h6C);
          while (model.latch_state != 0) wait_cycles(500);
        end
      endcase
      wait_cycles(4);
      read_all();
    end
    if (event_at_send == 0 || event_after_send == 0 || request_before_done != 1 ||
        request_at_done != 2 || request_after_done != 2)
      error($sformatf(
            "events %0d at, %0d after beat 3, requests %0d before, %0d at, %0d after the latch end",
            event_at_send, event_after_send, request_before_done, request_at_done,
            request_after_done));
    $display("%0d events at beat 3 of the record, %0d in the cycle after", event_at_send,
             event_after_send);
  endtask

  task automatic test_reset();
    start_timing(0);
    engines_on = 1'b1;
    ready_low_percent = 50;
    write_reg(8'h40, 32'd1);
    wait_samples(520);
    for (int round = 0; round < 4; round++) begin
      write_reg(8'h60, 32'(model.time_sample[31:9]) + 32'd2);
      write_reg(8'h64, $urandom_range(511));
      write_reg(8'h68, 32'd1);
      fork
        toggle_events(20, 300);
      join_none
      if (round % 2 == 0) begin
        while (model.meas_records.size() > 24 - 4 - round || model.latch_state != 3) wait_cycles(1);
      end else begin
        while (model.latch_state != 2) wait_cycles(1);
        wait_cycles($urandom_range(3000));
      end
      do_reset($urandom_range(1, 5));

      // Access in the first cycle after reset
      time_reg_request <= 1'b1;
      ureg_write <= 1'b0;
      ureg_address <= 16'h096C;
      @(negedge clk);
      time_reg_request <= 1'b0;
      start_timing(0);
      wait_samples(520);
      run_latch(2, $urandom_range(511), 70);
    end
    if (model.latches_written < 4) error("latches after reset not written");
  endtask

  initial begin
    automatic string test_name = "basic";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("ready=%d", ready_low_percent));
    void'($urandom(seed));

    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    case (test_name)
      "basic": test_basic();
      "pps":   test_pps();
      "event": test_event();
      "latch": test_latch();
      "reset": test_reset();
      "meet":  test_meet();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    wait_cycles(3000);
    if (model.meas_records.size() != 0 || model.event_records.size() != 0)
      error($sformatf(
            "%0d measurement and %0d event records never came",
            model.meas_records.size(),
            model.event_records.size()
            ));
    $display("%0d cycles, %0d reads, %0d writes, %0d SLVERR, %0d pps edges", cycles_checked,
             reads_checked, writes_checked, slverrs_checked, pps_edges);
    $display("%0d measurement records (%0d valid and %0d empty entries), %0d event records",
             meas_records_checked, valid_entries, empty_entries, event_records_checked);
    $display("%0d frame sets applied, %0d missed, %0d frame wraps, %0d pps edges missed",
             frame_sets_applied, model.frame_sets_missed, frame_wraps, model.pps_edges_missed);
    $display("%0d latches written, %0d missed, %0d events, %0d dropped", model.latches_written,
             model.latches_missed, model.event_count, model.event_drops);
    if (errors == 0 && cycles_checked > 1000) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
