class ml_corr_l1c_driver extends ml_corr_driver;
  localparam int WeilPrimeCycles = 14;
  bit [OVERLAY_BITS-1:0] cl_state1;  // overlay LFSR 1 of the entry sent with the next slot
  ml_ctx last_expected;  // the model's context after the last slot
  bit follow_model;  // keep the model's words after a mismatch, so one error does not spread

  function new(virtual ml_eng_if eng_if, int band_index, ml_corr_scoreboard board);
    super.new(eng_if, band_index, board);
  endfunction

  // TABLE PAGE
  // One access on the unit register bus, answered within ML_UREG_TIMEOUT
  // cycles and compared with the model's table page.
  int table_accesses;
  int table_refusals;
  int table_slowest;
  semaphore table_port = new(1);

  task table_access(bit write, bit [15:0] offset, bit [31:0] data, bit busy);
    bit [31:0] want_data;
    bit want_okay;
    int cycles = 0;
    table_port.get(1);
    vif.table_busy <= busy;
    @(posedge vif.clk);
    want_okay = model.code_table.access(write, offset, data, busy, want_data);
    vif.table_reg_request <= 1'b1;
    vif.ureg_write <= write;
    vif.ureg_address <= REG_TABLE_BASE + offset;
    vif.ureg_write_data <= write ? data : $urandom;
    @(posedge vif.clk);
    vif.table_reg_request <= 1'b0;
    vif.ureg_write <= 1'($urandom);
    vif.ureg_address <= 16'($urandom);
    vif.ureg_write_data <= $urandom;
    while (!vif.table_reg_done && cycles < ML_UREG_TIMEOUT + 8) begin
      @(posedge vif.clk);
      cycles++;
    end
    table_accesses++;
    if (cycles > table_slowest) table_slowest = cycles;
    if (!want_okay) table_refusals++;
    if (!vif.table_reg_done || cycles > ML_UREG_TIMEOUT)
      scoreboard.error($sformatf("table %s at +%h: no answer within %0d cycles",
                                 write ? "write" : "read", offset, ML_UREG_TIMEOUT));
    else if (vif.table_reg_error != !want_okay ||
             (!write && want_okay && vif.table_reg_read_data != want_data))
      scoreboard.error($sformatf(
                       "table %s at +%h busy %0d: error %0d data %h, model error %0d data %h",
                       write ? "write" : "read",
                       offset,
                       busy,
                       vif.table_reg_error,
                       vif.table_reg_read_data,
                       !want_okay,
                       want_data
                       ));
    @(posedge vif.clk);
    table_port.put(1);
  endtask

  // Loads the whole table as firmware does, then reads it back
  task load_table(bit [31:0] image[TABLE_WORDS]);
    table_access(1'b1, TABLE_INDEX_OFFSET, 32'h0, 1'b0);
    for (int i = 0; i < TABLE_WORDS; i++) table_access(1'b1, TABLE_DATA_OFFSET, image[i], 1'b0);
    for (int i = 0; i < TABLE_WORDS; i++) table_access(1'b0, TABLE_DATA_OFFSET, 0, 1'b0);
    foreach (image[i])
    if (model.code_table.words[i] != image[i]) scoreboard.error("model table differs from the image");
  endtask

  // Random page accesses while Weil channels run, so every write is refused
  task table_traffic(int accesses);
    bit [15:0] offsets[5] = '{
        TABLE_INDEX_OFFSET, TABLE_DATA_OFFSET, TABLE_DATA_OFFSET, TABLE_STATUS_OFFSET, 16'h000C
    };
    for (int n = 0; n < accesses; n++) begin
      bit [15:0] offset = offsets[$urandom_range(4)];
      bit write = $urandom_range(3) == 0;
      bit [31:0] data = $urandom;
      if (offset == TABLE_INDEX_OFFSET && write) data = $urandom_range(TABLE_WORDS - 1);
      table_access(write, offset, data, 1'b1);
      repeat ($urandom_range(300)) @(posedge vif.clk);
    end
  endtask

  // ONE SLOT
  // As the base driver, with the Weil lane and an overlay entry among the loads.
  task run_weil_slot(ml_corr_channel ch, bit [31:0] block, bit [7:0] samples[ML_BLOCK_SAMPLES]);
    ml_ctx expected = ch.ctx.copy();
    ml_slot_info slot = new();
    ml_dump dumps[$];
    ml_word_t stored[10];
    bit promoted;
    int unsigned pulses_before;
    int unsigned stores_before;
    int wait_cycles;
    int since_code_word;  // cycle on the load port, counted from the cycle of word 5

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
    slot.cl_state1 = cl_state1;
    model.latch_armed = 1'b0;
    promoted = model.run_slot(expected, slot, samples, dumps);
    foreach (dumps[i]) scoreboard.expect_dump(dumps[i]);
    last_expected = expected;

    // Slot start, entry, Weil lane and words
    pulses_before = vif.promoted_pulses;
    vif.eng_slot_start <= 1'b1;
    vif.eng_channel <= 5'(ch.index);
    vif.eng_block <= block;
    vif.eng_activate <= slot.activate;
    vif.eng_pending <= slot.pending;
    vif.eng_replaced <= slot.replaced;
    vif.eng_overrun <= slot.overrun;
    vif.eng_generation <= slot.generation;
    vif.latch_armed <= 1'b0;
    @(posedge vif.clk);
    vif.eng_slot_start <= 1'b0;
    if (cl_valid) begin
      ml_word_t entry = '0;
      entry[CL_WORD_STATE_LSB+:ML_LFSR_BITS] = cl_state;
      entry[CL_WORD_COUNT_LSB+:CTX_COUNT0_BITS] = cl_count;
      entry[CL_WORD_EPOCH_LSB+:16] = cl_epoch;
      entry[CL_WORD_STATE1_LSB+:OVERLAY_BITS] = cl_state1;
      vif.eng_load_valid <= 1'b1;
      vif.eng_load_index <= 4'(CTX_W_CL);
      vif.eng_load_data  <= entry;
      @(posedge vif.clk);
    end
    vif.eng_load_valid <= 1'b1;
    vif.eng_load_index <= 4'(CTX_W_WEIL);
    vif.eng_load_data  <= {{96{1'b0}}, ch.ctx.weil_lane};
    @(posedge vif.clk);
    for (int w = 0; w < ML_CTX_WORDS; w++) begin
      vif.eng_load_valid <= 1'b0;
      if (w > CTX_W_CODE) since_code_word++;
      while ($urandom_range(99) < idle_percent) begin
        @(posedge vif.clk);
        if (w > CTX_W_CODE) since_code_word++;
      end
      vif.eng_load_valid <= 1'b1;
      vif.eng_load_index <= 4'(w);
      vif.eng_load_data  <= ch.ctx.pack(w);
      @(posedge vif.clk);
    end
    vif.eng_load_valid <= 1'b0;

    // The Weil prime needs the first sample 14 cycles after word 5 at the earliest.
    since_code_word++;
    while (since_code_word < WeilPrimeCycles || $urandom_range(99) < idle_percent) begin
      @(posedge vif.clk);
      since_code_word++;
    end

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

    // Stores of words 3 to 9, the last straight off the port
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
                           " (profile %0d activate %0d pending %0d entry %0d)",
                           ch.ctx.profile(),
                           slot.activate,
                           slot.pending,
                           slot.cl_valid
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

    // Scheduler bookkeeping, following the engine
    for (int w = CTX_FIRST_DYNAMIC; w < ML_CTX_WORDS; w++)
    ch.ctx.unpack(w, follow_model ? expected.pack(w) : stored[w]);
    if (follow_model ? promoted : vif.promoted_pulses != pulses_before) begin
      ch.pending  = 1'b0;
      ch.replaced = 1'b0;
    end
    ch.activate_due = 1'b0;
    ch.overrun_due  = 1'b0;
  endtask
endclass
