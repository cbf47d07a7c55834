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

  // L1C: both arms Weil codes of length 10,223, data BOC(1,1), pilot TMBOC
  // with BOC(6,1) in slots 0, 4, 6 and 29, overlay of LFSR 0 or of both.
  localparam int L1cLength = 10223;
  localparam int L1cOverlayLength = 1800;

  static function ml_profile l1c(bit two_overlays = 1'b0);
    ml_profile p = new();
    p.weil_arms = 2'b11;
    p.modulation[ML_ARM_DATA] = MOD_BOC11;
    p.modulation[ML_ARM_PILOT] = MOD_TMBOC;
    p.overlay_select = two_overlays ? 2'b11 : 2'b01;
    p.pad = 7'b0010110;
    p.weil_length = WEIL_LENGTH_BITS'(L1cLength);
    p.tmboc_mask = '0;
    p.tmboc_mask[0] = 1'b1;
    p.tmboc_mask[4] = 1'b1;
    p.tmboc_mask[6] = 1'b1;
    p.tmboc_mask[29] = 1'b1;
    p.overlay_length = OVERLAY_COUNT_BITS'(L1cOverlayLength);
    p.arm_slots[0] = 2'b11;
    p.arm_slots[1] = 2'b11;
    p.ms_chips = 1023;
    p.period_ms = 10;
    return p;
  endfunction

  // Random settings of an L1C channel: w and p of each arm and 11-stage
  // overlay generators with the top tap set and a nonzero start.
  static function void random_l1c_channel(ml_ctx c, int n = L1cLength);
    int ends[4] = '{1, 2, n - 1, n};
    for (int a = 0; a < ML_ARMS; a++) begin
      int w = $urandom_range(1, (1 << WEIL_INDEX_BITS) - 1);
      int p = $urandom_range(3) == 0 ? ends[$urandom_range(3)] : $urandom_range(1, n);
      if (w > n - 1) w = n - 1;
      c.set_weil(a, w, p);
    end
    for (int k = 0; k < 2; k++) c.set_overlay(k, random_overlay_init(), random_overlay_taps());
  endfunction

  static function bit [OVERLAY_BITS-1:0] random_overlay_taps();
    bit [OVERLAY_BITS-1:0] value = OVERLAY_BITS'($urandom);
    value[OVERLAY_BITS-1] = 1'b1;
    return value;
  endfunction

  static function bit [OVERLAY_BITS-1:0] random_overlay_init();
    bit [OVERLAY_BITS-1:0] value;
    do value = OVERLAY_BITS'($urandom); while (value == 0);
    return value;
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
