class ml_corr_directed_test extends ml_corr_test;
  localparam int Blocks = 48;
  localparam int L2Period = 20460;  // composite chips of a CM symbol
  bit [31:0] first_block;
  int checks;

  function new(virtual ml_eng_if vif, int band_index, int unsigned seed);
    super.new("engine_directed", vif, band_index, seed);
  endfunction

  function void expect_setup(bit condition, string what);
    checks++;
    if (!condition) scoreboard.error({"directed case not reached: ", what});
  endfunction

  function void expect_label(ml_corr_channel ch, bit [31:0] block, int position, string what);
    bit [31:0] dump_block;
    int dump_position;
    first_dump(ch, first_block, 4, dump_block, dump_position);
    expect_setup(dump_block[15:0] == block[15:0] && dump_position == position, $sformatf(
                 "%s: first dump at %0d/%0d", what, dump_block[15:0], dump_position));
  endfunction

  // A dump of the channel in the history with the given flag bit set
  function bit dumped_with(int channel, int flag_bit, int field_lsb = -1, int value = 0);
    foreach (scoreboard.history[i]) begin
      ml_record_t r = scoreboard.history[i].record;
      if (scoreboard.history[i].channel != channel) continue;
      if (field_lsb < 0 && r[flag_bit]) return 1'b1;
      if (field_lsb >= 0 && int'(r[field_lsb+:ML_COUNT_SAT_BITS]) == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  virtual task run();
    bit [31:0] nominal = 32'd214748365;
    bit [31:0] carriers[10] = '{
        32'd3000,
        32'd1000,
        32'd0,
        -32'd1000,
        -32'd3000,
        32'h8000_0000,
        32'h7FFF_FFFF,
        32'hFFFF_FFFF,
        32'd1,
        32'd0
    };
    bit [7:0] samples[ML_BLOCK_SAMPLES];
    bit [7:0] marked[ML_BLOCK_SAMPLES];
    first_block = 32'h0000_FFFE;

    // EPOCHS AT THE BLOCK END
    plain_channel(channels[0], ml_test_profiles::ProfileCa, 1, 3, nominal);
    place_epoch(channels[0], 510, 0, 1023);
    expect_label(channels[0], first_block, 511, "epoch on the last sample");
    plain_channel(channels[1], ml_test_profiles::ProfileCa, 1, 0, nominal);
    place_epoch(channels[1], 511, 0, 1023);
    expect_label(channels[1], first_block + 1, 0, "slot-end dump");
    plain_channel(channels[2], ml_test_profiles::ProfileL5, 1, 8, 32'h8000_0000);
    place_epoch(channels[2], 510, 0, 10230);
    expect_label(channels[2], first_block, 511, "L5 epoch on the last sample");
    plain_channel(channels[3], ml_test_profiles::ProfileL5, 2, 5, 32'h8000_1000);
    place_epoch(channels[3], 511, 1, 10230);
    expect_label(channels[3], first_block + 1, 0, "L5 slot-end dump");
    plain_channel(channels[10], ml_test_profiles::ProfileL5, 1, 2, 32'hF000_0000);
    place_epoch(channels[10], 0, 0, 10230);
    expect_label(channels[10], first_block, 1, "epoch on the second sample");

    // PROMOTIONS AT A CM SYMBOL EDGE
    // Channels 4 and 5 cross the edge at the end of the second block, so
    // block first + 2 starts a symbol. Channel 4 is promoted on time after a
    // replaced update, channel 5 late. Channel 6 is promoted in its
    // activation slot, at an edge at the end of that slot.
    plain_channel(channels[4], ml_test_profiles::ProfileL2c, 1, 4, nominal);
    place_epoch(channels[4], 1023, 0, L2Period);
    expect_label(channels[4], first_block + 2, 0, "CM symbol edge");
    plain_channel(channels[5], ml_test_profiles::ProfileL2c, 1, 0, nominal + 5);
    place_epoch(channels[5], 1023, 0, L2Period);
    expect_label(channels[5], first_block + 2, 0, "CM symbol edge, late update");
    plain_channel(channels[6], ml_test_profiles::ProfileL2Detect, 1, 8, nominal - 7);
    place_epoch(channels[6], 511, 0, L2Period);
    expect_label(channels[6], first_block + 1, 0, "L2 detect symbol edge");
    channels[6].nco(32'd2_000_000, nominal + 100, first_block[15:0]);

    // DOPPLER THROUGH ZERO AND MARKED SAMPLES
    plain_channel(channels[7], ml_test_profiles::ProfileCa, 1, 8, nominal);
    channels[7].ctx.carrier_phase = 32'hFFFF_F000;
    plain_channel(channels[8], ml_test_profiles::ProfileCa, 1, 1, nominal * 16);
    plain_channel(channels[9], ml_test_profiles::ProfileCa, 1, 6, nominal * 8);
    plain_channel(channels[11], ml_test_profiles::ProfileL2c, 2, 7, nominal * 3);
    channels[11].nco(-32'd77, nominal * 3 - 9, first_block[15:0] - 16'd5);
    channels[11].overrun_due = 1'b1;
    plain_channel(channels[12], ml_test_profiles::ProfileL5, 1, 8, 32'hE000_0000);
    channels[12].ctx.lane[CTX_LANE_CFG][CFG_GATE_LSB+:CFG_GATE_BITS] = 8'd255;

    for (int b = 0; b < Blocks; b++) begin
      bit [31:0] block = first_block + b;
      signal.fill(samples, ml_corr_signal::Mode_rf);

      // Three blocks of gaps, four of blanks, then mixed runs
      if (b >= 2 && b < 5) marked = '{default: 8'h81};
      else if (b >= 6 && b < 10) marked = '{default: 8'h80};
      else signal.fill(marked, ml_corr_signal::Mode_marked);

      if (b == 1) channels[4].nco(32'd500, nominal + 3, 16'(block + 1));
      if (b == 2) channels[4].nco(-32'd500, nominal - 3, 16'(block));
      if (b < 10) channels[7].nco(carriers[b], nominal + 32'(b), block[15:0]);
      if (b == 5) channels[9].overrun_due = 1'b1;

      foreach (channels[c]) begin
        if (!channels[c].active) continue;
        if (c == 8) run_slot(channels[c], block, marked);
        else run_slot(channels[c], block, samples);
      end
      if (b == 1) channels[5].nco(32'd9000, nominal + 11, 16'(block));
    end
    driver.finish();

    expect_setup(dumped_with(4, DUMP_REPLACED_BIT) && !dumped_with(4, DUMP_LATE_BIT),
                 "replaced on time");
    expect_setup(dumped_with(5, DUMP_LATE_BIT), "late at the edge");
    expect_setup(dumped_with(8, 0, DUMP_GAP_LSB, 1023), "gap count saturated");
    expect_setup(dumped_with(8, 0, DUMP_BLANK_LSB, 1023), "blank count saturated");
    expect_setup(dumped_with(9, DUMP_OVERRUN_BIT), "overrun flag");
    expect_setup(dumped_with(11, DUMP_OVERRUN_BIT) && dumped_with(11, DUMP_LATE_BIT),
                 "flags set in the activation slot");
    expect_setup(channels[7].ctx.carrier_rate == 32'd0, "Doppler sequence applied");
    $display("engine_directed: %0d setup checks", checks);
  endtask
endclass
