class ml_corr_driver;
  virtual ml_eng_if vif;
  ml_engine_model model;
  ml_corr_scoreboard scoreboard;
  int band;
  int idle_percent = 20;  // idle cycles between samples and loads
  int drain_limit = 400;

  // MEASUREMENT LATCH
  // The latch inputs are driven at slot start and scrambled after it when
  // latch_noise is set, because the engine must sample them only there.
  bit latch_armed;
  bit [31:0] latch_block;
  int latch_position;
  bit latch_noise;
  int captures_checked;
  int captures_at_first;
  int captures_at_last;

  // CL ENTRY SENT WITH THE NEXT SLOT
  bit cl_valid;
  bit [15:0] cl_epoch;
  bit [ML_LFSR_BITS-1:0] cl_state;
  bit [19:0] cl_count;

  function new(virtual ml_eng_if eng_if, int band_index, ml_corr_scoreboard board);
    vif = eng_if;
    band = band_index;
    scoreboard = board;
    model = new(band_index);
  endfunction

  task idle();
    while ($urandom_range(99) < idle_percent) @(posedge vif.clk);
  endtask

  task reset_outputs();
    vif.eng_slot_start <= 1'b0;
    vif.eng_load_valid <= 1'b0;
    vif.eng_sample_valid <= 1'b0;
    vif.eng_sample_last <= 1'b0;
    vif.eng_store_request <= 1'b0;
    vif.eng_channel <= '0;
    vif.eng_block <= '0;
    vif.eng_activate <= 1'b0;
    vif.eng_pending <= 1'b0;
    vif.eng_replaced <= 1'b0;
    vif.eng_overrun <= 1'b0;
    vif.eng_generation <= '0;
    vif.eng_load_index <= '0;
    vif.eng_load_data <= '0;
    vif.eng_sample_data <= '0;
    vif.eng_sample_index <= '0;
    vif.eng_store_index <= '0;
    vif.latch_armed <= 1'b0;
    vif.latch_block <= '0;
    vif.latch_position <= '0;
  endtask

  // Captures of the slot against the model's
  function void check_captures(ml_corr_channel ch, bit [31:0] block);
    while (model.captures.size() > 0 || vif.capture_queue.size() > 0) begin
      if (model.captures.size() == 0) begin
        scoreboard.error($sformatf(
                         "channel %0d block %0d: unexpected capture %h",
                         ch.index,
                         block,
                         vif.capture_queue.pop_front()
                         ));
      end else if (vif.capture_queue.size() == 0) begin
        ml_capture missing = model.captures.pop_front();
        scoreboard.error(
            $sformatf(
            "channel %0d block %0d: capture at %0d missing", ch.index, block, missing.position));
      end else begin
        ml_capture capture = model.captures.pop_front();
        bit [136:0] seen = vif.capture_queue.pop_front();
        bit [136:0] due = {5'(capture.channel), capture.generation, capture.data};
        if (seen != due)
          scoreboard.error($sformatf(
                           "channel %0d block %0d position %0d: capture %h, expected %h",
                           ch.index,
                           block,
                           capture.position,
                           seen,
                           due
                           ));
        captures_checked++;
        if (capture.position == 0) captures_at_first++;
        if (capture.position == ML_BLOCK_SAMPLES - 1) captures_at_last++;
      end
    end
  endfunction

  // Dumps seen so far go to the scoreboard in order
  function void collect_dumps();
    while (vif.dump_queue.size() > 0)
    scoreboard.check_dump(vif.dump_queue.pop_front(), vif.dump_raw_queue.pop_front());
  endfunction

  // ONE SLOT
  // The model runs first on a copy of the scheduler's context, then the
  // engine is driven and its stores replace the scheduler's copy.
  task run_slot(ml_corr_channel ch, bit [31:0] block, bit [7:0] samples[ML_BLOCK_SAMPLES]);
    ml_ctx expected = ch.ctx.copy();
    ml_slot_info slot = new();
    ml_dump dumps[$];
    ml_word_t stored[10];
    bit promoted;
    int unsigned pulses_before;
    int unsigned stores_before;
    int wait_cycles;

    slot.channel = ch.index;
    slot.block = block;
    slot.activate = ch.activate_due;
    slot.pending = ch.pending;
    slot.replaced = ch.replaced;
    slot.overrun = ch.overrun_due;
    slot.generation = ch.generation;
    slot.cl_valid = cl_valid;
    slot.cl_epoch = cl_epoch;
    slot.cl_state = cl_state;
    slot.cl_count = cl_count;
    model.latch_armed = latch_armed;
    model.latch_block = latch_block;
    model.latch_position = latch_position;
    promoted = model.run_slot(expected, slot, samples, dumps);
    foreach (dumps[i]) scoreboard.expect_dump(dumps[i]);

    // Slot start and loads
    pulses_before = vif.promoted_pulses;
    vif.eng_slot_start <= 1'b1;
    vif.eng_channel <= 5'(ch.index);
    vif.eng_block <= block;
    vif.eng_activate <= slot.activate;
    vif.eng_pending <= slot.pending;
    vif.eng_replaced <= slot.replaced;
    vif.eng_overrun <= slot.overrun;
    vif.eng_generation <= slot.generation;
    vif.latch_armed <= latch_armed;
    vif.latch_block <= latch_block;
    vif.latch_position <= 9'(latch_position);
    @(posedge vif.clk);
    vif.eng_slot_start <= 1'b0;
    if (latch_noise) begin
      vif.latch_armed <= 1'($urandom);
      vif.latch_block <= $urandom_range(1) != 0 ? block : $urandom;
      vif.latch_position <= 9'($urandom);
    end
    if (cl_valid) begin
      ml_word_t entry = '0;
      entry[CL_WORD_STATE_LSB+:ML_LFSR_BITS] = cl_state;
      entry[CL_WORD_COUNT_LSB+:CTX_COUNT0_BITS] = cl_count;
      entry[CL_WORD_EPOCH_LSB+:16] = cl_epoch;
      vif.eng_load_valid <= 1'b1;
      vif.eng_load_index <= 4'(CTX_W_CL);
      vif.eng_load_data  <= entry;
      @(posedge vif.clk);
    end
    for (int w = 0; w < ML_CTX_WORDS; w++) begin
      vif.eng_load_valid <= 1'b0;
      idle();
      vif.eng_load_valid <= 1'b1;
      vif.eng_load_index <= 4'(w);
      vif.eng_load_data  <= ch.ctx.pack(w);
      @(posedge vif.clk);
    end
    vif.eng_load_valid <= 1'b0;

    // Samples
    for (int n = 0; n < ML_BLOCK_SAMPLES; n++) begin
      vif.eng_sample_valid <= 1'b0;
      idle();
      vif.eng_sample_valid <= 1'b1;
      vif.eng_sample_data  <= samples[n];
      vif.eng_sample_index <= 9'(n);
      vif.eng_sample_last  <= (n == ML_BLOCK_SAMPLES - 1);
      @(posedge vif.clk);
    end
    vif.eng_sample_valid <= 1'b0;
    vif.eng_sample_last  <= 1'b0;

    // Drain
    wait_cycles = 0;
    do begin
      @(posedge vif.clk);
      wait_cycles++;
    end while (!vif.eng_drained && wait_cycles < drain_limit);
    if (!vif.eng_drained)
      scoreboard.error($sformatf("channel %0d block %0d: eng_drained not seen", ch.index, block));

    // Stores of words 3 to 9. The last word is read straight off the port in
    // its data cycle, so that the next slot can start in that cycle.
    stores_before = vif.stored_count;
    for (int w = CTX_FIRST_DYNAMIC; w < ML_CTX_WORDS; w++) begin
      if (w != CTX_FIRST_DYNAMIC && $urandom_range(99) < idle_percent) begin
        vif.eng_store_request <= 1'b0;
        @(posedge vif.clk);
      end
      vif.eng_store_request <= 1'b1;
      vif.eng_store_index   <= 4'(w);
      @(posedge vif.clk);
    end
    vif.eng_store_request <= 1'b0;
    @(negedge vif.clk);
    if (vif.stored_count - stores_before != ML_CTX_WORDS - CTX_FIRST_DYNAMIC - 1)
      scoreboard.error("store monitor count");
    for (int w = CTX_FIRST_DYNAMIC; w < ML_CTX_WORDS - 1; w++) stored[w] = vif.stored_word[w];
    stored[ML_CTX_WORDS-1] = vif.eng_store_data;
    scoreboard.check_words(ch.index, block, expected, stored, $sformatf(
                           " (activate %0d pending %0d replaced %0d overrun %0d)",
                           slot.activate,
                           slot.pending,
                           slot.replaced,
                           slot.overrun
                           ));

    if (vif.promoted_pulses - pulses_before != 32'(promoted))
      scoreboard.error($sformatf(
                       "channel %0d block %0d: %0d eng_promoted pulses, expected %0d",
                       ch.index,
                       block,
                       vif.promoted_pulses - pulses_before,
                       promoted
                       ));
    if (vif.beat_errors != 0) scoreboard.error("dump beats out of order");
    collect_dumps();
    check_captures(ch, block);

    // Scheduler bookkeeping, following the engine
    for (int w = CTX_FIRST_DYNAMIC; w < ML_CTX_WORDS; w++) ch.ctx.unpack(w, stored[w]);
    if (vif.promoted_pulses != pulses_before) begin
      ch.pending  = 1'b0;
      ch.replaced = 1'b0;
    end
    ch.activate_due = 1'b0;
    ch.overrun_due  = 1'b0;
  endtask

  // Lets the last dumps drain
  task finish();
    repeat (50) @(posedge vif.clk);
    collect_dumps();
  endtask
endclass
