typedef bit [ML_CTX_WORD_BITS-1:0] ml_word_t;

class ml_ctx;
  // COMMAND-OWNED LANES 0 TO 11
  bit [31:0] lane[CTX_CONFIG_LANES];
  bit [31:0] weil_lane;  // lane 40, kept apart from the ten words

  // WORD 3
  bit [31:0] carrier_phase;
  bit [31:0] carrier_cycles;
  bit [31:0] code_fraction;
  bit [31:0] chip_count;

  // WORD 4
  bit [31:0] carrier_rate;
  bit [31:0] code_rate;
  bit [31:0] dither;
  bit [ML_WINDOW_BITS-1:0] window;
  bit [ML_DUMP_MS_BITS-1:0] dump_ms;
  bit started;
  bit late;

  // WORD 5
  bit [ML_LFSR_BITS-1:0] lfsr[ML_LFSRS];
  bit [19:0] count[ML_LFSRS];

  // WORDS 6 TO 9
  bit [ML_ACC_BITS-1:0] acc_i[ML_CORRELATORS];
  bit [ML_ACC_BITS-1:0] acc_q[ML_CORRELATORS];
  bit [ML_MS_CHIP_BITS-1:0] gen_ms;
  bit [ML_SEC_INDEX_BITS-1:0] sec_index[ML_ARMS];
  bit parity;
  bit [ML_COUNT_SAT_BITS-1:0] gap_count;
  bit [ML_COUNT_SAT_BITS-1:0] blank_count;
  bit [15:0] epoch;
  bit replaced;
  bit overrun;
  bit cl_mark;  // CL state installed in the last slot
  bit [CTX_LAST_BLOCK_BITS-1:0] last_block;

  // CL ENTRY OF THE SLOT, NEVER STORED
  bit cl_armed;
  bit [ML_LFSR_BITS-1:0] cl_state;
  bit [19:0] cl_count;
  bit [OVERLAY_BITS-1:0] cl_state1;  // overlay LFSR 1 of an overlay entry

  // CONFIGURATION FIELDS
  function int profile();
    return int'(lane[CTX_LANE_CFG][CFG_PROFILE_LSB+:ML_PROFILE_BITS]);
  endfunction

  function int dump_period();
    return int'(lane[CTX_LANE_CFG][CFG_DUMP_MS_LSB+:ML_DUMP_MS_BITS]);
  endfunction

  function int dither_shift();
    return int'(lane[CTX_LANE_CFG][CFG_DITHER_LSB+:CFG_DITHER_BITS]);
  endfunction

  function int gate();
    return int'(lane[CTX_LANE_CFG][CFG_GATE_LSB+:CFG_GATE_BITS]);
  endfunction

  function bit raw_log();
    return lane[CTX_LANE_CFG][CFG_RAW_LOG_BIT];
  endfunction

  function bit [ML_LFSR_BITS-1:0] init_state(int k);
    case (k)
      0: return lane[CTX_LANE_INIT0][ML_LFSR_BITS-1:0];
      1: return lane[CTX_LANE_INIT1][ML_LFSR_BITS-1:0];
      default: return lane[CTX_LANE_INIT2][ML_LFSR_BITS-1:0];
    endcase
  endfunction

  function bit [CORR_FIELD_BITS-1:0] corr_field(int j);
    return lane[4+j/2][CORR_FIELD_BITS*(j%2)+:CORR_FIELD_BITS];
  endfunction

  function int corr_offset(int j);
    bit [CORR_FIELD_BITS-1:0] field = corr_field(j);
    return int'(signed'(field[CORR_OFFSET_LSB+:ML_OFFSET_BITS]));
  endfunction

  function int corr_arm(int j);
    bit [CORR_FIELD_BITS-1:0] field = corr_field(j);
    return int'(field[CORR_ARM_BIT]);
  endfunction

  function bit corr_gated(int j);
    bit [CORR_FIELD_BITS-1:0] field = corr_field(j);
    return field[CORR_KIND_BIT];
  endfunction

  function bit corr_boc11(int j);
    bit [CORR_FIELD_BITS-1:0] field = corr_field(j);
    return field[CORR_BOC11_BIT];
  endfunction

  // WEIL MODE FIELDS
  // Arm 0 takes w and p from INIT2, arm 1 from the Weil lane.
  function bit [31:0] weil_setting(int arm);
    return arm == 0 ? lane[CTX_LANE_INIT2] : weil_lane;
  endfunction

  function int weil_index(int arm);
    bit [31:0] value = weil_setting(arm);
    return int'(value[WEIL_W_LSB+:WEIL_INDEX_BITS]);
  endfunction

  function int weil_insert(int arm);
    bit [31:0] value = weil_setting(arm);
    return int'(value[WEIL_P_LSB+:WEIL_INSERT_BITS]);
  endfunction

  function void set_weil(int arm, int w, int p);
    bit [31:0] value = '0;
    value[WEIL_W_LSB+:WEIL_INDEX_BITS]  = WEIL_INDEX_BITS'(w);
    value[WEIL_P_LSB+:WEIL_INSERT_BITS] = WEIL_INSERT_BITS'(p);
    if (arm == 0) lane[CTX_LANE_INIT2] = value;
    else weil_lane = value;
  endfunction

  function bit [OVERLAY_BITS-1:0] overlay_init(int k);
    bit [31:0] value = lane[k == 0 ? CTX_LANE_INIT0 : CTX_LANE_INIT1];
    return value[OVL_INIT_LSB+:OVERLAY_BITS];
  endfunction

  function bit [OVERLAY_BITS-1:0] overlay_taps(int k);
    bit [31:0] value = lane[k == 0 ? CTX_LANE_INIT0 : CTX_LANE_INIT1];
    return value[OVL_TAPS_LSB+:OVERLAY_BITS];
  endfunction

  function void set_overlay(int k, bit [OVERLAY_BITS-1:0] init, bit [OVERLAY_BITS-1:0] taps);
    bit [31:0] value = '0;
    value[OVL_INIT_LSB+:OVERLAY_BITS] = init;
    value[OVL_TAPS_LSB+:OVERLAY_BITS] = taps;
    lane[k == 0 ? CTX_LANE_INIT0 : CTX_LANE_INIT1] = value;
  endfunction

  // Word 5 in Weil mode. The overlay states sit in the LFSR 0 and 1 fields,
  // T and the TMBOC slot in the LFSR 2 field and the overlay count in counter 0.
  localparam int WeilSlotShift = CTX_WEIL_SLOT_LSB - CTX_WEIL_INDEX_LSB;

  function int code_index();
    return int'(lfsr[2][WEIL_LENGTH_BITS-1:0]);
  endfunction

  function int tmboc_slot();
    return int'(lfsr[2][WeilSlotShift+:TMBOC_SLOT_BITS]);
  endfunction

  function void set_code_index(int t, int slot);
    lfsr[2] = '0;
    lfsr[2][WEIL_LENGTH_BITS-1:0] = WEIL_LENGTH_BITS'(t);
    lfsr[2][WeilSlotShift+:TMBOC_SLOT_BITS] = TMBOC_SLOT_BITS'(slot);
  endfunction

  function bit [OVERLAY_BITS-1:0] overlay_state(int k);
    return lfsr[k][OVERLAY_BITS-1:0];
  endfunction

  function int overlay_count();
    return int'(count[0][OVERLAY_COUNT_BITS-1:0]);
  endfunction

  function void set_overlay_state(bit [OVERLAY_BITS-1:0] state0, bit [OVERLAY_BITS-1:0] state1,
                                  int overlay_count_value);
    lfsr[0]  = ML_LFSR_BITS'(state0);
    lfsr[1]  = ML_LFSR_BITS'(state1);
    count[0] = '0;
    count[0][OVERLAY_COUNT_BITS-1:0] = OVERLAY_COUNT_BITS'(overlay_count_value);
  endfunction

  function void set_cfg(int profile_index, int dump_ms_period, int dither_k, int gate_half,
                        bit raw);
    bit [31:0] value = '0;
    value[CFG_PROFILE_LSB+:ML_PROFILE_BITS] = ML_PROFILE_BITS'(profile_index);
    value[CFG_DUMP_MS_LSB+:ML_DUMP_MS_BITS] = ML_DUMP_MS_BITS'(dump_ms_period);
    value[CFG_DITHER_LSB+:CFG_DITHER_BITS] = CFG_DITHER_BITS'(dither_k);
    value[CFG_GATE_LSB+:CFG_GATE_BITS] = CFG_GATE_BITS'(gate_half);
    value[CFG_RAW_LOG_BIT] = raw;
    lane[CTX_LANE_CFG] = value;
  endfunction

  function void set_corr(int j, int offset, int arm, bit gated, bit boc11_only = 1'b0);
    bit [CORR_FIELD_BITS-1:0] field = '0;
    field[CORR_OFFSET_LSB+:ML_OFFSET_BITS] = ML_OFFSET_BITS'(offset);
    field[CORR_ARM_BIT] = arm[0];
    field[CORR_KIND_BIT] = gated;
    field[CORR_BOC11_BIT] = boc11_only;
    lane[4+j/2][CORR_FIELD_BITS*(j%2)+:CORR_FIELD_BITS] = field;
  endfunction

  // WORD PACKING
  function ml_word_t pack(int w);
    ml_word_t word = '0;
    case (w)
      0, 1, 2: word = {lane[4*w+3], lane[4*w+2], lane[4*w+1], lane[4*w]};
      CTX_W_PHASE: begin
        word[CTX_CARRIER_PHASE_LSB+:32] = carrier_phase;
        word[CTX_CARRIER_CYCLES_LSB+:32] = carrier_cycles;
        word[CTX_CODE_FRACTION_LSB+:32] = code_fraction;
        word[CTX_CHIP_COUNT_LSB+:32] = chip_count;
      end
      CTX_W_RATE: begin
        word[CTX_CARRIER_RATE_LSB+:32] = carrier_rate;
        word[CTX_CODE_RATE_LSB+:32] = code_rate;
        word[CTX_DITHER_STATE_LSB+:32] = dither;
        word[CTX_WINDOW_LSB+:ML_WINDOW_BITS] = window;
        word[CTX_DUMP_MS_COUNT_LSB+:ML_DUMP_MS_BITS] = dump_ms;
        word[CTX_FLAG_STARTED_BIT] = started;
        word[CTX_FLAG_LATE_BIT] = late;
      end
      CTX_W_CODE: begin
        word[CTX_LFSR0_LSB+:ML_LFSR_BITS] = lfsr[0];
        word[CTX_LFSR1_LSB+:ML_LFSR_BITS] = lfsr[1];
        word[CTX_LFSR2_LSB+:ML_LFSR_BITS] = lfsr[2];
        word[CTX_COUNT0_LSB+:CTX_COUNT0_BITS] = count[0][CTX_COUNT0_BITS-1:0];
        word[CTX_COUNT1_LSB+:CTX_COUNT1_BITS] = count[1][CTX_COUNT1_BITS-1:0];
        word[CTX_COUNT2_LSB+:CTX_COUNT2_BITS] = count[2][CTX_COUNT2_BITS-1:0];
      end
      default: begin
        int k = w - CTX_W_ACC0;
        word[0+:ML_ACC_BITS] = acc_i[2*k];
        word[ML_ACC_BITS+:ML_ACC_BITS] = acc_q[2*k];
        word[2*ML_ACC_BITS+:ML_ACC_BITS] = acc_i[2*k+1];
        word[3*ML_ACC_BITS+:ML_ACC_BITS] = acc_q[2*k+1];
        case (w)
          CTX_W_ACC0: begin
            word[CTX_GEN_MS_CHIP_LSB+:ML_MS_CHIP_BITS] = gen_ms;
            word[CTX_SEC_INDEX0_LSB+:ML_SEC_INDEX_BITS] = sec_index[0];
            word[CTX_GEN_PARITY_BIT] = parity;
          end
          CTX_W_ACC1: begin
            word[CTX_GAP_COUNT_LSB+:ML_COUNT_SAT_BITS]   = gap_count;
            word[CTX_BLANK_COUNT_LSB+:ML_COUNT_SAT_BITS] = blank_count;
          end
          CTX_W_ACC2: begin
            word[CTX_EPOCH_COUNT_LSB+:16] = epoch;
            word[CTX_FLAG_REPLACED_BIT] = replaced;
            word[CTX_FLAG_OVERRUN_BIT] = overrun;
            word[CTX_FLAG_CL_BIT] = cl_mark;
          end
          default: begin
            word[CTX_SEC_INDEX1_LSB+:ML_SEC_INDEX_BITS]   = sec_index[1];
            word[CTX_LAST_BLOCK_LSB+:CTX_LAST_BLOCK_BITS] = last_block;
          end
        endcase
      end
    endcase
    return word;
  endfunction

  function void unpack(int w, ml_word_t word);
    case (w)
      0, 1, 2: for (int l = 0; l < ML_CTX_LANES; l++) lane[4*w+l] = word[32*l+:32];
      CTX_W_PHASE: begin
        carrier_phase = word[CTX_CARRIER_PHASE_LSB+:32];
        carrier_cycles = word[CTX_CARRIER_CYCLES_LSB+:32];
        code_fraction = word[CTX_CODE_FRACTION_LSB+:32];
        chip_count = word[CTX_CHIP_COUNT_LSB+:32];
      end
      CTX_W_RATE: begin
        carrier_rate = word[CTX_CARRIER_RATE_LSB+:32];
        code_rate = word[CTX_CODE_RATE_LSB+:32];
        dither = word[CTX_DITHER_STATE_LSB+:32];
        window = word[CTX_WINDOW_LSB+:ML_WINDOW_BITS];
        dump_ms = word[CTX_DUMP_MS_COUNT_LSB+:ML_DUMP_MS_BITS];
        started = word[CTX_FLAG_STARTED_BIT];
        late = word[CTX_FLAG_LATE_BIT];
      end
      CTX_W_CODE: begin
        lfsr[0]  = word[CTX_LFSR0_LSB+:ML_LFSR_BITS];
        lfsr[1]  = word[CTX_LFSR1_LSB+:ML_LFSR_BITS];
        lfsr[2]  = word[CTX_LFSR2_LSB+:ML_LFSR_BITS];
        count[0] = 20'(word[CTX_COUNT0_LSB+:CTX_COUNT0_BITS]);
        count[1] = 20'(word[CTX_COUNT1_LSB+:CTX_COUNT1_BITS]);
        count[2] = 20'(word[CTX_COUNT2_LSB+:CTX_COUNT2_BITS]);
      end
      default: begin
        int k = w - CTX_W_ACC0;
        acc_i[2*k]   = word[0+:ML_ACC_BITS];
        acc_q[2*k]   = word[ML_ACC_BITS+:ML_ACC_BITS];
        acc_i[2*k+1] = word[2*ML_ACC_BITS+:ML_ACC_BITS];
        acc_q[2*k+1] = word[3*ML_ACC_BITS+:ML_ACC_BITS];
        case (w)
          CTX_W_ACC0: begin
            gen_ms = word[CTX_GEN_MS_CHIP_LSB+:ML_MS_CHIP_BITS];
            sec_index[0] = word[CTX_SEC_INDEX0_LSB+:ML_SEC_INDEX_BITS];
            parity = word[CTX_GEN_PARITY_BIT];
          end
          CTX_W_ACC1: begin
            gap_count   = word[CTX_GAP_COUNT_LSB+:ML_COUNT_SAT_BITS];
            blank_count = word[CTX_BLANK_COUNT_LSB+:ML_COUNT_SAT_BITS];
          end
          CTX_W_ACC2: begin
            epoch = word[CTX_EPOCH_COUNT_LSB+:16];
            replaced = word[CTX_FLAG_REPLACED_BIT];
            overrun = word[CTX_FLAG_OVERRUN_BIT];
            cl_mark = word[CTX_FLAG_CL_BIT];
          end
          default: begin
            sec_index[1] = word[CTX_SEC_INDEX1_LSB+:ML_SEC_INDEX_BITS];
            last_block   = word[CTX_LAST_BLOCK_LSB+:CTX_LAST_BLOCK_BITS];
          end
        endcase
      end
    endcase
  endfunction

  function ml_word_t lane_word(int l);
    return pack(l / ML_CTX_LANES);
  endfunction

  function bit [31:0] read_lane(int l);
    ml_word_t word;
    if (l == CTX_LANE_WEIL) return weil_lane;
    word = pack(l / ML_CTX_LANES);
    return word[32*(l%ML_CTX_LANES)+:32];
  endfunction

  function void write_lane(int l, bit [31:0] value);
    ml_word_t word;
    if (l == CTX_LANE_WEIL) begin
      weil_lane = value;
      return;
    end
    word = pack(l / ML_CTX_LANES);
    word[32*(l%ML_CTX_LANES)+:32] = value;
    unpack(l / ML_CTX_LANES, word);
  endfunction

  function ml_ctx copy();
    ml_ctx other = new();
    for (int w = 0; w < ML_CTX_WORDS; w++) other.unpack(w, pack(w));
    other.weil_lane = weil_lane;
    return other;
  endfunction

  // Returns the first differing word, or -1 when every word matches.
  function int compare(ml_ctx other, int first_word = 0);
    for (int w = first_word; w < ML_CTX_WORDS; w++) if (pack(w) != other.pack(w)) return w;
    return -1;
  endfunction
endclass
