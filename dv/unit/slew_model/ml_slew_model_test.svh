class ml_slew_model_test;
  virtual ml_slew_if vif;
  int band;
  int unsigned seed;
  int errors;
  int operations;
  int words_checked;
  ml_profile profiles[ML_PROFILES];
  ml_ctx contexts[ML_CHANNELS];

  function new(virtual ml_slew_if slew_if, int band_index, int unsigned test_seed);
    bit [ML_PROFILES*PBUS_BITS-1:0] bus;
    vif  = slew_if;
    band = band_index;
    seed = test_seed;
    for (int p = 0; p < ML_PROFILES; p++) begin
      profiles[p] = ml_test_profiles::by_index(p);
      bus[PBUS_BITS*p+:PBUS_BITS] = profiles[p].to_bus();
    end
    vif.profile_bus <= bus;
    for (int c = 0; c < ML_CHANNELS; c++) contexts[c] = new();
  endfunction

  function void error(string message);
    errors++;
    if (errors <= 30) $display("ERROR: seed %0d: %s", seed, message);
  endfunction

  task reset_outputs();
    vif.slew_load_valid <= 1'b0;
    vif.slew_load_index <= '0;
    vif.slew_load_data <= '0;
    vif.slew_start <= 1'b0;
    vif.slew_init <= 1'b0;
    vif.slew_channel <= '0;
    vif.slew_count <= '0;
    vif.slew_args <= '0;
    vif.slew_store_request <= 1'b0;
    vif.slew_store_index <= '0;
  endtask

  // Configuration of a parked channel, with garbage in the engine words
  function void configure(int channel, int profile_index);
    ml_ctx c = contexts[channel];
    int d;
    do d = $urandom_range(1, ML_DUMP_MS_MAX); while (!profiles[profile_index].dump_period_legal(d));
    c.set_cfg(profile_index, d, $urandom_range(8), $urandom_range(255), 1'($urandom_range(1)));
    for (int l = 4; l < 8; l++) c.lane[l] = $urandom & 32'h1FFF_1FFF;
    c.lane[CTX_LANE_INIT0] = 32'(ml_test_profiles::random_init(profile_index, 0));
    c.lane[CTX_LANE_INIT1] = 32'(ml_test_profiles::random_init(profile_index, 1));
    c.lane[CTX_LANE_INIT2] = 32'(ml_test_profiles::random_init(profile_index, 2));
    c.lane[CTX_LANE_PEND_CARRIER] = $urandom;
    c.lane[CTX_LANE_PEND_CODE] = $urandom;
    c.lane[CTX_LANE_PEND_BLOCK] = $urandom & 32'hFFFF;
    for (int w = CTX_FIRST_DYNAMIC; w < ML_CTX_WORDS; w++) begin
      ml_word_t word = {$urandom, $urandom, $urandom, $urandom};
      if (w == CTX_W_ACC2) word[127:126] = 2'b00;
      c.unpack(w, word);
    end
  endfunction

  // One INIT or SLEW through the port, checked against the model
  task operate(int channel, bit init, int unsigned count, bit [31:0] args[3]);
    ml_ctx expected = contexts[channel].copy();
    ml_profile p = profiles[expected.profile()];
    ml_word_t stored[ML_CTX_WORDS];
    int cycles = 0;
    int limit = int'(count / ML_SLEW_CHIPS_PER_CYCLE) + 64;

    if (init) ml_cgen_model::init(expected, p, band, channel, args);
    else ml_cgen_model::slew(expected, p, count);
    operations++;

    // Loads and start
    for (int w = 0; w < ML_CTX_WORDS; w++) begin
      vif.slew_load_valid <= 1'b0;
      while ($urandom_range(3) == 0) @(posedge vif.clk);
      vif.slew_load_valid <= 1'b1;
      vif.slew_load_index <= 4'(w);
      vif.slew_load_data  <= contexts[channel].pack(w);
      @(posedge vif.clk);
    end
    vif.slew_load_valid <= 1'b0;
    vif.slew_start <= 1'b1;
    vif.slew_init <= init;
    vif.slew_channel <= 5'(channel);
    vif.slew_count <= 24'(count);
    vif.slew_args <= {args[2], args[1], args[0]};
    @(posedge vif.clk);
    vif.slew_start <= 1'b0;
    vif.slew_count <= 24'($urandom);
    vif.slew_args  <= {$urandom, $urandom, $urandom};

    // Busy until done
    do begin
      @(posedge vif.clk);
      cycles++;
      if (!vif.slew_busy && !vif.slew_done) begin
        error($sformatf(
              "channel %0d %s %0d: slew_busy low before slew_done",
              channel,
              init ? "INIT" : "SLEW",
              count
              ));
        break;
      end
    end while (!vif.slew_done && cycles < limit + 1000);
    if (!vif.slew_done) error($sformatf("channel %0d: no slew_done", channel));
    if (cycles > limit)
      error($sformatf(
            "channel %0d SLEW %0d took %0d cycles, more than 8 chips a cycle allows",
            channel,
            count,
            cycles
            ));

    // Stores
    for (int w = CTX_FIRST_DYNAMIC; w < ML_CTX_WORDS; w++) begin
      vif.slew_store_request <= 1'b1;
      vif.slew_store_index   <= 4'(w);
      @(posedge vif.clk);
      vif.slew_store_request <= 1'b0;
      @(negedge vif.clk);
      stored[w] = vif.slew_store_data;
      @(posedge vif.clk);
    end

    for (int w = CTX_FIRST_DYNAMIC; w < ML_CTX_WORDS; w++) begin
      words_checked++;
      if (stored[w] != expected.pack(w)) begin
        ml_ctx actual = expected.copy();
        for (int v = CTX_FIRST_DYNAMIC; v < ML_CTX_WORDS; v++) actual.unpack(v, stored[v]);
        error($sformatf(
              "channel %0d profile %0d %s %0d, word %0d (exp/act):%s",
              channel,
              expected.profile(),
              init ? "INIT" : "SLEW",
              count,
              w,
              ml_corr_scoreboard::ctx_diff(
                  expected, actual
              )
              ));
        break;
      end
    end
    for (int w = CTX_FIRST_DYNAMIC; w < ML_CTX_WORDS; w++) contexts[channel].unpack(w, stored[w]);
  endtask

  // Slew count that brings the generator across chip `target` of its period
  function int unsigned across(int channel, int period_chips, int target);
    int position = int'(contexts[channel].gen_ms);
    int distance = ((target - position) % period_chips + period_chips) % period_chips;
    return distance + $urandom_range(16);
  endfunction

  virtual task run();
    bit [31:0] args[3];
    for (int c = 0; c < ML_CHANNELS; c++) begin
      int profile_index = c % ML_PROFILES;
      configure(c, profile_index);
      args = '{$urandom, $urandom, $urandom};
      operate(c, 1'b1, 0, args);

      // Small and random slews
      operate(c, 1'b0, 0, args);
      operate(c, 1'b0, $urandom_range(1, 17), args);
      operate(c, 1'b0, $urandom_range(20000), args);

      case (profile_index)
        ml_test_profiles::ProfileL5: begin
          // Across the XB restart at 10,230 and the XA short cycle at 8,190
          operate(c, 1'b0, across(c, 10230, 10230 - 8), args);
          operate(c, 1'b0, across(c, 10230, 8190 - 8), args);
          operate(c, 1'b0, 10230 * 10 + $urandom_range(5), args);
        end
        ml_test_profiles::ProfileL2c, ml_test_profiles::ProfileL2Detect: begin
          // Across the CM short cycle, and once across the CL short cycle
          int unsigned to_cm = (10230 - int'(contexts[c].count[1])) * 2;
          operate(c, 1'b0, to_cm - 12 + $urandom_range(0, 10), args);
          operate(c, 1'b0, 20460 + $urandom_range(7), args);
          if (profile_index == ml_test_profiles::ProfileL2c && c < 8)
            operate(c, 1'b0, (767250 - int'(contexts[c].count[0])) * 2 - 6 + $urandom_range(8),
                    args);
        end
        default: begin
          operate(c, 1'b0, across(c, 1023, 1023 - 3), args);
          operate(c, 1'b0, 1023 * 20 + $urandom_range(9), args);
        end
      endcase

      // A second INIT over a slewed channel
      if (c % 5 == 0) begin
        configure(c, (profile_index + 1) % ML_PROFILES);
        args = '{$urandom, $urandom, $urandom};
        operate(c, 1'b1, 0, args);
        operate(c, 1'b0, $urandom_range(3000), args);
      end
    end

    // Largest count
    operate(3, 1'b0, (1 << ML_SLEW_BITS) - 1, args);
  endtask

  virtual function bit passed();
    $display("slew_model: seed %0d, %0d operations, %0d words compared, %0d errors", seed,
             operations, words_checked, errors);
    return errors == 0;
  endfunction
endclass
