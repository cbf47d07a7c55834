class ml_corr_test;
  string name;
  int band;
  ml_corr_scoreboard scoreboard;
  ml_corr_driver driver;
  ml_corr_signal signal;
  ml_corr_channel channels[ML_CHANNELS];
  ml_profile profiles[ML_PROFILES];
  int slot_gap_max = 3;  // idle cycles between slots

  function new(string test_name, virtual ml_eng_if vif, int band_index, int unsigned seed);
    name = test_name;
    band = band_index;
    scoreboard = new(seed);
    driver = new(vif, band_index, scoreboard);
    signal = new();
    for (int c = 0; c < ML_CHANNELS; c++) channels[c] = new(c);
    for (int p = 0; p < ML_PROFILES; p++) profiles[p] = ml_test_profiles::by_index(p);
    apply_profiles();
  endfunction

  function void apply_profiles();
    bit [ML_PROFILES*PBUS_BITS-1:0] bus;
    for (int p = 0; p < ML_PROFILES; p++) bus[PBUS_BITS*p+:PBUS_BITS] = profiles[p].to_bus();
    driver.model.set_profile_bus(bus);
    driver.vif.profile_bus <= bus;
  endfunction

  // Nominal code rate of a profile, 2^32 times chips a sample
  function bit [31:0] nominal_code_rate(int profile_index);
    return profiles[profile_index].ms_chips == 10230 ? 32'h8000_0000 : 32'd214748365;
  endfunction

  function int random_dump_period(int profile_index);
    int d;
    do begin
      d = $urandom_range(99) < 60 ? $urandom_range(1, 2) : $urandom_range(1, ML_DUMP_MS_MAX);
    end while (!profiles[profile_index].dump_period_legal(
        d
    ));
    return d;
  endfunction

  function bit [15:0] random_corr_field(int profile_index);
    int offsets[8] = '{-512, 512, -128, 128, 0, -256, 256, 0};
    int offset = $urandom_range(99) < 50 ? offsets[$urandom_range(7)] : $urandom_range(1024) - 512;
    bit [15:0] field = '0;
    field[CORR_OFFSET_LSB+:ML_OFFSET_BITS] = ML_OFFSET_BITS'(offset);
    field[CORR_ARM_BIT] = profiles[profile_index].arm_slots[1] != 0 ?
        1'($urandom_range(1)) : ($urandom_range(9) == 0);
    field[CORR_KIND_BIT] = 1'($urandom_range(1));
    return field;
  endfunction

  // Random channel set up by INIT and a slew
  function void random_channel(ml_corr_channel ch, int profile_index, int rate_multiplier);
    bit [31:0] args[3];
    int unsigned slew_chips;
    int doppler = $urandom_range(2000) - 1000;
    ml_ctx c = ch.ctx;
    c.set_cfg(profile_index, random_dump_period(profile_index), $urandom_range(8), $urandom_range(
              255), 1'($urandom_range(1)));
    for (int j = 0; j < ML_CORRELATORS; j++)
    c.lane[4+j/2][16*(j%2)+:16] = random_corr_field(profile_index);
    c.lane[CTX_LANE_INIT0] = 32'(ml_test_profiles::random_init(profile_index, 0));
    c.lane[CTX_LANE_INIT1] = 32'(ml_test_profiles::random_init(profile_index, 1));
    c.lane[CTX_LANE_INIT2] = 32'(ml_test_profiles::random_init(profile_index, 2));
    c.lane[CTX_LANE_PEND_CARRIER] = $urandom_range(9) == 0 ? $urandom :
        32'($urandom_range(20_000_000) - 10_000_000);
    c.lane[CTX_LANE_PEND_CODE] = nominal_code_rate(profile_index) * rate_multiplier + 32'(doppler);
    c.lane[CTX_LANE_PEND_BLOCK] = $urandom & 32'hFFFF;
    args = '{$urandom, $urandom, $urandom};
    case ($urandom_range(
        3
    ))
      0: slew_chips = $urandom_range(50);
      1: slew_chips = 2 * 10230 - 5 - $urandom_range(3000);  // near the CM short cycle
      2:
      slew_chips = profile_index == ml_test_profiles::ProfileL2c ?
          1_534_500 - 5 - $urandom_range(30000) : $urandom_range(20 * 10230);  // near CL
      default: slew_chips = $urandom_range(40000);
    endcase
    ch.init(profiles[profile_index], band, args, slew_chips);
    ch.generation = 4'($urandom);
    ch.active = 1'b1;
    ch.activate_due = 1'b1;
  endfunction

  // First dump position for a ready context, from a dry run of the model
  function void first_dump(ml_corr_channel ch, bit [31:0] block, int blocks,
                           output bit [31:0] dump_block, output int position);
    ml_ctx c = ch.ctx.copy();
    ml_slot_info slot = new();
    ml_dump dumps[$];
    bit [7:0] samples[ML_BLOCK_SAMPLES];
    foreach (samples[n]) samples[n] = 8'h11;
    slot.channel = ch.index;
    slot.activate = 1'b1;
    dump_block = '1;
    position = -1;
    for (int b = 0; b < blocks && dumps.size() == 0; b++) begin
      slot.block = block + b;
      void'(driver.model.run_slot(c, slot, samples, dumps));
      slot.activate = 1'b0;
    end
    if (dumps.size() != 0) begin
      dump_block = 32'(dumps[0].record[DUMP_BLOCK_LSB+:16]);
      position   = int'(dumps[0].record[DUMP_SAMPLE_LSB+:ML_BLOCK_SAMPLE_BITS]);
    end
  endfunction

  // Places a dump epoch on sample k (counted from the first sample of the
  // first block) of a channel fresh from INIT. The code fraction makes a carry
  // exactly at sample k, and a slew puts the chip that starts a period of
  // period_chips on the prompt with that carry.
  function void place_epoch(ml_corr_channel ch, int k, int dump_ms, int period_chips);
    ml_profile p = profiles[ch.ctx.profile()];
    longint unsigned rate = longint'(ch.ctx.code_rate);
    longint unsigned samples = longint'(k) + 1;
    bit [31:0] fraction = 32'(-samples * rate);
    longint unsigned advances = (longint'(fraction) + samples * rate) >> 32;
    int slew_chips = ((-2 - int'(advances)) % period_chips + period_chips) % period_chips;
    ml_cgen_model::slew(ch.ctx, p, slew_chips);
    ch.ctx.dump_ms = 5'(dump_ms);
    ch.ctx.code_fraction = fraction;
  endfunction

  // Channel of fixed settings, fresh from INIT
  function void plain_channel(ml_corr_channel ch, int profile_index, int dump_period,
                              int dither_shift, bit [31:0] code_rate);
    bit [31:0] args[3] = '{32'h0, 32'h0, 32'h100};
    ml_ctx c = ch.ctx;
    c.set_cfg(profile_index, dump_period, dither_shift, 96, 1'b1);
    c.set_corr(0, -128, 0, 1'b0);
    c.set_corr(1, 0, 0, 1'b0);
    c.set_corr(2, 128, 0, 1'b0);
    c.set_corr(3, 0, 0, 1'b1);
    c.set_corr(4, 0, 1, 1'b0);
    c.set_corr(5, -512, 0, 1'b1);
    c.set_corr(6, 512, 1, 1'b1);
    c.set_corr(7, 300, 0, 1'b0);
    c.lane[CTX_LANE_INIT0] = 32'(ml_test_profiles::random_init(profile_index, 0));
    c.lane[CTX_LANE_INIT1] = 32'(ml_test_profiles::random_init(profile_index, 1));
    c.lane[CTX_LANE_INIT2] = 32'(ml_test_profiles::random_init(profile_index, 2));
    c.lane[CTX_LANE_PEND_CARRIER] = 32'd1_234_567;
    c.lane[CTX_LANE_PEND_CODE] = code_rate;
    c.lane[CTX_LANE_PEND_BLOCK] = '0;
    ch.init(profiles[profile_index], band, args, 0);
    ch.generation = 4'(ch.index);
    ch.active = 1'b1;
    ch.activate_due = 1'b1;
  endfunction

  task run_slot(ml_corr_channel ch, bit [31:0] block, bit [7:0] samples[ML_BLOCK_SAMPLES]);
    driver.run_slot(ch, block, samples);
    repeat ($urandom_range(slot_gap_max)) @(posedge driver.vif.clk);
  endtask

  virtual task run();
  endtask

  virtual function bit passed();
    scoreboard.summary(name);
    return scoreboard.errors == 0;
  endfunction
endclass
