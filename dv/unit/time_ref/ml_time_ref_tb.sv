module ml_time_ref_tb;
  import ml_time_ref_tb_pkg::*;

  `include "ml_sizes.vh"
  `include "ml_regs.vh"

  localparam int CorePeriod = 1880;
  localparam int HalfCore = CorePeriod / 2;
  localparam int TrackCycles = 26;
  localparam int SlotOverheadMax = 28;
  localparam int ErrorPrintLimit = 40;
  localparam int DrainLimit = 40000;
  localparam int EventQuietAfterReset = 4;
  localparam bit [31:0] FrameLast = 32'd30689999;

  // DUT PORTS
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic time_reg_request = 1'b0;
  logic ureg_write = 1'b0;
  logic [ML_AXIL_ADDR_BITS-1:0] ureg_address = '0;
  logic [ML_AXIL_DATA_BITS-1:0] ureg_write_data = '0;
  logic time_reg_done;
  logic time_reg_error;
  logic [ML_AXIL_DATA_BITS-1:0] time_reg_read_data;
  logic event_in = 1'b0;
  logic pps;
  logic track_valid = 1'b0;
  logic [ML_INDEX_BITS-1:0] track_index = '0;
  logic sched_pass_start = 1'b0;
  logic latch_armed;
  logic [ML_INDEX_BITS-1:0] latch_block;
  logic [ML_BLOCK_SAMPLE_BITS-1:0] latch_position;
  logic [ML_BANDS-1:0] capture_valid = '0;
  logic [ML_BANDS*ML_CHANNEL_BITS-1:0] capture_channel = '0;
  logic [ML_BANDS*ML_GENERATION_BITS-1:0] capture_generation = '0;
  logic [ML_BANDS*CAPTURE_BITS-1:0] capture_data = '0;
  logic meas_record_valid;
  logic [ML_RECORD_BEAT_BITS-1:0] meas_record_beat;
  logic [ML_BEAT_BITS-1:0] meas_record_data;
  logic meas_record_ready = 1'b1;
  logic [TIME_IRQ_BITS-1:0] time_irq_event;

  always #(HalfCore) clk = ~clk;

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

  // TEST STATE
  ml_time_ref model = new();
  string test_name;
  int seed = 1;
  int run_cycles = 1500000;
  int ready_low = 20;  // percent of ready runs that are low
  int ready_low_run = 400;  // longest low run in cycles
  int event_gap = 40;  // mean extra cycles between event_in changes, 0 for none
  int reset_interval = 300000;  // mean cycles between core resets, 0 for none
  int access_gap = 40;  // mean cycles between random register accesses
  int drop_percent = 4;  // pass starts dropped as overruns
  int plan_gap = 3000;  // mean cycles between planned races
  bit scramble = 1'b1;
  bit verbose = 1'b0;
  bit random_traffic = 1'b0;
  bit ready_forced = 1'b0;
  bit ready_forced_level = 1'b1;
  int active_mode = -1;  // -1 random, 0 none, 1 all channels
  int errors = 0;
  int checks = 0;
  int cycle = 0;
  bit checking = 1'b0;
  bit reset_flag = 1'b0;
  event driver_done;

  // DRIVER STATE
  bit in_reset = 1'b0;
  int reset_assert_cycle = -1;
  int reset_assert_offset;
  int reset_release_cycle = -1;
  int release_cycle = 0;
  int resets_started = 0;
  bit stream_on = 1'b0;
  bit [31:0] stream_index;
  bit [31:0] stream_start_index = 0;
  int track_next_cycle = 0;
  int stream_samples = 0;
  int pass_due = -1;
  bit [22:0] pass_due_block;
  bit [22:0] pass_block;
  int pass_delay_next = 4;
  bit pass_drop_next = 1'b0;
  bit force_drop = 1'b0;
  int passes = 0;
  int dropped_passes = 0;
  capture_slot_t slots[ML_BANDS][$];
  int capture_due[ML_BANDS][$];
  int capture_channel_queue[ML_BANDS][$];
  register_access_t requests[$];
  bit request_last = 1'b0;
  int late_requests = 0;
  int ready_run = 0;
  bit ready_level = 1'b1;
  bit event_at_edge = 1'b0;
  bit seen_armed = 1'b0;
  bit [31:0] seen_block;
  bit [8:0] seen_position;
  int write_reset_cycle = -1;
  bit [1:0] previous_state = TimeRefIdle;
  int stream_delay = -1;  // cycles from a release to the first sample, -1 random
  int reactive_delay = -1;  // cycles from beat 2 of the last record to an access
  register_access_t reactive_access;
  int event_offsets_seen[TrackCycles];

  function automatic void fail(string text);
    errors++;
    if (errors <= ErrorPrintLimit) $display("[%0d] MISMATCH %s", cycle, text);
  endfunction

  function automatic void note(string text);
    if (verbose) $display("[%0d] %s", cycle, text);
  endfunction

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  function automatic string register_name(bit [7:0] offset);
    case (offset)
      TIME_SAMPLE_OFFSET: return "TIME_SAMPLE";
      TIME_CYCLE_OFFSET: return "TIME_CYCLE";
      TIME_FRAME_OFFSET: return "TIME_FRAME";
      TIME_STATUS_OFFSET: return "TIME_STATUS";
      FRAME_SET_SAMPLE_OFFSET: return "FRAME_SET_SAMPLE";
      FRAME_SET_PHASE_OFFSET: return "FRAME_SET_PHASE";
      PPS_CTRL_OFFSET: return "PPS_CTRL";
      PPS_NEXT_SAMPLE_OFFSET: return "PPS_NEXT_SAMPLE";
      PPS_NEXT_CYCLE_OFFSET: return "PPS_NEXT_CYCLE";
      PPS_PERIOD_OFFSET: return "PPS_PERIOD";
      PPS_WIDTH_OFFSET: return "PPS_WIDTH";
      EVENT_CTRL_OFFSET: return "EVENT_CTRL";
      EVENT_COUNT_OFFSET: return "EVENT_COUNT";
      EVENT_SAMPLE_OFFSET: return "EVENT_SAMPLE";
      EVENT_CYCLE_OFFSET: return "EVENT_CYCLE";
      LATCH_BLOCK_OFFSET: return "LATCH_BLOCK";
      LATCH_POSITION_OFFSET: return "LATCH_POSITION";
      LATCH_CTRL_OFFSET: return "LATCH_CTRL";
      LATCH_STATUS_OFFSET: return "LATCH_STATUS";
      default: return $sformatf("offset %02h", offset);
    endcase
  endfunction

  // STREAM LOOKAHEAD
  // Cycle in which track_valid of a sample not yet sent is driven.
  function automatic int track_cycle(bit [31:0] index);
    return track_next_cycle + TrackCycles * int'(index - stream_index);
  endfunction

  function automatic bit [31:0] next_block_end();
    return stream_index + {23'd0, 9'd511 - stream_index[8:0]};
  endfunction

  // Cycle of the next pass start, or -1 when it is dropped or not yet due.
  function automatic int next_pass_cycle(output bit [22:0] block);
    bit [31:0] last;
    if (pass_due > cycle) begin
      block = pass_due_block;
      return pass_due;
    end
    last  = next_block_end();
    block = last[31:9];
    if (pass_drop_next || stream_samples + int'(last - stream_index) + 1 < 512) return -1;
    return track_cycle(last) + pass_delay_next;
  endfunction

  // Cycle of the next PPS edge, or -1 when it cannot be foreseen.
  function automatic int next_edge_cycle();
    if (!model.pps_enable || model.pps_advance) return -1;
    if (model.pps_next_sample == model.time_sample && stream_samples > 0) begin
      if (model.pps_next_cycle < model.time_cycle) return -1;
      return cycle + int'(model.pps_next_cycle) - int'(model.time_cycle);
    end
    if (int'(model.pps_next_sample - stream_index) < 0 ||
        int'(model.pps_next_sample - stream_index) > 100000)
      return -1;
    return track_cycle(model.pps_next_sample) + 1 + int'(model.pps_next_cycle);
  endfunction

  // REQUEST QUEUE
  function automatic void push_access(int due, bit write, bit [7:0] offset, bit [31:0] data);
    register_access_t access;
    int place = requests.size();
    access.due = due;
    access.write = write;
    access.offset = offset;
    access.data = data;
    for (int index = 0; index < requests.size(); index++) begin
      if (requests[index].due > due) begin
        place = index;
        break;
      end
    end
    requests.insert(place, access);
  endfunction

  function automatic void push_write(int due, bit [7:0] offset, bit [31:0] data);
    push_access(due, 1'b1, offset, data);
  endfunction

  function automatic void push_read(int due, bit [7:0] offset);
    push_access(due, 1'b0, offset, $urandom);
  endfunction

  function automatic bit directed_due_soon();
    return requests.size() > 0 && requests[0].due <= cycle + 2;
  endfunction

  // RANDOM REGISTER ACCESS
  function automatic bit [7:0] random_defined_offset();
    bit [7:0] offsets[19] = '{
        TIME_SAMPLE_OFFSET,
        TIME_CYCLE_OFFSET,
        TIME_FRAME_OFFSET,
        TIME_STATUS_OFFSET,
        FRAME_SET_SAMPLE_OFFSET,
        FRAME_SET_PHASE_OFFSET,
        PPS_CTRL_OFFSET,
        PPS_NEXT_SAMPLE_OFFSET,
        PPS_NEXT_CYCLE_OFFSET,
        PPS_PERIOD_OFFSET,
        PPS_WIDTH_OFFSET,
        EVENT_CTRL_OFFSET,
        EVENT_COUNT_OFFSET,
        EVENT_SAMPLE_OFFSET,
        EVENT_CYCLE_OFFSET,
        LATCH_BLOCK_OFFSET,
        LATCH_POSITION_OFFSET,
        LATCH_CTRL_OFFSET,
        LATCH_STATUS_OFFSET
    };
    return offsets[$urandom_range(18)];
  endfunction

  function automatic bit [31:0] random_period();
    bit [31:0] value = '0;
    value[25:0] = chance(5) ? 26'($urandom_range(1)) : chance(3) ? 26'($urandom) : 26'(pick(2, 40));
    value[30:26] = chance(10) ? 5'(pick(26, 31)) : 5'(pick(0, 25));
    return value;
  endfunction

  function automatic bit [31:0] random_width();
    case ($urandom_range(
        4
    ))
      0: return 32'($urandom_range(3));
      1: return 32'($urandom_range(60));
      2: return 32'($urandom_range(3000));
      3: return {5'($urandom_range(31)), 27'($urandom_range(200))};
      default: return $urandom;
    endcase
  endfunction

  function automatic bit [31:0] near_sample(int low, int high);
    return model.time_sample + 32'(pick(low, high));
  endfunction

  function automatic register_access_t random_access();
    register_access_t access;
    access.due = cycle;
    access.write = chance(55);
    access.offset = chance(4) ? 8'($urandom_range(63) * 4) : random_defined_offset();
    access.data = $urandom;
    if (access.write) begin
      case (access.offset)
        FRAME_SET_SAMPLE_OFFSET: access.data = chance(80) ? near_sample(-3, 40) : $urandom;
        FRAME_SET_PHASE_OFFSET: begin
          if (chance(10)) access.data = chance(50) ? TimeRefFrameSamples : $urandom;
          else if (chance(30)) access.data = FrameLast - 32'($urandom_range(40));
          else access.data = 32'($urandom_range(TimeRefFrameSamples - 1));
        end
        PPS_CTRL_OFFSET: access.data = {2'($urandom_range(3)), 29'd0, chance(70)};
        PPS_NEXT_SAMPLE_OFFSET: access.data = near_sample(-2, 30);
        PPS_NEXT_CYCLE_OFFSET: access.data = 32'($urandom_range(31));
        PPS_PERIOD_OFFSET: access.data = random_period();
        PPS_WIDTH_OFFSET: access.data = random_width();
        EVENT_CTRL_OFFSET: begin
          if (cycle - release_cycle < EventQuietAfterReset) access.data[0] = 1'b0;
        end
        LATCH_BLOCK_OFFSET: begin
          access.data = {9'd0, model.time_sample[31:9] + 23'(pick(-2, 3))};
          if (chance(8)) access.data[31:23] = 9'($urandom_range(1, 511));
        end
        LATCH_CTRL_OFFSET: begin
          access.data = {3'($urandom_range(7)), 27'd0, chance(10), 1'b1};
          if (chance(3)) access.data[1:0] = 2'b10;
        end
        default: ;
      endcase
    end
    return access;
  endfunction

  // DRIVER
  task automatic assert_reset(int offset);
    #(offset);
    rst_n = 1'b0;
    in_reset = 1'b1;
    reset_flag = 1'b1;
  endtask

  task automatic release_reset();
    #10;
    rst_n = 1'b1;
  endtask

  function automatic void schedule_reset(int hold);
    int offset;
    do offset = pick(1, CorePeriod - 1); while (offset == HalfCore);
    reset_assert_cycle  = cycle + 1;
    reset_assert_offset = offset;
    reset_release_cycle = cycle + 1 + hold;
    resets_started++;
  endfunction

  function automatic void clear_stimulus();
    stream_on = 1'b0;
    pass_due  = -1;
    foreach (slots[band]) begin
      slots[band].delete();
      capture_due[band].delete();
      capture_channel_queue[band].delete();
    end
    request_last = 1'b0;
  endfunction

  function automatic void restart_stimulus();
    int delay = stream_delay >= 0 ? stream_delay : chance(50) ? pick(0, 30) : pick(31, 90);
    clear_stimulus();
    stream_on = 1'b1;
    stream_index = stream_start_index;
    stream_samples = 0;
    track_next_cycle = cycle + delay;
    pass_delay_next = pick(4, 5);
    pass_drop_next = 1'b0;
    release_cycle = cycle;
  endfunction

  function automatic void plan_engine_pass();
    for (int band = 0; band < ML_BANDS; band++) begin
      int start = cycle + 1 + pick(0, 6);
      int density = active_mode == 0 ? 0 : active_mode == 1 ? 100 : chance(
          10
      ) ? 0 : chance(
          25
      ) ? 100 : pick(
          5, 95
      );
      for (int channel = 0; channel < ML_CHANNELS; channel++) begin
        if (chance(density)) begin
          capture_slot_t slot;
          slot.due = start;
          slot.channel = channel;
          slots[band].push_back(slot);
          start += ML_BLOCK_SAMPLES + pick(4, SlotOverheadMax);
        end
      end
    end
  endfunction

  // Engines sample the latch broadcast at their slot start. The monitor keeps
  // the broadcast of the cycle before, so a slot is decided one cycle late.
  function automatic void drive_engines();
    for (int band = 0; band < ML_BANDS; band++) begin
      while (slots[band].size() > 0 && slots[band][0].due + 1 <= cycle) begin
        capture_slot_t slot = slots[band].pop_front();
        if (seen_armed && seen_block == {9'd0, pass_block}) begin
          capture_due[band].push_back(slot.due + pick(1, 3) + int'(seen_position) + 2);
          capture_channel_queue[band].push_back(slot.channel);
        end
      end
    end
    capture_valid <= '0;
    if (scramble) begin
      capture_channel <= 15'($urandom);
      capture_generation <= 12'($urandom);
      capture_data <= {12{$urandom}};
    end
    for (int band = 0; band < ML_BANDS; band++) begin
      if (capture_due[band].size() > 0 && capture_due[band][0] <= cycle) begin
        void'(capture_due[band].pop_front());
        capture_valid[band] <= 1'b1;
        capture_channel[5*band+:5] <= 5'(capture_channel_queue[band].pop_front());
        capture_generation[4*band+:4] <= 4'($urandom);
        capture_data[128*band+:128] <= {$urandom, $urandom, $urandom, $urandom};
      end
    end
  endfunction

  function automatic void drive_stream();
    track_valid <= 1'b0;
    if (scramble) track_index <= $urandom;
    if (stream_on && cycle == track_next_cycle) begin
      track_valid <= 1'b1;
      track_index <= stream_index;
      stream_samples++;
      if (stream_index[8:0] == 9'd511 && stream_samples >= ML_BLOCK_SAMPLES) begin
        if (pass_drop_next) dropped_passes++;
        else begin
          pass_due = cycle + pass_delay_next;
          pass_due_block = stream_index[31:9];
        end
        pass_delay_next = pick(4, 5);
        pass_drop_next = force_drop || chance(drop_percent);
        force_drop = 1'b0;
      end
      stream_index++;
      track_next_cycle = cycle + TrackCycles;
    end
    sched_pass_start <= 1'b0;
    if (cycle == pass_due) begin
      sched_pass_start <= 1'b1;
      pass_block = pass_due_block;
      passes++;
      plan_engine_pass();
    end
  endfunction

  function automatic void drive_requests();
    time_reg_request <= 1'b0;
    if (scramble) begin
      ureg_write <= 1'($urandom);
      ureg_address <= 16'($urandom);
      ureg_write_data <= $urandom;
    end
    if (reactive_delay >= 0 && model.latch_state == TimeRefWrite && model.record_open &&
        model.records_done == TimeRefRecords - 1 && model.record_beat == 2'd2) begin
      push_access(cycle + reactive_delay, reactive_access.write, reactive_access.offset,
                  reactive_access.data);
      reactive_delay = -1;
    end
    if (request_last) begin
      request_last = 1'b0;
    end else begin
      register_access_t access;
      bit issue = 1'b0;
      if (requests.size() > 0 && requests[0].due <= cycle) begin
        access = requests.pop_front();
        if (access.due < cycle) late_requests++;
        note(
            $sformatf(
            "%s %s %08h", access.write ? "write" : "read", register_name(access.offset), access.data
            ));
        issue = 1'b1;
      end else if (random_traffic && !directed_due_soon() && $urandom_range(access_gap) == 0) begin
        access = random_access();
        issue  = 1'b1;
      end
      if (issue) begin
        time_reg_request <= 1'b1;
        ureg_write <= access.write;
        ureg_address <= REG_TIME_BASE | {8'd0, access.offset};
        ureg_write_data <= access.data;
        request_last = 1'b1;
      end
    end
  endfunction

  function automatic void drive_ready();
    if (ready_forced) begin
      meas_record_ready <= ready_forced_level;
      return;
    end
    if (ready_run <= 0) begin
      ready_level = !chance(ready_low);
      ready_run   = ready_level ? pick(1, 300) : pick(1, ready_low_run);
    end
    ready_run--;
    meas_record_ready <= ready_level;
  endfunction

  always @(posedge clk) begin
    cycle++;
    event_at_edge = rst_n && event_in;

    // RESET CONTROL
    if (cycle == reset_assert_cycle) begin
      fork
        assert_reset(reset_assert_offset);
      join_none
    end
    if (cycle == reset_release_cycle) begin
      fork
        release_reset();
      join_none
      in_reset = 1'b0;
      restart_stimulus();
    end
    if (reset_interval > 0 && checking && !in_reset && reset_release_cycle < cycle &&
        $urandom_range(
            reset_interval - 1
        ) == 0) begin
      schedule_reset(chance(30) ? 1 : pick(2, 6));
    end

    // STIMULUS
    if (in_reset) begin
      clear_stimulus();
      while (requests.size() > 0 && requests[0].due < reset_release_cycle)
      void'(requests.pop_front());
      time_reg_request <= 1'b0;
      track_valid <= 1'b0;
      sched_pass_start <= 1'b0;
      capture_valid <= '0;
    end else begin
      drive_stream();
      drive_engines();
      drive_requests();
    end
    drive_ready();
    ->driver_done;
  end

  // MONITOR
  function automatic void compare_outputs();
    ml_time_ref_outputs_t expected = model.outputs();
    check(pps == expected.pps, $sformatf("pps %0d, expected %0d", pps, expected.pps));
    check(time_reg_done == expected.done, $sformatf(
          "time_reg_done %0d, expected %0d", time_reg_done, expected.done));
    if (expected.done) begin
      check(time_reg_error == expected.error, $sformatf(
            "time_reg_error %0d, expected %0d", time_reg_error, expected.error));
      check(time_reg_read_data == expected.read_data, $sformatf(
            "read data %08h, expected %08h", time_reg_read_data, expected.read_data));
    end
    check(latch_armed == expected.latch_armed, $sformatf(
          "latch_armed %0d, expected %0d", latch_armed, expected.latch_armed));
    if (expected.latch_armed) begin
      check(latch_block == expected.latch_block, $sformatf(
            "latch_block %0d, expected %0d", latch_block, expected.latch_block));
      check(latch_position == expected.latch_position, $sformatf(
            "latch_position %0d, expected %0d", latch_position, expected.latch_position));
    end
    check(time_irq_event == expected.irq, $sformatf(
          "time_irq_event %b, expected %b", time_irq_event, expected.irq));
  endfunction

  bit [1:0] traced_state;
  bit [7:0] last_offset;
  bit last_write;
  bit [31:0] last_data;

  always @(negedge clk) begin
    if (checking) begin
      if (!rst_n) begin
        model.hold_reset();
        reset_flag = 1'b0;
        seen_armed = 1'b0;
        compare_outputs();
        check(!meas_record_valid, "record beat during reset");
      end else begin
        ml_time_ref_inputs_t inputs;
        if (reset_flag) begin
          model.hold_reset();
          reset_flag = 1'b0;
        end
        if (time_reg_done && model.done && !(time_reg_read_data == model.read_data &&
            time_reg_error == model.error)) begin
          fail($sformatf(
               "response to %s of %s (data %08h): error %0d data %08h",
               last_write ? "write" : "read",
               register_name(
                   last_offset
               ),
               last_data,
               time_reg_error,
               time_reg_read_data
               ));
        end
        compare_outputs();
        seen_armed = latch_armed;
        seen_block = latch_block;
        seen_position = latch_position;
        inputs.request = time_reg_request;
        inputs.write = ureg_write;
        inputs.address = ureg_address;
        inputs.write_data = ureg_write_data;
        inputs.event_level = event_at_edge;
        inputs.track_valid = track_valid;
        inputs.track_index = track_index;
        inputs.pass_start = sched_pass_start;
        inputs.capture_valid = capture_valid;
        inputs.capture_channel = capture_channel;
        inputs.capture_generation = capture_generation;
        inputs.capture_data = capture_data;
        inputs.ready = meas_record_ready;
        inputs.beat_valid = meas_record_valid;
        inputs.beat = meas_record_beat;
        inputs.beat_data = meas_record_data;
        if (time_reg_request) begin
          last_offset = ureg_address[7:0];
          last_write  = ureg_write;
          last_data   = ureg_write_data;
        end
        if (model.event_ctrl[0] && model.sync_level != model.edge_level)
          event_offsets_seen[int'(model.time_cycle)%TrackCycles]++;
        traced_state = model.latch_state;
        model.step(inputs);
        if (model.latch_state != traced_state)
          note($sformatf(
               "latch state %0d, block %0d, newest sample %08h",
               model.latch_state,
               model.latch_block,
               model.time_sample
               ));
        while (model.errors.size() > 0) fail(model.errors.pop_front());
      end
    end
  end

  // EVENT INPUT
  // Levels change away from the rising clock edge and are held for at least
  // two edges, as the synchronizer requires.
  task automatic set_event_level(bit level);
    if ($time % 64'(CorePeriod) == 64'(HalfCore)) #1;
    event_in = level;
  endtask

  task automatic event_toggle_after(int picoseconds);
    #(picoseconds);
    set_event_level(!event_in);
  endtask

  initial begin : event_source
    forever begin
      if (event_gap == 0) @(driver_done);
      else event_toggle_after(2 * CorePeriod + 1 + int'($urandom_range(event_gap * CorePeriod)));
    end
  end

  // SCENARIO HELPERS
  task automatic wait_cycles(int count);
    repeat (count) @(driver_done);
  endtask

  task automatic wait_until_cycle(int target);
    while (cycle < target) @(driver_done);
  endtask

  task automatic write_now(bit [7:0] offset, bit [31:0] data);
    push_write(cycle + 1, offset, data);
    wait_cycles(3);
  endtask

  task automatic read_now(bit [7:0] offset);
    push_read(cycle + 1, offset);
    wait_cycles(3);
  endtask

  task automatic core_reset(int hold);
    schedule_reset(hold);
    wait_until_cycle(reset_release_cycle + 1);
  endtask

  task automatic wait_samples(int count);
    bit [31:0] target = stream_index + 32'(count);
    while (stream_index != target) @(driver_done);
  endtask

  task automatic wait_pass();
    int seen = passes;
    while (passes == seen) @(driver_done);
  endtask

  task automatic wait_latch_idle(int limit);
    int start = cycle;
    while (model.latch_state != TimeRefIdle && cycle - start < limit) @(driver_done);
  endtask

  task automatic wait_stream_running();
    while (stream_samples < ML_BLOCK_SAMPLES + 2) @(driver_done);
  endtask

  // RACE PLANS
  // A frame set whose phase write lands at offset from track_valid of the target.
  function automatic void plan_frame_race(int offset, bit [31:0] phase);
    bit [31:0] target = stream_index + 32'(pick(4, 9));
    push_write(cycle + 1, FRAME_SET_SAMPLE_OFFSET, target);
    push_write(track_cycle(target) + offset, FRAME_SET_PHASE_OFFSET, phase);
  endfunction

  // A write that lands at offset from the next PPS edge.
  function automatic bit plan_pps_race(int offset, bit [7:0] register, bit [31:0] data);
    int edge_cycle = next_edge_cycle();
    if (edge_cycle < 0 || edge_cycle + offset <= cycle + 2) return 1'b0;
    push_write(edge_cycle + offset, register, data);
    return 1'b1;
  endfunction

  function automatic bit [31:0] legal_period();
    return {1'b0, 5'(pick(0, 25)), 26'(pick(2, 40))};
  endfunction

  function automatic void plan_pps_setup(int first_ahead, int width = -1);
    push_write(cycle + 1, PPS_PERIOD_OFFSET, legal_period());
    push_write(cycle + 3, PPS_WIDTH_OFFSET, width < 0 ? random_width() : 32'(width));
    push_write(cycle + 5, PPS_NEXT_SAMPLE_OFFSET, stream_index + 32'(first_ahead));
    push_write(cycle + 7, PPS_NEXT_CYCLE_OFFSET, 32'(pick(0, 25)));
    push_write(cycle + 9, PPS_CTRL_OFFSET, 32'd1);
  endfunction

  task automatic pps_race(int offset, bit [7:0] register, bit [31:0] data);
    for (int attempt = 0; attempt < 50; attempt++) begin
      if (!model.pps_enable && requests.size() == 0) begin
        plan_pps_setup(pick(2, 3), pick(1, 60));
        wait_cycles(12);
      end
      if (plan_pps_race(offset, register, data)) return;
      wait_cycles(1);
    end
    fail("no PPS edge to race against");
  endtask

  // A latch armed so that the arm lands at offset from the next pass start.
  function automatic bit plan_latch_race(int offset, int block_step, bit cancel);
    bit [22:0] block;
    int pass_cycle = next_pass_cycle(block);
    if (pass_cycle < 0 || pass_cycle + offset <= cycle + 6) return 1'b0;
    push_write(cycle + 1, LATCH_BLOCK_OFFSET, {9'd0, block + 23'(block_step)});
    push_write(cycle + 3, LATCH_POSITION_OFFSET, 32'($urandom_range(511)));
    if (cancel) begin
      push_write(cycle + 5, LATCH_CTRL_OFFSET, 32'd1);
      push_write(pass_cycle + offset, LATCH_CTRL_OFFSET, 32'd2);
    end else begin
      push_write(pass_cycle + offset, LATCH_CTRL_OFFSET, 32'd1);
    end
    return 1'b1;
  endfunction

  function automatic void plan_latch(int block_step, int position);
    push_write(cycle + 1, LATCH_BLOCK_OFFSET, {9'd0, model.time_sample[31:9] + 23'(block_step)});
    push_write(cycle + 3, LATCH_POSITION_OFFSET, 32'(position));
    push_write(cycle + 5, LATCH_CTRL_OFFSET, 32'd1);
  endfunction

  // RANDOM TEST
  task automatic random_plans_loop();
    while (cycle < run_cycles) begin
      @(driver_done);
      if (model.latch_state != previous_state &&
          (model.latch_state == TimeRefWrite || model.latch_state == TimeRefCapture) &&
          reset_interval > 0 && chance(
              8
          ))
        write_reset_cycle = cycle + (model.latch_state == TimeRefWrite ? pick(
            1, 200
        ) : pick(
            1, 13000
        ));
      previous_state = model.latch_state;
      if (cycle == write_reset_cycle && !in_reset && reset_release_cycle < cycle)
        schedule_reset(pick(1, 4));
      if (in_reset || stream_samples < 2 || requests.size() > 0 || $urandom_range(plan_gap) != 0)
        continue;
      case ($urandom_range(
          9
      ))
        0:
        plan_frame_race(pick(-2, 2), chance(50) ? FrameLast - 32'($urandom_range(3
                        )) : 32'($urandom_range(TimeRefFrameSamples - 1)));
        1: plan_pps_setup(pick(1, 4));
        2: begin
          if (!model.pps_enable) plan_pps_setup(pick(1, 4));
          else void'(plan_pps_race(pick(-1, 2), PPS_PERIOD_OFFSET, random_period()));
        end
        3:
        void'(plan_pps_race(
            pick(
                -1, 1
            ),
            chance(
                50
            ) ? PPS_NEXT_SAMPLE_OFFSET : PPS_NEXT_CYCLE_OFFSET,
            chance(
                50
            ) ? stream_index + 32'(pick(
                0, 3
            )) : 32'(pick(
                0, 25))
        ));
        4: void'(plan_pps_race(pick(-1, 1), PPS_CTRL_OFFSET, 32'($urandom_range(1))));
        5: void'(plan_latch_race(pick(-2, 1), pick(-1, 1), 1'b0));
        6: void'(plan_latch_race(pick(-1, 1), pick(0, 1), 1'b1));
        default: begin
          if (model.latch_state == TimeRefIdle)
            plan_latch(chance(70) ? 1 : pick(-1, 3), chance(20) ? 0 : chance(20
                       ) ? 511 : int'($urandom_range(511)));
          else push_write(cycle + 1, LATCH_CTRL_OFFSET, chance(50) ? 32'd1 : 32'd2);
        end
      endcase
    end
  endtask

  task automatic run_random();
    random_traffic = 1'b1;
    random_plans_loop();
  endtask

  // DIRECTED TEST
  task automatic directed_registers();
    bit [7:0] offset;
    for (int index = 0; index < 64; index++) begin
      read_now(8'(index * 4));
    end
    for (int index = 0; index < 64; index++) begin
      offset = 8'(index * 4);
      write_now(offset, $urandom);
    end
    core_reset(2);
    for (int index = 0; index < 64; index++) read_now(8'(index * 4));
    write_now(FRAME_SET_PHASE_OFFSET, TimeRefFrameSamples);
    write_now(FRAME_SET_PHASE_OFFSET, 32'hFFFF_FFFF);
    write_now(FRAME_SET_PHASE_OFFSET, FrameLast);
    write_now(PPS_NEXT_CYCLE_OFFSET, 32'd26);
    write_now(PPS_NEXT_CYCLE_OFFSET, 32'd25);
    write_now(PPS_PERIOD_OFFSET, 32'd1);
    write_now(PPS_PERIOD_OFFSET, 32'd0);
    write_now(PPS_PERIOD_OFFSET, {1'b0, 5'd26, 26'd100});
    write_now(PPS_PERIOD_OFFSET, {1'b0, 5'd25, 26'd2});
    write_now(PPS_WIDTH_OFFSET, 32'hFFFF_FFFF);
    write_now(FRAME_SET_PHASE_OFFSET, 32'h0200_0005);
    write_now(PPS_NEXT_CYCLE_OFFSET, 32'h0000_0105);
    write_now(PPS_PERIOD_OFFSET, {1'b1, 5'd2, 26'd100});
    for (int index = 0; index < 6; index++) read_now(FRAME_SET_PHASE_OFFSET + 8'(4 * index));
    write_now(EVENT_CTRL_OFFSET, 32'hFFFF_FFFC);
    write_now(LATCH_BLOCK_OFFSET, 32'h0080_0000);
    write_now(LATCH_BLOCK_OFFSET, 32'h007F_FFFF);
    write_now(LATCH_POSITION_OFFSET, 32'hFFFF_FE00);
    write_now(LATCH_POSITION_OFFSET, 32'hFFFF_FFFF);
    write_now(LATCH_CTRL_OFFSET, 32'd3);
    write_now(LATCH_CTRL_OFFSET, 32'd2);
    write_now(LATCH_CTRL_OFFSET, 32'hFFFF_FFFC);
    write_now(TIME_SAMPLE_OFFSET, 32'h1234_5678);
    write_now(EVENT_COUNT_OFFSET, 32'hFFFF_FFFF);
    write_now(LATCH_STATUS_OFFSET, 32'hFFFF_FFFF);
    for (int index = 0; index < 64; index++) read_now(8'(index * 4));
  endtask

  task automatic directed_frame();
    wait_stream_running();

    // On time, early, at the target, late and missed
    for (int offset = -3; offset <= 2; offset++) begin
      plan_frame_race(offset, 32'($urandom_range(TimeRefFrameSamples - 1)));
      wait_samples(12);
      read_now(TIME_STATUS_OFFSET);
      read_now(TIME_FRAME_OFFSET);
    end
    push_write(cycle + 1, FRAME_SET_SAMPLE_OFFSET, stream_index - 32'd3);
    push_write(cycle + 3, FRAME_SET_PHASE_OFFSET, 32'd7);
    wait_samples(2);
    read_now(TIME_STATUS_OFFSET);
    write_now(FRAME_SET_PHASE_OFFSET, 32'd8);
    read_now(TIME_STATUS_OFFSET);

    // Targets half the index range away and one sample less
    write_now(FRAME_SET_SAMPLE_OFFSET, stream_index + 32'h8000_0000);
    write_now(FRAME_SET_PHASE_OFFSET, 32'd11);
    wait_samples(3);
    read_now(TIME_STATUS_OFFSET);
    write_now(FRAME_SET_SAMPLE_OFFSET, stream_index + 32'h8000_0004);
    write_now(FRAME_SET_PHASE_OFFSET, 32'd12);
    wait_samples(6);
    read_now(TIME_STATUS_OFFSET);

    // Wrap of the frame and a set on the wrap sample
    plan_frame_race(-30, FrameLast - 32'd2);
    wait_samples(14);
    read_now(TIME_FRAME_OFFSET);
    plan_frame_race(0, FrameLast);
    wait_samples(12);
    plan_frame_race(-1, FrameLast);
    wait_samples(12);
    read_now(TIME_FRAME_OFFSET);
    plan_frame_race(-1, 32'd0);
    wait_samples(12);
  endtask

  task automatic directed_pps();
    int edges;
    wait_stream_running();

    // Edges with a cycle carry, a width longer than the period and a zero width
    push_write(cycle + 1, PPS_PERIOD_OFFSET, {1'b0, 5'd19, 26'd2});
    push_write(cycle + 3, PPS_WIDTH_OFFSET, 32'd20);
    push_write(cycle + 5, PPS_NEXT_SAMPLE_OFFSET, stream_index + 32'd2);
    push_write(cycle + 7, PPS_NEXT_CYCLE_OFFSET, 32'd25);
    push_write(cycle + 9, PPS_CTRL_OFFSET, 32'd1);
    wait_samples(30);
    read_now(PPS_NEXT_SAMPLE_OFFSET);
    read_now(PPS_NEXT_CYCLE_OFFSET);
    write_now(PPS_WIDTH_OFFSET, 32'd200);
    wait_samples(30);
    write_now(PPS_WIDTH_OFFSET, 32'd0);
    wait_samples(20);
    write_now(PPS_PERIOD_OFFSET, {1'b0, 5'd0, 26'd2});
    write_now(PPS_WIDTH_OFFSET, 32'd1);
    wait_samples(20);

    // Writes around an edge
    for (int round = 0; round < 3; round++) begin
      for (int offset = -1; offset <= 2; offset++) begin
        write_now(PPS_WIDTH_OFFSET, 32'(pick(1, 80)));
        pps_race(offset, PPS_PERIOD_OFFSET, {1'b0, 5'(pick(0, 25)), 26'(pick(2, 6))});
        wait_samples(16);
        pps_race(offset, PPS_NEXT_SAMPLE_OFFSET, stream_index + 32'(pick(2, 5)));
        wait_samples(16);
        pps_race(offset, PPS_NEXT_CYCLE_OFFSET, 32'(pick(0, 25)));
        wait_samples(16);
        pps_race(offset, PPS_WIDTH_OFFSET, 32'(pick(0, 40)));
        wait_samples(16);
      end

      // Disable in the match and advance cycles, then enable again
      for (int offset = -1; offset <= 1; offset++) begin
        pps_race(offset, PPS_CTRL_OFFSET, 32'd0);
        wait_samples(8);
        plan_pps_setup(pick(2, 4), pick(1, 60));
        wait_samples(20);
      end
    end

    // Widest period, with a carry out of the cycle part
    write_now(PPS_CTRL_OFFSET, 32'd0);
    push_write(cycle + 1, PPS_PERIOD_OFFSET, {1'b0, 5'd25, 26'h3FF_FFFF});
    push_write(cycle + 3, PPS_NEXT_SAMPLE_OFFSET, stream_index + 32'd2);
    push_write(cycle + 5, PPS_NEXT_CYCLE_OFFSET, 32'd25);
    push_write(cycle + 7, PPS_CTRL_OFFSET, 32'd1);
    wait_samples(5);
    read_now(PPS_NEXT_SAMPLE_OFFSET);
    read_now(PPS_NEXT_CYCLE_OFFSET);
    write_now(PPS_NEXT_SAMPLE_OFFSET, 32'hFFFF_FFFF - 32'd20);
    wait_samples(2);
    read_now(TIME_STATUS_OFFSET);

    // Half the index range ahead is never past, one less is
    write_now(PPS_NEXT_SAMPLE_OFFSET, stream_index + 32'h8000_0000);
    wait_samples(3);
    read_now(TIME_STATUS_OFFSET);
    read_now(PPS_CTRL_OFFSET);
    write_now(PPS_NEXT_SAMPLE_OFFSET, stream_index + 32'h8000_0004);
    wait_samples(6);
    read_now(TIME_STATUS_OFFSET);
    read_now(PPS_CTRL_OFFSET);

    // Missed first edge, the missed flag and its clear
    write_now(PPS_CTRL_OFFSET, 32'd0);
    write_now(PPS_NEXT_SAMPLE_OFFSET, stream_index - 32'd5);
    write_now(PPS_CTRL_OFFSET, 32'd1);
    wait_samples(3);
    read_now(TIME_STATUS_OFFSET);
    read_now(PPS_CTRL_OFFSET);
    write_now(PPS_NEXT_SAMPLE_OFFSET, stream_index + 32'd3);
    write_now(PPS_CTRL_OFFSET, 32'd1);
    read_now(TIME_STATUS_OFFSET);
    wait_samples(20);

    // Enable written in the cycle of the sample that misses the edge
    for (int offset = -1; offset <= 1; offset++) begin
      bit [31:0] late = stream_index + 32'd2;
      write_now(PPS_CTRL_OFFSET, 32'd0);
      write_now(PPS_NEXT_SAMPLE_OFFSET, late);
      write_now(PPS_NEXT_CYCLE_OFFSET, 32'd0);
      push_write(track_cycle(late) + 2, PPS_CTRL_OFFSET, 32'd1);
      push_write(track_cycle(late + 32'd1) + offset, PPS_CTRL_OFFSET, 32'd1);
      wait_samples(6);
      read_now(TIME_STATUS_OFFSET);
    end

    // A long pulse completes after a disable
    plan_pps_setup(3, 5000);
    wait_samples(6);
    write_now(PPS_CTRL_OFFSET, 32'd0);
    wait_samples(200);
    edges = model.coverage.pps_edges;
    check(edges > 40, $sformatf("only %0d PPS edges in the PPS scenario", edges));
  endtask

  task automatic event_pulse(int offset, int high_cycles, int low_cycles);
    @(driver_done);
    #(offset);
    set_event_level(!event_in);
    #(high_cycles * CorePeriod);
    set_event_level(!event_in);
    if (low_cycles > 0) #(low_cycles * CorePeriod);
  endtask

  task automatic directed_events();
    event_gap = 0;
    wait_cycles(60);
    set_event_level(1'b0);
    wait_stream_running();
    ready_forced = 1'b1;
    ready_forced_level = 1'b1;
    write_now(EVENT_CTRL_OFFSET, 32'd1);

    // Every phase of the clock and of the tracking sample
    for (int step = 0; step < 120; step++) begin
      event_pulse(1 + (step * 97) % (CorePeriod - 1), 2 + step % 3, 2 + (step * 7) % 29);
    end
    write_now(EVENT_CTRL_OFFSET, 32'd3);
    for (int step = 0; step < 60; step++) begin
      event_pulse(1 + (step * 331) % (CorePeriod - 1), 2 + step % 2, 3 + (step * 5) % 31);
    end

    // Changes while disabled, direction changed on a high level
    write_now(EVENT_CTRL_OFFSET, 32'd0);
    event_pulse(500, 3, 3);
    set_event_level(1'b1);
    wait_cycles(4);
    write_now(EVENT_CTRL_OFFSET, 32'd1);
    wait_cycles(4);
    write_now(EVENT_CTRL_OFFSET, 32'd3);
    wait_cycles(4);
    set_event_level(1'b0);
    wait_cycles(6);
    read_now(EVENT_COUNT_OFFSET);

    // Enable written next to an edge
    for (int offset = 0; offset < 4; offset++) begin
      write_now(EVENT_CTRL_OFFSET, 32'd0);
      @(driver_done);
      #(pick(1, CorePeriod - 1));
      set_event_level(1'b1);
      wait_cycles(offset);
      push_write(cycle + 1, EVENT_CTRL_OFFSET, 32'd1);
      wait_cycles(6);
      set_event_level(1'b0);
      wait_cycles(4);
    end

    // A full slot while the ring is not ready, then the slot freed around an event
    write_now(EVENT_CTRL_OFFSET, 32'd1);
    ready_forced_level = 1'b0;
    for (int step = 0; step < 20; step++) event_pulse(pick(1, 1800), 2, 2 + step % 4);
    read_now(EVENT_COUNT_OFFSET);
    for (int step = 0; step < 40; step++) begin
      ready_forced_level = 1'b1;
      fork
        event_pulse(pick(1, 1800), 2, 0);
      join_none
      wait_cycles(step % 12);
      ready_forced_level = chance(50);
      wait_cycles(10);
    end
    ready_forced_level = 1'b1;
    wait_cycles(40);

    // Saturation of the drop count and wrap of the event count
    ready_forced_level = 1'b0;
    for (int step = 0; step < 66000; step++) begin
      @(driver_done);
      #(pick(1, CorePeriod - 1));
      set_event_level(1'b1);
      #(2 * CorePeriod);
      set_event_level(1'b0);
      #(2 * CorePeriod);
    end
    read_now(EVENT_COUNT_OFFSET);
    read_now(EVENT_CYCLE_OFFSET);
    ready_forced_level = 1'b1;
    wait_cycles(20);
    ready_forced = 1'b0;
  endtask

  task automatic latch_round(int block_step, int position);
    plan_latch(block_step, position);
    wait_cycles(8);
    read_now(LATCH_STATUS_OFFSET);
    wait_latch_idle(5 * ML_BLOCK_CYCLES);
    read_now(LATCH_STATUS_OFFSET);
  endtask

  task automatic directed_latch();
    wait_stream_running();
    ready_forced = 1'b1;
    ready_forced_level = 1'b1;

    // Every channel, then none, at positions 0 and 511
    active_mode = 1;
    latch_round(1, 0);
    latch_round(1, 511);
    active_mode = 0;
    latch_round(1, 37);
    active_mode = -1;

    // The block of the pass in progress and a past block are missed
    wait_pass();
    wait_cycles(20);
    latch_round(0, 100);
    latch_round(-1, 100);

    // Blocks half the block range away and one less
    for (int step = 0; step < 2; step++) begin
      wait_pass();
      wait_cycles(40);
      plan_latch(32'h40_0000 + step, 5);
      wait_cycles(8);
      wait_pass();
      wait_cycles(3);
      read_now(LATCH_STATUS_OFFSET);
      write_now(LATCH_CTRL_OFFSET, 32'd2);
    end

    // A far block, a second arm, writes while armed and a cancel
    plan_latch(40, 3);
    wait_cycles(10);
    write_now(LATCH_CTRL_OFFSET, 32'd1);
    write_now(LATCH_BLOCK_OFFSET, 32'd5);
    write_now(LATCH_POSITION_OFFSET, 32'd5);
    write_now(LATCH_CTRL_OFFSET, 32'd2);
    read_now(LATCH_STATUS_OFFSET);

    // Arm and cancel around the pass start
    for (int offset = -2; offset <= 1; offset++) begin
      while (!plan_latch_race(offset, 0, 1'b0)) wait_cycles(1);
      wait_pass();
      wait_cycles(3);
      if (model.latch_state == TimeRefArmed) write_now(LATCH_CTRL_OFFSET, 32'd2);
      wait_latch_idle(5 * ML_BLOCK_CYCLES);
    end
    for (int offset = -1; offset <= 1; offset++) begin
      while (!plan_latch_race(offset, 0, 1'b1)) wait_cycles(1);
      wait_pass();
      wait_cycles(3);
      wait_latch_idle(5 * ML_BLOCK_CYCLES);
    end
    for (int offset = -1; offset <= 1; offset++) begin
      while (!plan_latch_race(offset, -1, 1'b1)) wait_cycles(1);
      wait_pass();
      note($sformatf("cancel race %0d, latch state %0d", offset, model.latch_state));
      read_now(LATCH_STATUS_OFFSET);
      write_now(LATCH_CTRL_OFFSET, 32'd2);
      wait_latch_idle(5 * ML_BLOCK_CYCLES);
    end

    // Writes during capture and write, a slow ring and events between records
    plan_latch(1, 200);
    while (model.latch_state != TimeRefCapture) @(driver_done);
    write_now(LATCH_CTRL_OFFSET, 32'd1);
    write_now(LATCH_CTRL_OFFSET, 32'd2);
    write_now(LATCH_BLOCK_OFFSET, 32'd1);
    ready_forced = 1'b0;
    ready_low = 60;
    event_gap = 8;
    write_now(EVENT_CTRL_OFFSET, 32'd1);
    while (model.latch_state != TimeRefWrite) @(driver_done);
    write_now(LATCH_CTRL_OFFSET, 32'd1);
    write_now(LATCH_POSITION_OFFSET, 32'd1);
    read_now(LATCH_STATUS_OFFSET);
    wait_latch_idle(6 * ML_BLOCK_CYCLES);
    event_gap = 0;
    ready_forced = 1'b1;
    wait_cycles(60);

    // Accesses next to the last beat of a latch
    for (int delay = 0; delay < 4; delay++) begin
      plan_latch(1, 400);
      wait_cycles(8);
      reactive_access.write = 1'b1;
      reactive_access.offset = delay % 2 == 0 ? LATCH_CTRL_OFFSET : LATCH_BLOCK_OFFSET;
      reactive_access.data = delay % 2 == 0 ? 32'd1 : {9'd0, model.time_sample[31:9] + 23'd4};
      reactive_delay = delay / 2;
      wait_latch_idle(5 * ML_BLOCK_CYCLES);
      wait_cycles(6);
      read_now(LATCH_STATUS_OFFSET);
      write_now(LATCH_CTRL_OFFSET, 32'd2);
    end
    reactive_delay = -1;

    // A block dropped by an overrun
    wait_pass();
    wait_cycles(20);
    plan_latch(1, 300);
    pass_drop_next = 1'b1;
    wait_cycles(8);
    wait_latch_idle(5 * ML_BLOCK_CYCLES);
  endtask

  task automatic directed_resets();
    int start;
    int captured;
    ready_forced = 1'b1;
    ready_forced_level = 1'b1;
    wait_stream_running();

    // In the middle of the records
    active_mode = 1;
    plan_latch(1, 50);
    start = cycle;
    while (!(model.latch_state == TimeRefWrite && model.records_done == 5 && model.record_open) &&
           cycle - start < 4 * ML_BLOCK_CYCLES)
      @(driver_done);
    core_reset(pick(1, 4));
    wait_stream_running();
    active_mode = 0;
    latch_round(1, 60);

    // In the capture pass after some captures, then a latch with no captures
    active_mode = 1;
    plan_latch(1, 70);
    start = cycle;
    captured = model.coverage.captures;
    while (!(model.latch_state == TimeRefCapture && model.coverage.captures > captured + 10) &&
           cycle - start < 4 * ML_BLOCK_CYCLES)
      @(driver_done);
    note($sformatf(
         "reset in latch state %0d after %0d captures",
         model.latch_state,
         model.coverage.captures - captured
         ));
    core_reset(1);
    wait_stream_running();
    active_mode = 0;
    latch_round(1, 80);
    active_mode = -1;

    // With a pulse high, the event slot full and a frame set armed
    write_now(EVENT_CTRL_OFFSET, 32'd1);
    ready_forced_level = 1'b0;
    event_pulse(300, 2, 2);
    plan_pps_setup(3, 3000);
    push_write(cycle + 20, FRAME_SET_SAMPLE_OFFSET, stream_index + 32'd100);
    push_write(cycle + 22, FRAME_SET_PHASE_OFFSET, 32'd5);
    wait_cycles(30);
    for (int count = 0; count < 10 * TrackCycles && !pps; count++) @(driver_done);
    wait_cycles(10);
    core_reset(3);
    ready_forced_level = 1'b1;

    // An access in the first cycle after the reset
    schedule_reset(3);
    wait_until_cycle(reset_release_cycle - 1);
    push_read(reset_release_cycle, TIME_CYCLE_OFFSET);
    wait_cycles(4);
    schedule_reset(2);
    wait_until_cycle(reset_release_cycle - 1);
    push_write(reset_release_cycle, LATCH_CTRL_OFFSET, 32'd1);
    wait_cycles(4);
    for (int index = 0; index < 5; index++) core_reset(1);

    // A PPS edge and a frame set before the first sample after a reset
    stream_delay = 70;
    schedule_reset(2);
    wait_until_cycle(reset_release_cycle - 1);
    push_write(reset_release_cycle, PPS_NEXT_CYCLE_OFFSET, 32'd12);
    push_write(reset_release_cycle + 2, PPS_WIDTH_OFFSET, 32'd5);
    push_write(reset_release_cycle + 4, PPS_CTRL_OFFSET, 32'd1);
    push_write(reset_release_cycle + 6, FRAME_SET_PHASE_OFFSET, 32'd1234);
    push_read(reset_release_cycle + 40, TIME_CYCLE_OFFSET);
    push_read(reset_release_cycle + 42, PPS_NEXT_SAMPLE_OFFSET);
    push_read(reset_release_cycle + 44, TIME_STATUS_OFFSET);
    wait_cycles(90);
    read_now(TIME_FRAME_OFFSET);
    read_now(TIME_STATUS_OFFSET);
    stream_delay = -1;
    ready_forced = 1'b0;
  endtask

  task automatic directed_wrap();
    ready_forced = 1'b1;
    ready_forced_level = 1'b1;
    stream_start_index = 32'hFFFF_FFFF - 32'd1300;
    core_reset(2);
    stream_start_index = 0;
    wait_stream_running();
    push_write(cycle + 1, FRAME_SET_SAMPLE_OFFSET, 32'd0);
    push_write(cycle + 3, FRAME_SET_PHASE_OFFSET, 32'd1000);
    push_write(cycle + 5, PPS_PERIOD_OFFSET, {1'b0, 5'd3, 26'd200});
    push_write(cycle + 7, PPS_WIDTH_OFFSET, 32'd10);
    push_write(cycle + 9, PPS_NEXT_SAMPLE_OFFSET, 32'hFFFF_FFF0);
    push_write(cycle + 11, PPS_NEXT_CYCLE_OFFSET, 32'd24);
    push_write(cycle + 13, PPS_CTRL_OFFSET, 32'd1);
    push_write(cycle + 15, LATCH_BLOCK_OFFSET, 32'd0);
    push_write(cycle + 17, LATCH_POSITION_OFFSET, 32'd9);
    push_write(cycle + 19, LATCH_CTRL_OFFSET, 32'd1);
    active_mode = 1;
    wait_cycles(25);
    note($sformatf("wrap latch state %0d, sample %08h", model.latch_state, model.time_sample));
    wait_latch_idle(5 * ML_BLOCK_CYCLES);
    active_mode = -1;
    read_now(TIME_SAMPLE_OFFSET);
    read_now(TIME_FRAME_OFFSET);
    read_now(TIME_STATUS_OFFSET);
    read_now(PPS_NEXT_SAMPLE_OFFSET);
    write_now(PPS_CTRL_OFFSET, 32'd0);
  endtask

  task automatic run_directed();
    directed_registers();
    directed_frame();
    directed_pps();
    directed_events();
    directed_latch();
    directed_resets();
    directed_wrap();
  endtask

  // COVERAGE
  function automatic void require(int count, int minimum, string what);
    check(count >= minimum, $sformatf(
          "%s reached %0d times, at least %0d needed", what, count, minimum));
  endfunction

  function automatic void report_coverage();
    ml_time_ref_coverage covered = model.coverage;
    int phases = 0;
    foreach (event_offsets_seen[index]) if (event_offsets_seen[index] > 0) phases++;
    $display("cycles %0d, checks %0d, resets %0d, passes %0d (%0d dropped), late requests %0d",
             cycle, checks, resets_started, passes, dropped_passes, late_requests);
    $display("registers: %0d reads, %0d writes, %0d errors", covered.reads, covered.writes,
             covered.register_errors);
    $display("frame: %0d applied, %0d missed, %0d wraps, %0d phase writes on the target sample",
             covered.frame_applied, covered.frame_missed, covered.frame_wraps,
             covered.frame_write_on_target);
    $display(
        "pps: %0d edges, %0d restarts, %0d zero width, %0d missed, writes %0d in match %0d in advance",
        covered.pps_edges, covered.pps_restarts, covered.pps_zero_width, covered.pps_missed,
        covered.pps_write_in_match, covered.pps_write_in_advance);
    $display(
        "events: %0d, %0d recorded, %0d dropped, %0d at saturation, %0d records, %0d sample phases",
        covered.events, covered.events_recorded, covered.events_dropped,
        covered.events_drop_saturated, covered.event_records, phases);
    $display("event and slot races: %0d at the last beat, %0d in the cycle after",
             covered.events_at_slot_free, covered.events_after_slot_free);
    $display("PPS edges before the first sample %0d, latch writes at the last beat %0d",
             covered.pps_before_samples, covered.latch_writes_at_finish);
    $display(
        "latch: %0d captures, %0d finished, %0d missed, %0d cancelled (%0d at a pass), %0d arms at a pass, %0d rejected arms",
        covered.latch_captures, covered.latch_finished, covered.latch_missed,
        covered.latch_cancelled, covered.latch_cancel_at_pass, covered.latch_arm_at_pass,
        covered.latch_arm_rejected);
    $display("records: %0d measurement with %0d valid entries from %0d captures",
             covered.measurement_records, covered.valid_entries, covered.captures);
    $display("resets: %0d in write, %0d in capture; wraps: %0d sample, %0d block",
             covered.resets_in_write, covered.resets_in_capture, covered.sample_wraps,
             covered.block_wraps);

    require(covered.reads, 100, "register reads");
    require(covered.register_errors, 10, "rejected register accesses");
    require(covered.frame_applied, 2, "frame set applied");
    require(covered.frame_missed, 1, "frame set missed");
    require(covered.pps_edges, 20, "PPS edge");
    require(covered.pps_missed, 1, "PPS edge missed");
    require(covered.events_recorded, 10, "event recorded");
    require(covered.events_dropped, 1, "event dropped");
    require(covered.event_records, 10, "event record");
    require(covered.latch_finished, 2, "latch finished");
    require(covered.latch_missed, 1, "latch missed");
    require(covered.valid_entries, 20, "valid capture entry");
    require(resets_started, 2, "core reset");
    if (test_name == "directed") begin
      require(covered.frame_wraps, 1, "frame wrap");
      require(covered.frame_write_on_target, 1, "phase write on the target sample");
      require(covered.pps_restarts, 1, "PPS edge during a pulse");
      require(covered.pps_zero_width, 1, "PPS edge of zero width");
      require(covered.pps_write_in_match, 4, "PPS write in the match cycle");
      require(covered.pps_write_in_advance, 4, "PPS write in the advance cycle");
      require(covered.events_drop_saturated, 1, "saturated drop count");
      require(covered.latch_cancelled, 2, "latch cancelled");
      require(covered.latch_cancel_at_pass, 1, "cancel in the pass start cycle");
      require(covered.latch_arm_at_pass, 1, "arm in the pass start cycle");
      require(covered.latch_arm_rejected, 3, "arm while not idle");
      require(covered.resets_in_write, 1, "reset in the write state");
      require(covered.pps_before_samples, 1, "PPS edge before the first sample");
      require(covered.latch_writes_at_finish, 1, "latch register write at the last beat");
      require(covered.events_at_slot_free, 1, "event in the cycle the slot empties");
      require(covered.events_after_slot_free, 1, "event in the cycle after the slot empties");
      require(covered.resets_in_capture, 1, "reset in the capture state");
      require(covered.sample_wraps, 1, "sample index wrap");
      require(covered.block_wraps, 1, "block number wrap");
      require(phases, TrackCycles, "event at every cycle of a tracking sample");
    end
  endfunction

  // Lets every started record and latch finish with the ring ready.
  task automatic drain();
    int start = cycle;
    random_traffic = 1'b0;
    reset_interval = 0;
    event_gap = 0;
    wait_cycles(8);
    requests.delete();
    push_write(cycle + 1, LATCH_CTRL_OFFSET, 32'd2);
    ready_forced = 1'b1;
    ready_forced_level = 1'b1;
    while ((model.latch_state == TimeRefCapture || model.latch_state == TimeRefWrite ||
            model.slot_full || model.record_open || in_reset) && cycle - start < DrainLimit)
      @(driver_done);
    wait_cycles(8);
    check(
        model.latch_state != TimeRefCapture && model.latch_state != TimeRefWrite &&
              !model.slot_full,
        "records still due at the end of the test");
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (test_name == "directed") event_gap = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($value$plusargs("ready_low=%d", ready_low));
    void'($value$plusargs("ready_low_run=%d", ready_low_run));
    void'($value$plusargs("event_gap=%d", event_gap));
    void'($value$plusargs("reset_interval=%d", reset_interval));
    void'($value$plusargs("access_gap=%d", access_gap));
    void'($value$plusargs("drop=%d", drop_percent));
    void'($value$plusargs("plan_gap=%d", plan_gap));
    if ($test$plusargs("no_scramble")) scramble = 1'b0;
    if ($test$plusargs("verbose")) verbose = 1'b1;
    void'($urandom(seed));
    $display("time_ref test %s, seed %0d", test_name, seed);

    // Random state first, then the first reset with the assertions switched on
    // only once two edges have passed in reset.
    $assertoff;
    wait_cycles(pick(3, 12));
    schedule_reset(4);
    wait_until_cycle(reset_assert_cycle + 1);
    checking = 1'b1;
    wait_cycles(2);
    $asserton;
    wait_until_cycle(reset_release_cycle + 1);

    if (test_name == "random") run_random();
    else if (test_name == "directed") begin
      reset_interval = 0;
      drop_percent   = 0;
      run_directed();
    end else fail($sformatf("unknown test %s", test_name));
    drain();
    report_coverage();
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
