class ml_profile;
  bit [ML_LFSR_BITS-1:0] taps[ML_LFSRS];
  bit [19:0] short_count[ML_LFSRS];
  bit [1:0] lfsr_slots[ML_LFSRS];
  bit restart[ML_LFSRS];
  bit [2:0] arm_select[ML_ARMS];
  bit [1:0] arm_slots[ML_ARMS];
  bit [ML_MS_CHIP_BITS-1:0] ms_chips;
  bit [4:0] period_ms;
  bit [ML_SEC_BITS-1:0] sec_code[ML_ARMS];
  bit [4:0] sec_length[ML_ARMS];

  // WEIL MODE AND SUBCARRIERS
  bit [1:0] weil_arms;
  bit [MODULATION_BITS-1:0] modulation[ML_ARMS];
  bit [1:0] overlay_select;
  bit [WEIL_PAD_CHIPS-1:0] pad;
  bit [WEIL_LENGTH_BITS-1:0] weil_length;
  bit [TMBOC_SLOTS-1:0] tmboc_mask;
  bit [OVERLAY_COUNT_BITS-1:0] overlay_length;

  // BUS FORMAT
  function void from_bus(bit [PBUS_BITS-1:0] bus);
    taps[0] = bus[PBUS_TAPS0_LSB+:ML_LFSR_BITS];
    taps[1] = bus[PBUS_TAPS1_LSB+:ML_LFSR_BITS];
    taps[2] = bus[PBUS_TAPS2_LSB+:ML_LFSR_BITS];
    short_count[0] = 20'(bus[PBUS_SHORT0_LSB+:20]);
    short_count[1] = 20'(bus[PBUS_SHORT1_LSB+:14]);
    short_count[2] = 20'(bus[PBUS_SHORT2_LSB+:13]);
    for (int k = 0; k < ML_LFSRS; k++) begin
      lfsr_slots[k] = bus[PBUS_CLOCK_LSB+2*k+:2];
      restart[k] = bus[PBUS_CLOCK_LSB+6+k];
    end
    arm_select[0] = bus[PBUS_ARM_LSB+:3];
    arm_slots[0] = bus[PBUS_ARM_LSB+3+:2];
    arm_select[1] = bus[PBUS_ARM_LSB+5+:3];
    arm_slots[1] = bus[PBUS_ARM_LSB+8+:2];
    ms_chips = bus[PBUS_MS_CHIPS_LSB+:ML_MS_CHIP_BITS];
    period_ms = bus[PBUS_PERIOD_MS_LSB+:5];
    sec_code[0] = bus[PBUS_SEC0_LSB+:ML_SEC_BITS];
    sec_length[0] = bus[PBUS_SEC0_LENGTH_LSB+:5];
    sec_code[1] = bus[PBUS_SEC1_LSB+:ML_SEC_BITS];
    sec_length[1] = bus[PBUS_SEC1_LENGTH_LSB+:5];
    weil_arms = bus[PBUS_WEIL_ARMS_LSB+:2];
    modulation[0] = bus[PBUS_MOD0_LSB+:MODULATION_BITS];
    modulation[1] = bus[PBUS_MOD1_LSB+:MODULATION_BITS];
    overlay_select = bus[PBUS_OVERLAY_LSB+:2];
    pad = bus[PBUS_PAD_LSB+:WEIL_PAD_CHIPS];
    weil_length = bus[PBUS_WEIL_LENGTH_LSB+:WEIL_LENGTH_BITS];
    tmboc_mask = bus[PBUS_TMBOC_LSB+:TMBOC_SLOTS];
    overlay_length = bus[PBUS_OVERLAY_LENGTH_LSB+:OVERLAY_COUNT_BITS];
  endfunction

  function bit [PBUS_BITS-1:0] to_bus();
    bit [PBUS_BITS-1:0] bus = '0;
    bus[PBUS_TAPS0_LSB+:ML_LFSR_BITS] = taps[0];
    bus[PBUS_TAPS1_LSB+:ML_LFSR_BITS] = taps[1];
    bus[PBUS_TAPS2_LSB+:ML_LFSR_BITS] = taps[2];
    bus[PBUS_SHORT0_LSB+:20] = short_count[0];
    bus[PBUS_SHORT1_LSB+:14] = short_count[1][13:0];
    bus[PBUS_SHORT2_LSB+:13] = short_count[2][12:0];
    for (int k = 0; k < ML_LFSRS; k++) begin
      bus[PBUS_CLOCK_LSB+2*k+:2] = lfsr_slots[k];
      bus[PBUS_CLOCK_LSB+6+k] = restart[k];
    end
    bus[PBUS_ARM_LSB+:3] = arm_select[0];
    bus[PBUS_ARM_LSB+3+:2] = arm_slots[0];
    bus[PBUS_ARM_LSB+5+:3] = arm_select[1];
    bus[PBUS_ARM_LSB+8+:2] = arm_slots[1];
    bus[PBUS_MS_CHIPS_LSB+:ML_MS_CHIP_BITS] = ms_chips;
    bus[PBUS_PERIOD_MS_LSB+:5] = period_ms;
    bus[PBUS_SEC0_LSB+:ML_SEC_BITS] = sec_code[0];
    bus[PBUS_SEC0_LENGTH_LSB+:5] = sec_length[0];
    bus[PBUS_SEC1_LSB+:ML_SEC_BITS] = sec_code[1];
    bus[PBUS_SEC1_LENGTH_LSB+:5] = sec_length[1];
    bus[PBUS_WEIL_ARMS_LSB+:2] = weil_arms;
    bus[PBUS_MOD0_LSB+:MODULATION_BITS] = modulation[0];
    bus[PBUS_MOD1_LSB+:MODULATION_BITS] = modulation[1];
    bus[PBUS_OVERLAY_LSB+:2] = overlay_select;
    bus[PBUS_PAD_LSB+:WEIL_PAD_CHIPS] = pad;
    bus[PBUS_WEIL_LENGTH_LSB+:WEIL_LENGTH_BITS] = weil_length;
    bus[PBUS_TMBOC_LSB+:TMBOC_SLOTS] = tmboc_mask;
    bus[PBUS_OVERLAY_LENGTH_LSB+:OVERLAY_COUNT_BITS] = overlay_length;
    return bus;
  endfunction

  // REGISTER FORMAT
  function void from_regs(bit [31:0] regs[PROF_USED_REGS]);
    for (int k = 0; k < ML_LFSRS; k++) taps[k] = regs[PROF_TAPS0+k][ML_LFSR_BITS-1:0];
    short_count[0] = regs[PROF_SHORT0][19:0];
    short_count[1] = 20'(regs[PROF_SHORT1][13:0]);
    short_count[2] = 20'(regs[PROF_SHORT2][12:0]);
    for (int k = 0; k < ML_LFSRS; k++) begin
      lfsr_slots[k] = regs[PROF_CLOCK][PCLK_SLOTS0_LSB+2*k+:2];
      restart[k] = regs[PROF_CLOCK][PCLK_RESTART_LSB+k];
    end
    arm_select[0] = regs[PROF_ARM][PARM_SELECT0_LSB+:3];
    arm_slots[0] = regs[PROF_ARM][PARM_SLOTS0_LSB+:2];
    arm_select[1] = regs[PROF_ARM][PARM_SELECT1_LSB+:3];
    arm_slots[1] = regs[PROF_ARM][PARM_SLOTS1_LSB+:2];
    ms_chips = regs[PROF_PERIOD][PPER_MS_CHIPS_LSB+:ML_MS_CHIP_BITS];
    period_ms = regs[PROF_PERIOD][PPER_PERIOD_MS_LSB+:5];
    for (int a = 0; a < ML_ARMS; a++) begin
      sec_code[a]   = regs[PROF_SEC0+a][PSEC_CODE_LSB+:ML_SEC_BITS];
      sec_length[a] = regs[PROF_SEC0+a][PSEC_LENGTH_LSB+:5];
    end
    weil_arms = regs[PROF_WEIL][PWEIL_ARMS_LSB+:2];
    modulation[0] = regs[PROF_WEIL][PWEIL_MOD0_LSB+:MODULATION_BITS];
    modulation[1] = regs[PROF_WEIL][PWEIL_MOD1_LSB+:MODULATION_BITS];
    overlay_select = regs[PROF_WEIL][PWEIL_OVERLAY_LSB+:2];
    pad = regs[PROF_WEIL][PWEIL_PAD_LSB+:WEIL_PAD_CHIPS];
    weil_length = regs[PROF_WEIL][PWEIL_LENGTH_LSB+:WEIL_LENGTH_BITS];
    tmboc_mask = {regs[PROF_OVERLAY][POVL_TMBOC_TOP_BIT], regs[PROF_TMBOC]};
    overlay_length = regs[PROF_OVERLAY][POVL_LENGTH_LSB+:OVERLAY_COUNT_BITS];
  endfunction

  function bit [31:0] to_reg(int index);
    bit [31:0] value = '0;
    case (index)
      PROF_TAPS0, PROF_TAPS1, PROF_TAPS2: value = 32'(taps[index-PROF_TAPS0]);
      PROF_SHORT0: value = 32'(short_count[0]);
      PROF_SHORT1: value = 32'(short_count[1][13:0]);
      PROF_SHORT2: value = 32'(short_count[2][12:0]);
      PROF_CLOCK:
      for (int k = 0; k < ML_LFSRS; k++) begin
        value[PCLK_SLOTS0_LSB+2*k+:2] = lfsr_slots[k];
        value[PCLK_RESTART_LSB+k] = restart[k];
      end
      PROF_ARM: begin
        value[PARM_SELECT0_LSB+:3] = arm_select[0];
        value[PARM_SLOTS0_LSB+:2]  = arm_slots[0];
        value[PARM_SELECT1_LSB+:3] = arm_select[1];
        value[PARM_SLOTS1_LSB+:2]  = arm_slots[1];
      end
      PROF_PERIOD: begin
        value[PPER_MS_CHIPS_LSB+:ML_MS_CHIP_BITS] = ms_chips;
        value[PPER_PERIOD_MS_LSB+:5] = period_ms;
      end
      PROF_SEC0, PROF_SEC1: begin
        value[PSEC_CODE_LSB+:ML_SEC_BITS] = sec_code[index-PROF_SEC0];
        value[PSEC_LENGTH_LSB+:5] = sec_length[index-PROF_SEC0];
      end
      PROF_WEIL: begin
        value[PWEIL_ARMS_LSB+:2] = weil_arms;
        value[PWEIL_MOD0_LSB+:MODULATION_BITS] = modulation[0];
        value[PWEIL_MOD1_LSB+:MODULATION_BITS] = modulation[1];
        value[PWEIL_OVERLAY_LSB+:2] = overlay_select;
        value[PWEIL_PAD_LSB+:WEIL_PAD_CHIPS] = pad;
        value[PWEIL_LENGTH_LSB+:WEIL_LENGTH_BITS] = weil_length;
      end
      PROF_TMBOC: value = tmboc_mask[31:0];
      PROF_OVERLAY: begin
        value[POVL_TMBOC_TOP_BIT] = tmboc_mask[32];
        value[POVL_LENGTH_LSB+:OVERLAY_COUNT_BITS] = overlay_length;
      end
      default: value = '0;
    endcase
    return value;
  endfunction

  function ml_profile copy();
    ml_profile other = new();
    other.from_bus(to_bus());
    return other;
  endfunction

  // WEIL MODE
  function bit weil_mode();
    return weil_arms != 0;
  endfunction

  function bit weil_arm(int a);
    return weil_arms[a];
  endfunction

  // Chips of a code period in Weil mode, the length plus the pad
  function int code_length();
    return int'(weil_length) + WEIL_PAD_CHIPS;
  endfunction

  // Modulation 3 is reserved and acts as BPSK.
  function bit boc(int a);
    return modulation[a] == MOD_BOC11 || modulation[a] == MOD_TMBOC;
  endfunction

  function bit tmboc(int a);
    return modulation[a] == MOD_TMBOC;
  endfunction

  // DUMP PERIOD RULE
  // A code period of 0 (profile never written) makes every d legal, because
  // every d divides 0.
  function bit dump_period_legal(int d);
    if (d < 1 || d > ML_DUMP_MS_MAX) return 0;
    if (period_ms == 0) return 1;
    return (int'(period_ms) % d == 0) || (d % int'(period_ms) == 0);
  endfunction
endclass
