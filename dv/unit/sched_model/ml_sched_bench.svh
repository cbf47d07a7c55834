class ml_sched_status_check;
  int cycle;
  int channel;
  bit [31:0] observed;
  bit [31:0] expected;
endclass

class ml_sched_bench;
  localparam int OverlayFlagBit = 22;  // slew count bit of an overlay state run
  localparam int WeilPrimeCycles = 14;  // word 5 to the first sample, at least
  virtual ml_sched_model_if vif;
  ml_band_model model;
  int band;
  int unsigned seed;
  bit [ML_PROFILES*PBUS_BITS-1:0] profiles;

  // SETTINGS
  int drain_delay = 6;
  int guard = 12;  // status and counter checks skip this many cycles around an event
  int issue_first = 16;  // stream window in which commands are presented
  int issue_last = 350;
  int pass_guard = 150;  // no command is presented this close to a block end
  int max_errors = 40;
  int trace_channel = -1;

  // TIME AND ERRORS
  int cycle;
  int errors;

  // SAMPLE STREAM
  bit [7:0] stream[$];
  int track_wait;
  int next_index;
  int written_index;
  bit dropped[int];
  int pending_blocks[$];
  int complete_cycle[$];

  // PASS
  bit pass_active;
  int pass_block;
  int pass_previous;
  int pass_start_cycle;
  int last_pass_end;
  bit pass_held;
  bit pass_first;
  int passes;
  int pass_blocks[$];

  // SLOT
  bit slot_busy;
  int slot_channel;
  ml_slot_info slot_info;
  int slot_start_cycle;
  int slot_idle_since;
  int load_next;
  ml_word_t loaded[ML_CTX_WORDS];
  bit slot_promote;
  int sample_next;
  int drain_timer;
  int store_next;
  ml_ctx slot_result;
  int slot_log_channel[$];
  int slot_log_block[$];
  bit slot_log_activate[$];
  bit slot_log_overrun[$];

  // MEASUREMENTS
  int worst_overhead;
  int worst_pass;
  int measured_slots;
  int measured_passes;

  // SLEW STUB
  int slew_load_next;
  ml_word_t slew_loaded[ML_CTX_WORDS];
  bit slew_running;
  bit slew_finishing;
  int slew_timer;
  int slew_store_next;
  int slew_margin;
  int slew_ch;
  bit slew_is_init;
  bit slew_cl;  // INIT with the CL flag
  bit slot_cl_seen;
  bit slot_weil_seen;
  bit [31:0] slot_weil_lane;
  int slot_code_word_cycle;
  bit [95:0] slew_arguments;
  int unsigned slew_n;
  ml_ctx slew_result;
  int slew_extra_max = 60;
  bit known[ML_CHANNELS];  // words 3 to 9 written since reset

  // COMMANDS
  bit [CMD_BITS-1:0] host_queue[$];
  bit [CMD_BITS-1:0] loop_queue[$];
  bit [CMD_BITS-1:0] pair_host[$];
  bit [CMD_BITS-1:0] pair_loop[$];
  bit host_presenting;
  bit loop_presenting;
  bit loop_together;  // presented in the same cycle as the host command
  bit [CMD_BITS-1:0] host_current;
  bit [CMD_BITS-1:0] loop_current;
  int host_gap;
  int loop_gap;
  bit burst;
  ml_command expected[$];
  int last_result_cycle;
  int last_accept_cycle;
  int loop_outstanding;
  int host_outstanding;
  int host_most;
  int loop_wait;
  bit quiet;

  // STATUS PROBE
  int status_pipe[2];
  int probe_channel = -1;
  ml_sched_status_check checks[$];
  int last_event[ML_CHANNELS];
  int last_pass_event;
  int last_drop_cycle;
  bit [31:0] probe_seen[$];

  // COUNTS AND COVERAGE
  int reject_pulses;
  int late_pulses;
  int weil_busy_compared;
  int weil_busy_seen;
  int status_compared;
  int counters_compared;
  int overrun_pulses;
  int predicted_drops;
  int cover_status[8];
  int cover_op[16];
  int cover_promoted;
  int cover_late;
  int cover_replaced;
  int cover_activate;
  int cover_overrun;
  int cover_parking;
  int cover_disable_parking;
  int cover_pairs;
  int cover_loop_host_full;
  int cover_host_full;
  int cover_stale;
  int cover_slews;
  int cover_inits;
  int cover_cl_runs;
  int cover_cl_sent;
  int cover_cl_busy;
  int cover_weil_loads;
  int cover_overlay_runs;
  int last_cl_pending = -1000;
  int generation_events;
  bit [ML_GENERATION_BITS-1:0] event_generation[ML_CHANNELS];

  function new(virtual ml_sched_model_if bus, int band_index, int unsigned seed_value);
    vif = bus;
    band = band_index;
    seed = seed_value;
    model = new(band_index);
    model.defer_slew = 1'b1;
    profiles = ml_test_profiles::bus();
    model.engine.set_profile_bus(profiles);
    track_wait = 3;
    last_pass_event = -1000;
    last_drop_cycle = -1000;
    for (int c = 0; c < ML_CHANNELS; c++) last_event[c] = -1000;
    void'($value$plusargs("drain=%d", drain_delay));
    void'($value$plusargs("max_errors=%d", max_errors));
    void'($value$plusargs("trace=%d", trace_channel));
  endfunction

  function void error(string message);
    errors++;
    if (errors <= max_errors) $display("ERROR: seed %0d cycle %0d: %s", seed, cycle, message);
  endfunction

  function bit passed();
    return errors == 0;
  endfunction

  function void reset_outputs();
    vif.track_valid <= 1'b0;
    vif.track_sample <= '0;
    vif.track_index <= '0;
    vif.profile_bus <= profiles;
    vif.host_cmd_valid <= 1'b0;
    vif.host_cmd_data <= '0;
    vif.loop_cmd_valid <= 1'b0;
    vif.loop_cmd_data <= '0;
    vif.status_channel <= '0;
    vif.sched_hold <= 1'b0;
    vif.eng_drained <= 1'b1;
    vif.eng_store_data <= '0;
    vif.eng_promoted <= 1'b0;
    vif.slew_busy <= 1'b0;
    vif.slew_done <= 1'b0;
    vif.slew_store_data <= '0;
  endfunction

  // HELPERS
  function int filling_block();
    return next_index / ML_BLOCK_SAMPLES;
  endfunction

  function int cycles_to_block_end();
    int remaining = (ML_BLOCK_SAMPLES - 1) - (next_index % ML_BLOCK_SAMPLES);
    return int'(remaining * ML_TRACK_CYCLES) + track_wait;
  endfunction

  function int next_active(int after);
    for (int c = after + 1; c < ML_CHANNELS; c++) if (model.state[c] == RUN_ACTIVE) return c;
    return -1;
  endfunction

  function bit idle();
    return host_queue.size() == 0 && loop_queue.size() == 0 && pair_host.size() == 0 &&
        !host_presenting && !loop_presenting && expected.size() == 0 && !slew_running;
  endfunction

  // Commands are presented only where their execution cannot meet a slot
  // boundary, a promotion or a pass start, because the exact execution
  // cycle is not visible at the ports.
  function bit safe();
    if (quiet) return 1'b0;
    if (slot_busy && load_next == ML_CTX_WORDS && sample_next >= issue_first &&
        sample_next <= issue_last)
      return 1'b1;
    return !pass_active && pending_blocks.size() == 0 && cycles_to_block_end() > pass_guard;
  endfunction

  function void block_samples(int block, output bit [7:0] samples[ML_BLOCK_SAMPLES]);
    for (int n = 0; n < ML_BLOCK_SAMPLES; n++) samples[n] = stream[block*ML_BLOCK_SAMPLES+n];
  endfunction

  function bit [7:0] random_sample();
    int pick = $urandom_range(99);
    bit [3:0] i_code = 4'($urandom_range(14)) - 4'd7;
    bit [3:0] q_code = 4'($urandom_range(14)) - 4'd7;
    if (pick < 2) return 8'h81;
    if (pick < 3) return 8'h80;
    return {i_code, q_code};
  endfunction

  // MAIN LOOP
  task run();
    forever begin
      @(posedge vif.clk);
      cycle++;
      step();
    end
  endtask

  function void step();
    track_monitor();
    pass_monitor();
    engine_stub();
    slew_stub();
    results();
    accepts();
    status_probe();
    generation_monitor();
    counters();
    drive_commands();
    drive_track();
  endfunction

  // SAMPLE STREAM
  function void track_monitor();
    int block;
    if (!vif.track_valid) return;
    written_index = int'(vif.track_index);
    block = written_index / ML_BLOCK_SAMPLES;
    if (written_index % ML_BLOCK_SAMPLES == 0 && block >= 2) begin
      bit held = (pass_active && pass_block == block - 2);
      foreach (pending_blocks[i]) if (pending_blocks[i] == block - 2) held = 1'b1;
      if (held) begin
        dropped[block] = 1'b1;
        predicted_drops++;
        model.drop_block();
        last_drop_cycle = cycle;
        for (int c = 0; c < ML_CHANNELS; c++) last_event[c] = cycle;
      end
    end
    if (written_index % ML_BLOCK_SAMPLES == ML_BLOCK_SAMPLES - 1 && !dropped.exists(block)) begin
      pending_blocks.push_back(block);
      complete_cycle.push_back(cycle);
    end
  endfunction

  function void drive_track();
    if (track_wait == 0) begin
      bit [7:0] sample = random_sample();
      stream.push_back(sample);
      vif.track_valid  <= 1'b1;
      vif.track_index  <= 32'(next_index);
      vif.track_sample <= sample;
      next_index++;
      track_wait = ML_TRACK_CYCLES - 1;
    end else begin
      vif.track_valid  <= 1'b0;
      vif.track_sample <= 8'($urandom);
      track_wait--;
    end
  endfunction

  // PASSES
  function void pass_monitor();
    if (vif.sched_pass_start) begin
      if (pass_active) error("pass start while the previous pass is running");
      if (pending_blocks.size() == 0) begin
        error("pass start without a complete block");
      end else begin
        pass_block = pending_blocks.pop_front();
        void'(complete_cycle.pop_front());
        pass_active = 1'b1;
        pass_previous = -1;
        pass_start_cycle = cycle;
        pass_held = vif.sched_hold;
        pass_first = 1'b1;
        passes++;
        pass_blocks.push_back(pass_block);
        model.start_pass(32'(pass_block));
        last_pass_event = cycle;
        slot_idle_since = cycle;
      end
    end
    if (vif.sched_hold) pass_held = 1'b1;
    if (!pass_active && complete_cycle.size() > 0 && cycle - complete_cycle[0] > 400 &&
        cycle - last_pass_end > 400) begin
      error($sformatf("no pass started for block %0d", pending_blocks[0]));
      void'(complete_cycle.pop_front());
      void'(pending_blocks.pop_front());
    end
    if (pass_active && !slot_busy && next_active(pass_previous) < 0) end_pass();
    if (pass_active && !slot_busy && !vif.sched_hold && !pass_held &&
        cycle - slot_idle_since > 200) begin
      error($sformatf("pass over block %0d stalled after channel %0d", pass_block, pass_previous));
      slot_idle_since = cycle;
    end
  endfunction

  function void end_pass();
    int length;
    pass_active = 1'b0;
    last_pass_event = cycle;
    last_pass_end = cycle;
    if (pass_first) return;
    length = slot_idle_since - pass_start_cycle;
    if (!pass_held) begin
      measured_passes++;
      if (length > worst_pass) worst_pass = length;
      if (length > ML_CHANNELS * (ML_BLOCK_SAMPLES + ML_SLOT_OVERHEAD_MAX))
        error($sformatf("pass over block %0d took %0d cycles", pass_block, length));
    end
  endfunction

  function void measure_slot(int finish);
    int overhead = int'(finish - slot_start_cycle) - ML_BLOCK_SAMPLES;
    if (pass_held) return;
    measured_slots++;
    if (overhead > worst_overhead) worst_overhead = overhead;
    if (overhead > ML_SLOT_OVERHEAD_MAX)
      error($sformatf("slot of channel %0d took %0d cycles of overhead", slot_channel, overhead));
  endfunction

  // ENGINE STUB
  function void engine_stub();
    vif.eng_promoted   <= 1'b0;
    vif.eng_store_data <= {$urandom, $urandom, $urandom, $urandom};

    if (vif.eng_slot_start) slot_start();
    if (vif.eng_load_valid) slot_load();
    if (vif.eng_sample_valid) slot_sample();
    if (vif.eng_store_request) slot_store();

    if (drain_timer > 0) begin
      if (drain_timer == 1) vif.eng_drained <= 1'b1;
      drain_timer--;
    end

    if (slot_busy && !vif.eng_slot_start) begin
      if (int'(vif.eng_channel) != slot_channel || vif.eng_block != slot_info.block ||
          vif.eng_generation != slot_info.generation || vif.eng_activate != slot_info.activate ||
          vif.eng_pending != slot_info.pending || vif.eng_replaced != slot_info.replaced ||
          vif.eng_overrun != slot_info.overrun)
        error($sformatf("slot fields of channel %0d changed during the slot", slot_channel));
    end
  endfunction

  function void slot_start();
    int c = int'(vif.eng_channel);
    int want = next_active(pass_active ? pass_previous : ML_CHANNELS);
    if (slot_busy)
      error($sformatf("slot start of channel %0d before the store of channel %0d", c, slot_channel
            ));
    if (!pass_active) error($sformatf("slot start of channel %0d outside a pass", c));
    else if (c != want) error($sformatf("slot start of channel %0d, expected %0d", c, want));
    if (pass_active && !pass_first) measure_slot(cycle);
    if (pass_active && pass_first && pass_start_cycle != cycle - 1)
      error($sformatf("first slot %0d cycles after sched_pass_start", cycle - pass_start_cycle));
    pass_first = 1'b0;
    slot_busy = 1'b1;
    slot_channel = c;
    slot_start_cycle = cycle;
    load_next = 0;
    sample_next = 0;
    store_next = CTX_FIRST_DYNAMIC;
    slot_promote = 1'b0;
    slot_info = new();
    slot_info.channel = c;
    slot_cl_seen = 1'b0;
    slot_weil_seen = 1'b0;
    slot_weil_lane = '0;
    slot_info.block = vif.eng_block;
    slot_info.activate = vif.eng_activate;
    slot_info.pending = vif.eng_pending;
    slot_info.replaced = vif.eng_replaced;
    slot_info.overrun = vif.eng_overrun;
    slot_info.generation = vif.eng_generation;
    if (c >= ML_CHANNELS) return;
    model.cl_slot_entry(c, slot_info);
    if (pass_active && vif.eng_block != 32'(pass_block))
      error($sformatf("channel %0d slot block %0d, pass block %0d", c, vif.eng_block, pass_block));
    if (vif.eng_generation != model.generation[c] || vif.eng_activate != model.activate_due[c] ||
        vif.eng_pending != model.pending[c] || vif.eng_replaced != model.replaced[c] ||
        vif.eng_overrun != model.overrun_due[c])
      error($sformatf(
            "channel %0d slot flags generation %0d activate %0b pending %0b replaced %0b overrun %0b, model %0d %0b %0b %0b %0b",
            c,
            vif.eng_generation,
            vif.eng_activate,
            vif.eng_pending,
            vif.eng_replaced,
            vif.eng_overrun,
            model.generation[c],
            model.activate_due[c],
            model.pending[c],
            model.replaced[c],
            model.overrun_due[c]
            ));
    if (c == trace_channel)
      $display(
          "trace %0d: slot block %0d activate %0b pending %0b replaced %0b overrun %0b",
          cycle,
          vif.eng_block,
          vif.eng_activate,
          vif.eng_pending,
          vif.eng_replaced,
          vif.eng_overrun
      );
    if (vif.eng_activate) cover_activate++;
    if (vif.eng_overrun) cover_overrun++;
    slot_log_channel.push_back(c);
    slot_log_block.push_back(int'(vif.eng_block));
    slot_log_activate.push_back(vif.eng_activate);
    slot_log_overrun.push_back(vif.eng_overrun);
    model.activate_due[c] = 1'b0;
    model.overrun_due[c] = 1'b0;
    model.in_engine[c] = 1'b1;
    last_event[c] = cycle;
    vif.eng_drained <= 1'b0;
  endfunction

  // The CL entry comes in the cycle after the slot start, ahead of word 0.
  function void slot_cl_load();
    int c = slot_channel;
    ml_word_t want = '0;
    if (!slot_busy || load_next != 0 || slot_cl_seen) begin
      error($sformatf("CL entry load of channel %0d out of place", c));
      return;
    end
    slot_cl_seen = 1'b1;
    if (!slot_info.cl_valid) begin
      error($sformatf("CL entry sent with channel %0d, model has none", c));
      return;
    end
    want[CL_WORD_STATE_LSB+:ML_LFSR_BITS] = slot_info.cl_state;
    want[CL_WORD_COUNT_LSB+:CTX_COUNT0_BITS] = slot_info.cl_count;
    want[CL_WORD_EPOCH_LSB+:16] = slot_info.cl_epoch;
    want[CL_WORD_STATE1_LSB+:OVERLAY_BITS] = slot_info.cl_state1;
    if (vif.eng_load_data != want)
      error($sformatf("CL entry of channel %0d is %h, model %h", c, vif.eng_load_data, want));
    cover_cl_sent++;
  endfunction

  // The Weil lane comes once a slot before the samples, in bits 31:0.
  function void slot_weil_load();
    int c = slot_channel;
    if (!slot_busy || slot_weil_seen || sample_next != 0) begin
      error($sformatf("Weil lane load of channel %0d out of place", c));
      return;
    end
    slot_weil_seen = 1'b1;
    slot_weil_lane = vif.eng_load_data[31:0];
    cover_weil_loads++;
    if (c < ML_CHANNELS && slot_weil_lane != model.ctx[c].weil_lane)
      error($sformatf("Weil lane of channel %0d loaded %h, model %h", c, slot_weil_lane,
                      model.ctx[c].weil_lane));
  endfunction

  function void slot_load();
    int w = int'(vif.eng_load_index);
    int c = slot_channel;
    if (w == CTX_W_CL) begin
      slot_cl_load();
      return;
    end
    if (w == CTX_W_WEIL) begin
      slot_weil_load();
      return;
    end
    if (slot_busy && load_next == 0 && slot_info.cl_valid && !slot_cl_seen)
      error($sformatf("CL entry of channel %0d not sent", c));
    if (!slot_busy || load_next >= ML_CTX_WORDS) begin
      error("context load outside a slot");
      return;
    end
    if (w != load_next)
      error($sformatf("channel %0d loaded word %0d, expected %0d", c, w, load_next));
    if (c < ML_CHANNELS && vif.eng_load_data != model.ctx[c].pack(load_next))
      error($sformatf(
            "channel %0d word %0d loaded %h, model %h",
            c,
            load_next,
            vif.eng_load_data,
            model.ctx[c].pack(
                load_next
            )
            ));
    loaded[load_next] = vif.eng_load_data;
    if (load_next == CTX_W_CODE) begin
      slot_code_word_cycle = cycle;
      if (c < ML_CHANNELS && !slot_weil_seen &&
          model.engine.profiles[model.ctx[c].profile()].weil_mode())
        error($sformatf("word 5 of Weil channel %0d loaded before its Weil lane", c));
    end
    load_next++;

    if (load_next == CTX_W_NCO_PENDING + 1) begin
      bit [15:0] effective = loaded[CTX_W_NCO_PENDING][96+:16];
      bit [15:0] distance = slot_info.block[15:0] - effective;
      slot_promote = slot_info.pending && !distance[15];
      if (slot_promote) begin
        vif.eng_promoted <= 1'b1;
        cover_promoted++;
        if (distance != 0) cover_late++;
        if (slot_info.replaced) cover_replaced++;
        if (c < ML_CHANNELS) begin
          model.pending[c] = 1'b0;
          model.replaced[c] = 1'b0;
          last_event[c] = cycle;
        end
      end
    end

    if (load_next == ML_CTX_WORDS) begin
      bit [7:0] samples[ML_BLOCK_SAMPLES];
      ml_dump dumps[$];
      bit promoted;
      slot_result = new();
      for (int k = 0; k < ML_CTX_WORDS; k++) slot_result.unpack(k, loaded[k]);
      slot_result.weil_lane = c < ML_CHANNELS ? model.ctx[c].weil_lane : '0;
      block_samples(int'(slot_info.block), samples);
      promoted = model.engine.run_slot(slot_result, slot_info, samples, dumps);
      if (promoted != slot_promote)
        error($sformatf("channel %0d promotion decided differently", c));
    end
  endfunction

  function void slot_sample();
    int position;
    if (sample_next == 0 && slot_channel < ML_CHANNELS && !slot_weil_seen &&
        model.engine.profiles[model.ctx[slot_channel].profile()].weil_mode())
      error($sformatf("Weil lane of channel %0d not loaded before the samples", slot_channel));
    if (sample_next == 0 && cycle - slot_code_word_cycle < WeilPrimeCycles)
      error($sformatf("first sample of channel %0d %0d cycles after word 5", slot_channel,
                      cycle - slot_code_word_cycle));
    if (!slot_busy || load_next != ML_CTX_WORDS || sample_next >= ML_BLOCK_SAMPLES) begin
      error($sformatf(
            "sample outside the stream of a slot (loads %0d, samples %0d)", load_next, sample_next
            ));
      return;
    end
    position = int'(slot_info.block) * ML_BLOCK_SAMPLES + sample_next;
    if (int'(vif.eng_sample_index) != sample_next)
      error($sformatf(
            "channel %0d sample index %0d, expected %0d",
            slot_channel,
            vif.eng_sample_index,
            sample_next
            ));
    if (position < stream.size() && vif.eng_sample_data != stream[position])
      error($sformatf(
            "channel %0d block %0d sample %0d is %h, written %h",
            slot_channel,
            slot_info.block,
            sample_next,
            vif.eng_sample_data,
            stream[position]
            ));
    if (vif.eng_sample_last != (sample_next == ML_BLOCK_SAMPLES - 1))
      error($sformatf("eng_sample_last wrong at sample %0d", sample_next));
    sample_next++;
    if (sample_next == ML_BLOCK_SAMPLES) drain_timer = drain_delay;
  endfunction

  function void slot_store();
    int w = int'(vif.eng_store_index);
    int c = slot_channel;
    if (!slot_busy || sample_next != ML_BLOCK_SAMPLES || store_next >= ML_CTX_WORDS) begin
      error("store request outside the end of a slot");
      return;
    end
    if (!vif.eng_drained) error($sformatf("channel %0d store request before eng_drained", c));
    if (w != store_next)
      error($sformatf("channel %0d store of word %0d, expected %0d", c, w, store_next));
    vif.eng_store_data <= slot_result.pack(store_next);
    store_next++;
    if (store_next == ML_CTX_WORDS) begin
      if (c < ML_CHANNELS) begin
        for (int k = CTX_FIRST_DYNAMIC; k < ML_CTX_WORDS; k++)
        model.ctx[c].unpack(k, slot_result.pack(k));
        model.cl_slot_stored(c);
        model.slot_stored(c);
        last_event[c] = cycle;
      end
      slot_busy = 1'b0;
      pass_previous = c;
      slot_idle_since = cycle + 1;
      if (next_active(c) < 0) measure_slot(cycle + 1);
    end
  endfunction

  // SLEW STUB
  function void slew_stub();
    if (vif.slew_done) begin
      vif.slew_done <= 1'b0;
      vif.slew_busy <= 1'b0;
    end
    if (vif.slew_load_valid) begin
      if (slew_running || slew_load_next >= ML_CTX_WORDS)
        error("slew load while the slew engine is busy");
      else begin
        if (int'(vif.slew_load_index) != slew_load_next)
          error($sformatf("slew load of word %0d, expected %0d", vif.slew_load_index, slew_load_next
                ));
        slew_loaded[slew_load_next] = vif.slew_load_data;
        slew_load_next++;
      end
    end
    if (vif.slew_start) slew_begin();
    if (vif.slew_store_request) begin
      if (!slew_finishing || slew_store_next >= ML_CTX_WORDS)
        error("slew store request without slew_done");
      else begin
        if (int'(vif.slew_store_index) != slew_store_next)
          error($sformatf(
                "slew store of word %0d, expected %0d", vif.slew_store_index, slew_store_next));
        vif.slew_store_data <= slew_result.pack(slew_store_next);
        slew_store_next++;
        if (slew_cl) slew_margin = 1;
        else if (slew_store_next == ML_CTX_WORDS) slew_margin = 4;
      end
    end else begin
      vif.slew_store_data <= {$urandom, $urandom, $urandom, $urandom};
    end

    if (slew_running && !slew_finishing) begin
      if (slew_timer > 0) slew_timer--;
      else begin
        quiet = 1'b1;
        if (expected.size() == 0 && !host_presenting && !loop_presenting) begin
          vif.slew_done <= 1'b1;
          slew_finishing = 1'b1;
          slew_store_next = slew_cl ? CTX_W_CODE : CTX_FIRST_DYNAMIC;
          slew_margin = -1;
        end
      end
    end
    if (slew_finishing && slew_margin > 0) begin
      slew_margin--;
      if (slew_margin == 0) slew_end();
    end
  endfunction

  function void slew_begin();
    ml_profile p;
    if (slew_running) begin
      error("slew_start while the slew engine is busy");
      return;
    end
    if (slew_load_next != ML_CTX_WORDS)
      error($sformatf("slew_start after %0d loaded words", slew_load_next));
    slew_load_next = 0;
    slew_ch = int'(vif.slew_channel);
    slew_is_init = vif.slew_init;
    slew_arguments = vif.slew_args;
    slew_n = int'(vif.slew_count);
    slew_cl = vif.slew_init && vif.slew_count[CL_SLEW_FLAG_BIT];
    if (slew_ch >= ML_CHANNELS) begin
      error($sformatf("slew_start for channel %0d", slew_ch));
      slew_ch = 0;
    end
    // Words 3 to 9 of a channel that never ran INIT hold power-up contents,
    // and INIT overwrites all of them.
    for (int w = 0; w < ML_CTX_WORDS; w++)
    if ((known[slew_ch] || w < CTX_FIRST_DYNAMIC) && slew_loaded[w] != model.ctx[slew_ch].pack(w))
      error($sformatf(
            "slew load channel %0d word %0d is %h, model %h",
            slew_ch,
            w,
            slew_loaded[w],
            model.ctx[slew_ch].pack(
                w
            )
            ));
    slew_result = new();
    for (int w = 0; w < ML_CTX_WORDS; w++) slew_result.unpack(w, slew_loaded[w]);
    p = model.engine.profiles[slew_result.profile()];
    if (slew_cl && vif.slew_count[OverlayFlagBit]) begin
      bit [OVERLAY_BITS-1:0] state0;
      bit [OVERLAY_BITS-1:0] state1;
      int count;
      slew_n = slew_n & ((1 << OverlayFlagBit) - 1);
      ml_cgen_model::overlay_phase_state(slew_result, p, int'(slew_n), state0, state1, count);
      slew_result.set_overlay_state(state0, state1, count);
      slew_timer = int'(slew_n / ML_SLEW_CHIPS_PER_CYCLE) + $urandom_range(slew_extra_max, 2);
      cover_overlay_runs++;
    end else if (slew_cl) begin
      slew_n = slew_n & ((1 << CL_SLEW_FLAG_BIT) - 1);
      ml_cgen_model::cl_run(slew_result, p, slew_n);
      slew_timer = int'(slew_n / ML_SLEW_CHIPS_PER_CYCLE) + $urandom_range(slew_extra_max, 2);
      cover_cl_runs++;
    end else if (slew_is_init) begin
      bit [31:0] arguments[3];
      for (int k = 0; k < 3; k++) arguments[k] = slew_arguments[32*k+:32];
      ml_cgen_model::init(slew_result, p, band, slew_ch, arguments);
      slew_timer = $urandom_range(slew_extra_max, 2);
      cover_inits++;
    end else begin
      ml_cgen_model::slew(slew_result, p, slew_n);
      slew_timer = int'(slew_n / ML_SLEW_CHIPS_PER_CYCLE) + $urandom_range(slew_extra_max, 2);
      cover_slews++;
    end
    slew_running   = 1'b1;
    slew_finishing = 1'b0;
    vif.slew_busy <= 1'b1;
  endfunction

  function void slew_end();
    int c = slew_ch;
    if (slew_cl) begin
      if (!model.slew_busy || !model.slew_cl || model.slew_channel != c)
        error($sformatf("slew engine ran a CL state on channel %0d, model does not", c));
      else if (model.slew_overlay && slew_n != model.cl_phase)
        error($sformatf("overlay run of %0d clocks, model bit %0d", slew_n, model.cl_phase));
      else if (!model.slew_overlay && slew_n != model.cl_phase * CL_PHASE_CHIPS)
        error($sformatf("CL run of %0d chips, model phase %0d", slew_n, model.cl_phase));
      model.finish_slew();
      if (model.cl_state == CL_WAITING &&
          (model.cl_lfsr != slew_result.lfsr[0] || model.cl_count != slew_result.count[0]))
        error($sformatf(
              "CL state of channel %0d (profile %0d, %0d chips) is %h count %0d, model %h count %0d",
              c, slew_result.profile(), slew_n, slew_result.lfsr[0], slew_result.count[0],
              model.cl_lfsr, model.cl_count));
      if (model.cl_state == CL_WAITING && model.cl_is_overlay &&
          model.cl_overlay1 != slew_result.overlay_state(1))
        error($sformatf("overlay state 1 of channel %0d differs from the model", c));
      slew_running = 1'b0;
      slew_finishing = 1'b0;
      quiet = 1'b0;
      last_event[c] = cycle;
      return;
    end
    if (!model.slew_busy || model.slew_channel != c || model.slew_init != slew_is_init)
      error($sformatf(
            "slew engine ran %s on channel %0d, model expects %s on channel %0d (busy %0b)",
            slew_is_init ? "INIT" : "SLEW",
            c,
            model.slew_init ? "INIT" : "SLEW",
            model.slew_channel,
            model.slew_busy
            ));
    else if (slew_is_init && slew_arguments != {model.slew_args[2], model.slew_args[1], model.slew_args[0]})
      error($sformatf("INIT arguments %h on channel %0d", slew_arguments, c));
    else if (!slew_is_init && slew_n != (model.slew_count & 32'hFF_FFFF))
      error($sformatf("SLEW count %0d on channel %0d, model %0d", slew_n, c, model.slew_count));
    model.finish_slew();
    if (slew_is_init) known[c] = 1'b1;
    for (int w = CTX_FIRST_DYNAMIC; w < ML_CTX_WORDS; w++)
    if (model.ctx[c].pack(w) != slew_result.pack(w))
      error($sformatf("slew result word %0d of channel %0d differs from the model", w, c));
    for (int w = CTX_FIRST_DYNAMIC; w < ML_CTX_WORDS; w++)
    model.ctx[c].unpack(w, slew_result.pack(w));
    slew_running = 1'b0;
    slew_finishing = 1'b0;
    quiet = 1'b0;
    last_event[c] = cycle;
  endfunction

  // RESULTS
  function void results();
    bit host_left = vif.host_result_valid;
    bit loop_left = vif.loop_result_valid;
    while (host_left || loop_left) begin
      ml_command head;
      bit [RESULT_BITS-1:0] observed;
      bit [RESULT_BITS-1:0] want;
      if (expected.size() == 0) begin
        error($sformatf("%s result without a command", host_left ? "host" : "loop"));
        return;
      end
      head = expected.pop_front();
      if (head.source && !loop_left || !head.source && !host_left) begin
        error($sformatf(
              "result order: %s result while the %s command (op %0d channel %0d) is first",
              head.source ? "host" : "loop",
              head.source ? "loop" : "host",
              head.op,
              head.channel
              ));
        return;
      end
      if (head.source) begin
        observed  = vif.loop_result_data;
        loop_left = 1'b0;
        loop_outstanding--;
      end else begin
        observed  = vif.host_result_data;
        host_left = 1'b0;
        host_outstanding--;
      end
      want = model.command(head);
      if (head.channel == trace_channel)
        $display(
            "trace %0d: %s op %0d lane %0d data %h gen %0d: status %0d, state %0d, CH_STATUS %h",
            cycle,
            head.source ? "loop" : "host",
            head.op,
            head.lane,
            head.data,
            head.generation,
            want[RESULT_STATUS_LSB+:3],
            model.state[head.channel],
            model.status_word(
                head.channel
            )
        );
      if (observed != want)
        error($sformatf(
              "%s op %0d channel %0d lane %0d data %h: result %h (status %0d data %h), model %h (status %0d data %h)",
              head.source ? "loop" : "host",
              head.op,
              head.channel,
              head.lane,
              head.data,
              observed,
              observed[RESULT_STATUS_LSB+:3],
              observed[31:0],
              want,
              want[RESULT_STATUS_LSB+:3],
              want[31:0]
              ));
      cover_status[want[RESULT_STATUS_LSB+:3]]++;
      if (head.op == CMD_CL_PHASE && want[RESULT_STATUS_LSB+:3] == CMD_BUSY) cover_cl_busy++;
      cover_op[head.op]++;
      if (want[RESULT_STATUS_LSB+:3] == CMD_STALE) cover_stale++;
      if (head.channel < ML_CHANNELS) begin
        last_event[head.channel] = cycle;
        if (want[RESULT_STATUS_LSB+:3] == CMD_OK && model.state[head.channel] == RUN_PARKING) begin
          if (model.disable_pending[head.channel]) cover_disable_parking++;
          else cover_parking++;
        end
      end
      last_result_cycle = cycle;
    end
  endfunction

  function void accepts();
    bit loop_accept = vif.loop_cmd_valid && vif.loop_cmd_ready;
    bit host_accept = vif.host_cmd_valid && vif.host_cmd_ready;
    bit host_blocked = vif.host_cmd_valid && !vif.host_cmd_ready;
    if (loop_accept) begin
      ml_command cmd = new();
      cmd.from_word(vif.loop_cmd_data);
      expected.push_back(cmd);
      loop_outstanding++;
      loop_presenting = 1'b0;
      loop_wait = 0;
      if (host_blocked) cover_loop_host_full++;
    end
    if (host_accept) begin
      ml_command cmd = new();
      cmd.from_word(vif.host_cmd_data);
      expected.push_back(cmd);
      host_presenting = 1'b0;
      host_outstanding++;
      if (host_outstanding > host_most) host_most = host_outstanding;
      if (host_outstanding > CMD_QUEUE_HOST + 1)
        error($sformatf(
              "%0d host commands taken, the host part holds %0d", host_outstanding, CMD_QUEUE_HOST
              ));
    end
    if (vif.loop_cmd_valid && vif.host_cmd_valid && loop_together) begin
      if (host_accept && !loop_accept && loop_outstanding == 0)
        error("host command queued ahead of a loop command presented in the same cycle");
      if (loop_accept) cover_pairs++;
    end
    if (loop_accept || host_accept) last_accept_cycle = cycle;
    if (host_blocked) cover_host_full++;
    if (vif.loop_cmd_valid && !loop_accept && host_blocked && loop_outstanding == 0) begin
      loop_wait++;
      if (loop_wait == 8) error("loop command kept out while the host part of the queue is full");
    end
    if (expected.size() > 0 && cycle - last_result_cycle > 4000 && cycle - last_accept_cycle > 4000 &&
        !vif.sched_hold) begin
      error($sformatf("no result for %0d queued commands", expected.size()));
      last_result_cycle = cycle;
    end
  endfunction

  function void drive_commands();
    if (host_gap > 0) host_gap--;
    if (loop_gap > 0) loop_gap--;
    loop_together = loop_together && loop_presenting;
    if (!host_presenting && !loop_presenting && pair_host.size() > 0 && safe()) begin
      host_current = pair_host.pop_front();
      loop_current = pair_loop.pop_front();
      host_presenting = 1'b1;
      loop_presenting = 1'b1;
      loop_together = 1'b1;
    end
    if (!host_presenting && host_queue.size() > 0 && host_gap == 0 && safe()) begin
      host_current = host_queue.pop_front();
      host_presenting = 1'b1;
      host_gap = burst ? 0 : $urandom_range(4);
    end
    if (!loop_presenting && loop_queue.size() > 0 && loop_gap == 0 && safe()) begin
      loop_current = loop_queue.pop_front();
      loop_presenting = 1'b1;
      loop_gap = $urandom_range(6);
    end
    vif.host_cmd_valid <= host_presenting;
    vif.host_cmd_data <= host_presenting ? host_current : CMD_BITS'({$urandom, $urandom, $urandom, $urandom});
    vif.loop_cmd_valid <= loop_presenting;
    vif.loop_cmd_data <= loop_presenting ? loop_current : CMD_BITS'({$urandom, $urandom, $urandom, $urandom});
  endfunction

  // STATUS
  function void status_probe();
    ml_sched_status_check check = new();
    int next;
    check.cycle = cycle;
    check.channel = status_pipe[1];
    // The CL entry is taken over when the request starts, before its result.
    foreach (expected[i])
    if (expected[i].op == CMD_CL_PHASE || expected[i].op == CMD_OVERLAY) last_cl_pending = cycle;
    check.observed = vif.status_word;
    check.expected = model.status_word(status_pipe[1]);
    checks.push_back(check);
    if (probe_channel >= 0 && status_pipe[1] == probe_channel)
      probe_seen.push_back(vif.status_word);
    while (checks.size() > 0 && checks[0].cycle + guard < cycle) begin
      ml_sched_status_check old = checks.pop_front();
      if (last_event[old.channel] >= old.cycle - guard || last_pass_event >= old.cycle - guard ||
          slew_running && slew_ch == old.channel || last_cl_pending >= old.cycle - guard)
        continue;
      status_compared++;
      if (old.observed != old.expected)
        error($sformatf(
              "CH_STATUS of channel %0d is %h, model %h", old.channel, old.observed, old.expected));
    end
    next = probe_channel >= 0 ? probe_channel : $urandom_range(ML_CHANNELS - 1);
    status_pipe[1] = status_pipe[0];
    status_pipe[0] = next;
    vif.status_channel <= 5'(next);
  endfunction

  // The lock is registered, so it is compared only away from every state change.
  function void weil_lock_check();
    foreach (last_event[c]) if (cycle - last_event[c] <= guard) return;
    weil_busy_compared++;
    if (vif.sched_weil_busy) weil_busy_seen++;
    if (vif.sched_weil_busy != model.weil_busy())
      error($sformatf("sched_weil_busy %0d, model %0d", vif.sched_weil_busy, model.weil_busy()));
  endfunction

  function void counters();
    if (vif.sched_reject_event) reject_pulses++;
    if (vif.sched_overrun_event) overrun_pulses++;
    if (vif.sched_entry_late_event) late_pulses++;
    if (cycle - last_result_cycle <= guard || cycle - last_drop_cycle <= guard) return;
    weil_lock_check();

    counters_compared++;
    if (vif.sched_cmd_status != model.last_status)
      error($sformatf("CMD_STATUS %h, model %h", vif.sched_cmd_status, model.last_status));
    if (vif.sched_reject_count != model.rejects || reject_pulses != int'(model.rejects))
      error($sformatf(
            "rejects %0d (%0d pulses), model %0d",
            vif.sched_reject_count,
            reject_pulses,
            model.rejects
            ));
    if (vif.sched_stale_count != model.stale_drops)
      error($sformatf("stale count %0d, model %0d", vif.sched_stale_count, model.stale_drops));
    if (vif.sched_overrun_count != model.overruns || overrun_pulses != int'(model.overruns))
      error($sformatf(
            "overruns %0d (%0d pulses), model %0d",
            vif.sched_overrun_count,
            overrun_pulses,
            model.overruns
            ));
  endfunction

  // Every event must carry a new generation, and at the end the last event of
  // each channel must carry the model's generation.
  function void generation_monitor();
    int c;
    if (!vif.chan_event_valid) return;
    c = int'(vif.chan_event_channel);
    generation_events++;
    if (c >= ML_CHANNELS) begin
      error($sformatf("generation event for channel %0d", c));
      return;
    end
    if (vif.chan_event_generation == event_generation[c])
      error($sformatf("channel %0d generation event without a change (%0d)", c,
                      vif.chan_event_generation));
    event_generation[c] = vif.chan_event_generation;
  endfunction

  function void finish();
    for (int c = 0; c < ML_CHANNELS; c++) begin
      if (event_generation[c] != model.generation[c])
        error($sformatf("channel %0d last generation event %0d, model generation %0d", c,
                        event_generation[c], model.generation[c]));
    end
    $display("sched: %0d generation events", generation_events);
    if (expected.size() != 0)
      error($sformatf("%0d commands without a result at the end", expected.size()));
    if (late_pulses != int'(model.entry_late_events))
      error($sformatf("%0d entry late pulses, model %0d", late_pulses, model.entry_late_events));
    if (slew_running) error("slew still running at the end");
    $display(
        "sched: %0d passes, %0d slots measured, worst slot overhead %0d cycles, worst pass %0d cycles (drain %0d)",
        passes, measured_slots, worst_overhead, worst_pass, drain_delay);
    $display(
        "sched: %0d commands executed, %0d rejects, %0d stale, %0d overruns, %0d promotions (%0d late, %0d replaced), %0d activations",
        model.executed, model.rejects, model.stale_drops, model.overruns, cover_promoted,
        cover_late, cover_replaced, cover_activate);
    $display(
        "sched: statuses OK %0d BAD_STATE %0d BAD_VALUE %0d BUSY %0d STALE %0d UNSUPPORTED %0d",
        cover_status[0], cover_status[1], cover_status[2], cover_status[3], cover_status[4],
        cover_status[5]);
    $display(
        "sched: %0d parks and %0d disables in a slot, %0d same-cycle pairs, %0d loop commands taken while the host part was full, %0d INIT, %0d SLEW",
        cover_parking, cover_disable_parking, cover_pairs, cover_loop_host_full, cover_inits,
        cover_slews);
    $display("sched: %0d CL states computed, %0d CL entries sent, %0d CL requests busy", cover_cl_runs,
             cover_cl_sent, cover_cl_busy);
    $display("sched: %0d overlay states computed, %0d Weil lanes loaded", cover_overlay_runs,
             cover_weil_loads);
    $display("sched: %0d entry late pulses, sched_weil_busy high in %0d of %0d comparisons",
             late_pulses, weil_busy_seen, weil_busy_compared);
    $display("sched: %0d CH_STATUS and %0d counter comparisons, at most %0d host commands waiting",
             status_compared, counters_compared, host_most);
    if (status_compared == 0 || counters_compared == 0) error("status or counters never compared");
    if (errors > max_errors) $display("sched: %0d errors, the first %0d shown", errors, max_errors);
  endfunction
endclass
