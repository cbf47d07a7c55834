class ml_corr_latch_test extends ml_corr_random_test;

  function new(virtual ml_eng_if vif, int band_index, int unsigned seed);
    super.new(vif, band_index, seed);
    name   = "engine_latch";
    blocks = 90;
  endfunction

  // Latch block and position for each block, with the block's first and last
  // samples favoured and some slots armed for another block
  virtual function void block_start(bit [31:0] block);
    int roll = $urandom_range(99);
    driver.latch_noise = 1'($urandom_range(1));
    driver.latch_armed = roll < 70;
    driver.latch_block = roll < 60 ? block : block + 32'($urandom_range(1, 3));
    if ($urandom_range(9) == 0) driver.latch_block = block ^ (32'd1 << $urandom_range(31));
    case ($urandom_range(
        3
    ))
      0: driver.latch_position = ML_BLOCK_SAMPLES - 1;
      1: driver.latch_position = 0;
      default: driver.latch_position = $urandom_range(ML_BLOCK_SAMPLES - 1);
    endcase
  endfunction

  virtual function bit passed();
    if (driver.captures_checked < 200 || driver.captures_at_first == 0 ||
        driver.captures_at_last == 0)
      scoreboard.error($sformatf(
                       "only %0d captures checked, %0d at position 0 and %0d at position 511",
                       driver.captures_checked,
                       driver.captures_at_first,
                       driver.captures_at_last
                       ));
    $display("%0d captures compared, %0d at position 0, %0d at position 511",
             driver.captures_checked, driver.captures_at_first, driver.captures_at_last);
    return super.passed();
  endfunction
endclass
