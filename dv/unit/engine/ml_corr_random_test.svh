class ml_corr_random_test extends ml_corr_test;
  int blocks = 120;

  function new(virtual ml_eng_if vif, int band_index, int unsigned seed);
    super.new("engine_random", vif, band_index, seed);
  endfunction

  function int random_mode();
    int roll = $urandom_range(99);
    if (roll < 30) return ml_corr_signal::Mode_uniform;
    if (roll < 70) return ml_corr_signal::Mode_rf;
    if (roll < 90) return ml_corr_signal::Mode_marked;
    return ml_corr_signal::Mode_full_scale;
  endfunction

  function int random_multiplier(int profile_index);
    int choices[5] = '{1, 2, 4, 8, 16};
    if (profile_index == ml_test_profiles::ProfileL5) return 1;
    return choices[$urandom_range(4)];
  endfunction

  // NCO update near the active rates, sometimes across zero or far away
  function void random_nco(ml_corr_channel ch, bit [31:0] block);
    int profile_index = ch.ctx.profile();
    bit [31:0] carrier;
    bit [31:0] code;
    bit [15:0] effective = block[15:0] + 16'($urandom_range(7)) - 16'd3;
    case ($urandom_range(
        3
    ))
      0: carrier = ch.ctx.carrier_rate + 32'($urandom_range(2000) - 1000);
      1: carrier = 32'($urandom_range(4000) - 2000);
      2: carrier = -ch.ctx.carrier_rate;
      default: carrier = $urandom;
    endcase
    code = ch.ctx.code_rate + 32'($urandom_range(2000) - 1000);
    if ($urandom_range(4) == 0)
      code = nominal_code_rate(profile_index) * random_multiplier(profile_index);
    ch.nco(carrier, code, effective);
  endfunction

  // Called before the slots of every block
  virtual function void block_start(bit [31:0] block);
  endfunction

  virtual task run();
    bit [31:0] block = 32'h0001_FFC0 + $urandom_range(15);
    bit [7:0] samples[ML_BLOCK_SAMPLES];

    for (int c = 0; c < ML_CHANNELS; c++) begin
      int profile_index = $urandom_range(ML_PROFILES - 1);
      random_channel(channels[c], profile_index, random_multiplier(profile_index));
    end

    for (int b = 0; b < blocks; b++) begin
      // Dropped block
      if ($urandom_range(49) == 0) begin
        block++;
        foreach (channels[c]) if (channels[c].active) channels[c].overrun_due = 1'b1;
      end
      signal.fill(samples, random_mode());
      block_start(block);

      foreach (channels[c]) begin
        ml_corr_channel ch = channels[c];
        if (!ch.active) begin
          if (--ch.idle_blocks > 0) continue;
          // Parked for a while, sometimes initialized again
          if ($urandom_range(1) != 0) begin
            int profile_index = $urandom_range(ML_PROFILES - 1);
            random_channel(ch, profile_index, random_multiplier(profile_index));
          end else begin
            ch.active = 1'b1;
            ch.activate_due = 1'b1;
          end
        end
        if ($urandom_range(99) < 6) random_nco(ch, block);
        if ($urandom_range(99) < 3)
          ch.ctx.lane[4+$urandom_range(
              3
          )] = {
            random_corr_field(ch.ctx.profile()), random_corr_field(ch.ctx.profile())
          };
        run_slot(ch, block, samples);
        if ($urandom_range(99) == 0) begin
          ch.active = 1'b0;
          ch.idle_blocks = $urandom_range(1, 4);
        end
      end
      block++;
    end
    driver.finish();
  endtask
endclass
