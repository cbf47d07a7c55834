// Test profiles of the four signal kinds. The polynomials have the lengths of
// the real signals, and the initial states are chosen by the tests.
class ml_test_profiles;
  localparam int ProfileCa = 0;
  localparam int ProfileL2c = 1;
  localparam int ProfileL2Detect = 2;
  localparam int ProfileL5 = 3;

  // Taps of the right-shifting Galois register for x^n + ... + 1, the
  // constant term landing in bit n-1.
  static function bit [ML_LFSR_BITS-1:0] taps(int n, int terms[$]);
    bit [ML_LFSR_BITS-1:0] value = '0;
    foreach (terms[i]) value[n-1-terms[i]] = 1'b1;
    return value;
  endfunction

  static function bit [ML_LFSR_BITS-1:0] g1_taps();
    return taps(10, '{0, 3});
  endfunction

  static function bit [ML_LFSR_BITS-1:0] g2_taps();
    return taps(10, '{0, 2, 3, 6, 8, 9});
  endfunction

  static function bit [ML_LFSR_BITS-1:0] cm_taps();
    return taps(27, '{0, 3, 4, 5, 6, 9, 11, 13, 16, 19, 21, 24});
  endfunction

  static function bit [ML_LFSR_BITS-1:0] xa_taps();
    return taps(13, '{0, 9, 10, 12});
  endfunction

  static function bit [ML_LFSR_BITS-1:0] xb_taps();
    return taps(13, '{0, 1, 3, 4, 6, 7, 8, 12});
  endfunction

  static function bit [ML_SEC_BITS-1:0] secondary(string chips);
    bit [ML_SEC_BITS-1:0] value = '0;
    for (int i = 0; i < chips.len(); i++) value[i] = (chips[i] == "1");
    return value;
  endfunction

  static function ml_profile ca();
    ml_profile p = new();
    p.taps[0] = g1_taps();
    p.taps[1] = g2_taps();
    p.lfsr_slots[0] = 2'b11;
    p.lfsr_slots[1] = 2'b11;
    p.arm_select[0] = 3'b011;
    p.arm_slots[0] = 2'b11;
    p.ms_chips = 1023;
    p.period_ms = 1;
    return p;
  endfunction

  static function ml_profile l2c();
    ml_profile p = new();
    p.taps[0] = cm_taps();
    p.taps[1] = cm_taps();
    p.short_count[0] = 767250;
    p.short_count[1] = 10230;
    p.lfsr_slots[0] = 2'b10;
    p.lfsr_slots[1] = 2'b01;
    p.arm_select[0] = 3'b010;
    p.arm_slots[0] = 2'b01;
    p.arm_select[1] = 3'b001;
    p.arm_slots[1] = 2'b10;
    p.ms_chips = 1023;
    p.period_ms = 20;
    return p;
  endfunction

  static function ml_profile l2_detect();
    ml_profile p = new();
    p.taps[0] = g1_taps();
    p.taps[1] = cm_taps();
    p.taps[2] = g2_taps();
    p.short_count[1] = 10230;
    p.lfsr_slots[0] = 2'b11;
    p.lfsr_slots[1] = 2'b01;
    p.lfsr_slots[2] = 2'b11;
    p.arm_select[0] = 3'b010;
    p.arm_slots[0] = 2'b01;
    p.arm_select[1] = 3'b101;
    p.arm_slots[1] = 2'b11;
    p.ms_chips = 1023;
    p.period_ms = 20;
    return p;
  endfunction

  static function ml_profile l5();
    ml_profile p = new();
    p.taps[0] = xa_taps();
    p.taps[1] = xb_taps();
    p.taps[2] = xb_taps();
    p.short_count[0] = 8190;
    for (int k = 0; k < ML_LFSRS; k++) begin
      p.lfsr_slots[k] = 2'b11;
      p.restart[k] = 1'b1;
    end
    p.arm_select[0] = 3'b011;
    p.arm_slots[0] = 2'b11;
    p.arm_select[1] = 3'b101;
    p.arm_slots[1] = 2'b11;
    p.ms_chips = 10230;
    p.period_ms = 1;
    p.sec_code[0] = secondary("0000110101");
    p.sec_length[0] = 10;
    p.sec_code[1] = secondary("00000100110101001110");
    p.sec_length[1] = 20;
    return p;
  endfunction

  static function ml_profile by_index(int index);
    case (index)
      ProfileCa: return ca();
      ProfileL2c: return l2c();
      ProfileL2Detect: return l2_detect();
      default: return l5();
    endcase
  endfunction

  static function bit [ML_PROFILES*PBUS_BITS-1:0] bus();
    bit [ML_PROFILES*PBUS_BITS-1:0] value;
    for (int p = 0; p < ML_PROFILES; p++) begin
      ml_profile profile = by_index(p);
      value[PBUS_BITS*p+:PBUS_BITS] = profile.to_bus();
    end
    return value;
  endfunction

  // Random non-zero initial state of LFSR k for a profile
  static function bit [ML_LFSR_BITS-1:0] random_init(int index, int k);
    int bits = 27;
    bit [ML_LFSR_BITS-1:0] value;
    if (index == ProfileCa || (index == ProfileL2Detect && k != 1)) bits = 10;
    if (index == ProfileL5) bits = 13;
    do value = ML_LFSR_BITS'($urandom) & ML_LFSR_BITS'((1 << bits) - 1); while (value == 0);
    return value;
  endfunction
endclass
