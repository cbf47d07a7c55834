// PROFILE KINDS, ALSO THE PROFILE NUMBERS THE TESTS PROGRAM
typedef enum int {
  KIND_CA     = 0,
  KIND_L2C    = 1,
  KIND_DETECT = 2,
  KIND_L5     = 3,
  KIND_L1C    = 4   // programmed into whichever profile a test picks
} ml_kind_e;

// Test polynomials of our own, as Galois masks, all checked for maximal length.
localparam bit [26:0] TAPS_G1 = 27'h204;
localparam bit [26:0] TAPS_G2 = 27'h20D;
localparam bit [26:0] TAPS_CM = 27'h400_0013;
localparam bit [26:0] TAPS_CL = 27'h400_0094;
localparam bit [26:0] TAPS_XA = 27'h101A;
localparam bit [26:0] TAPS_XB = 27'h1045;
localparam int unsigned CM_LENGTH = 10230;
localparam int unsigned CL_LENGTH = 767250;
localparam int unsigned XA_LENGTH = 8190;
localparam bit [19:0] NH10 = 20'b0000_0000_0010_1011_0000;  // 0000110101, first bit in bit 0
localparam bit [19:0] NH20 = 20'b0111_0010_1011_0010_0000;  // 00000100110101001110

// L1C (IS-GPS-800, sections 3.2.1 and 3.2.2)
localparam int unsigned L1C_WEIL_LENGTH = 10223;
localparam int unsigned L1C_CHIPS = 10230;
localparam int unsigned L1C_MS_CHIPS = 1023;
localparam int unsigned L1C_PERIOD_MS = 10;
localparam bit [6:0] L1C_PAD = 7'h16;  // chips 0, 1, 1, 0, 1, 0, 0 from bit 0
localparam bit [32:0] L1C_TMBOC_MASK = 33'h0_2000_0051;  // slots 0, 4, 6 and 29
localparam int unsigned L1C_OVERLAY_LENGTH = 1800;
localparam real L1C_PILOT_SHARE = 0.75;
localparam int unsigned L1C_TABLE_BITS = L1C_WEIL_LENGTH + 64;

// LEGENDRE SEQUENCE
// Built once from the squares modulo N, so the testbench never reads a stored table.
bit legendre_bits[];

function automatic void legendre_build(int unsigned n);
  if (legendre_bits.size() == n) return;
  legendre_bits = new[n];
  foreach (legendre_bits[k]) legendre_bits[k] = 0;
  for (longint unsigned x = 1; x <= (n - 1) / 2; x++) legendre_bits[(x*x)%n] = 1;
endfunction

function automatic bit legendre(int unsigned k);
  legendre_build(L1C_WEIL_LENGTH);
  return legendre_bits[k%L1C_WEIL_LENGTH];
endfunction

// Chip t of a Weil code with index w, insertion index p and the L1C pad
function automatic bit weil_chip(int unsigned w, int unsigned p, int unsigned t,
                                 bit [6:0] pad = L1C_PAD);
  int unsigned u;
  if (t + 1 >= p && t <= p + 5) return pad[t+1-p];
  u = t < p - 1 ? t : t - 7;
  return legendre(u) ^ legendre((u + w) % L1C_WEIL_LENGTH);
endfunction

// Table word k as firmware loads it: bit j is L((32 k + j) mod N)
function automatic bit [31:0] legendre_word(int unsigned k);
  bit [31:0] word;
  for (int j = 0; j < 32; j++) word[j] = legendre(32 * k + j);
  return word;
endfunction

// OVERLAY POLYNOMIALS
// Eleven-stage Galois masks of our own with period 2,047, found by stepping each candidate.
bit [10:0] overlay_masks[$];

function automatic bit [10:0] overlay_step(bit [10:0] state, bit [10:0] taps);
  return state[0] ? (state >> 1) ^ taps : state >> 1;
endfunction

function automatic int unsigned overlay_period(bit [10:0] taps);
  bit [10:0] state = 11'h1;
  int unsigned steps = 0;
  do begin
    state = overlay_step(state, taps);
    steps++;
  end while (state != 11'h1 && steps < 4096);
  return steps;
endfunction

function automatic bit [10:0] overlay_taps(int unsigned index);
  if (overlay_masks.size() == 0)
    for (int mask = 11'h401; mask < 12'h800; mask += 2)
    if (overlay_period(11'(mask)) == 2047) overlay_masks.push_back(11'(mask));
  return overlay_masks[index%overlay_masks.size()];
endfunction

// SATELLITE CODES OF THE TESTS
// Arm 0 is the data component and arm 1 the pilot.
typedef struct {
  int unsigned weil[ML_ARMS];
  int unsigned insert[ML_ARMS];
  bit [10:0]   taps[2];
  bit [10:0]   start[2];
  bit [1:0]    select;
  int unsigned overlay_bit;  // overlay bit of the code period that starts at RF sample 0
} ml_l1c_code_t;

function automatic ml_l1c_code_t l1c_code(int prn);
  ml_l1c_code_t code;
  ml_random random = new(64'h5EED_0000 + 64'(prn));
  for (int a = 0; a < ML_ARMS; a++) begin
    code.weil[a]   = random.range(1, L1C_WEIL_LENGTH - 1);
    code.insert[a] = random.range(1, L1C_WEIL_LENGTH);
  end
  code.taps[0] = overlay_taps(random.range(0, 999));
  code.taps[1] = overlay_taps(random.range(0, 999));
  code.start[0] = 11'(random.range(1, 2047));
  code.start[1] = 11'(random.range(1, 2047));
  code.select = prn % 3 == 0 ? 2'b11 : 2'b01;
  code.overlay_bit = random.range(0, L1C_OVERLAY_LENGTH - 1);
  return code;
endfunction

// Configuration lanes of a channel on the code: INIT0, INIT1, INIT2 and the Weil lane
function automatic bit [31:0] l1c_lane(ml_l1c_code_t code, int lane);
  case (lane)
    CTX_LANE_INIT0, CTX_LANE_INIT1: begin
      int k = lane - CTX_LANE_INIT0;
      return 32'(code.start[k]) << OVL_INIT_LSB | 32'(code.taps[k]) << OVL_TAPS_LSB;
    end
    CTX_LANE_INIT2: return 32'(code.weil[0]) << WEIL_W_LSB | 32'(code.insert[0]) << WEIL_P_LSB;
    default: return 32'(code.weil[1]) << WEIL_W_LSB | 32'(code.insert[1]) << WEIL_P_LSB;
  endcase
endfunction

// Overlay bit k of a code, with the cut at the overlay length
function automatic bit l1c_overlay_bit(ml_l1c_code_t code, int unsigned k,
                                       int unsigned length = L1C_OVERLAY_LENGTH);
  bit [10:0] state[2] = code.start;
  if (length != 0) k = k % length;
  repeat (k) for (int j = 0; j < 2; j++) state[j] = overlay_step(state[j], code.taps[j]);
  return (code.select[0] & state[0][0]) ^ (code.select[1] & state[1][0]);
endfunction

class ml_profile;
  bit [26:0]   taps[ML_LFSRS];
  int unsigned short_count[ML_LFSRS];
  bit [1:0]    lfsr_slots[ML_LFSRS];
  bit [2:0]    restart;
  bit [2:0]    select[ML_ARMS];
  bit [1:0]    arm_slots[ML_ARMS];
  int unsigned ms_chips;
  int unsigned period_ms;
  bit [19:0]   sec_code[ML_ARMS];
  int unsigned sec_length[ML_ARMS];
  bit [1:0]    weil_arms;
  bit [1:0]    modulation[ML_ARMS];
  bit [1:0]    overlay_select;
  bit [6:0]    pad;
  int unsigned weil_length;
  bit [32:0]   tmboc_mask;
  int unsigned overlay_length;

  function new(ml_kind_e kind);
    for (int k = 0; k < ML_LFSRS; k++) begin
      taps[k] = 0;
      short_count[k] = 0;
      lfsr_slots[k] = 0;
    end
    for (int a = 0; a < ML_ARMS; a++) begin
      select[a] = 0;
      arm_slots[a] = 0;
      sec_code[a] = 0;
      sec_length[a] = 0;
    end
    restart = 0;
    weil_arms = 0;
    modulation = '{MOD_BPSK, MOD_BPSK};
    overlay_select = 0;
    pad = 0;
    weil_length = 0;
    tmboc_mask = 0;
    overlay_length = 0;
    case (kind)
      KIND_CA: begin
        taps = '{TAPS_G1, TAPS_G2, 27'h0};
        lfsr_slots = '{2'b11, 2'b11, 2'b00};
        select = '{3'b011, 3'b000};
        arm_slots = '{2'b11, 2'b00};
        ms_chips = 1023;
        period_ms = 1;
      end
      KIND_L2C: begin
        taps = '{TAPS_CL, TAPS_CM, 27'h0};
        short_count = '{CL_LENGTH, CM_LENGTH, 0};
        lfsr_slots = '{2'b10, 2'b01, 2'b00};
        select = '{3'b010, 3'b001};
        arm_slots = '{2'b01, 2'b10};
        ms_chips = 1023;
        period_ms = 20;
      end
      KIND_DETECT: begin
        taps = '{TAPS_G1, TAPS_CM, TAPS_G2};
        short_count = '{0, CM_LENGTH, 0};
        lfsr_slots = '{2'b11, 2'b01, 2'b11};
        select = '{3'b010, 3'b101};
        arm_slots = '{2'b01, 2'b11};
        ms_chips = 1023;
        period_ms = 20;
      end
      KIND_L1C: begin
        arm_slots = '{2'b11, 2'b11};
        ms_chips = L1C_MS_CHIPS;
        period_ms = L1C_PERIOD_MS;
        weil_arms = 2'b11;
        modulation = '{MOD_BOC11, MOD_TMBOC};
        overlay_select = 2'b01;
        pad = L1C_PAD;
        weil_length = L1C_WEIL_LENGTH;
        tmboc_mask = L1C_TMBOC_MASK;
        overlay_length = L1C_OVERLAY_LENGTH;
      end
      default: begin
        taps = '{TAPS_XA, TAPS_XB, TAPS_XB};
        short_count = '{XA_LENGTH, 0, 0};
        lfsr_slots = '{2'b11, 2'b11, 2'b11};
        restart = 3'b111;
        select = '{3'b011, 3'b101};
        arm_slots = '{2'b11, 2'b11};
        ms_chips = 10230;
        period_ms = 1;
        sec_code = '{NH10, NH20};
        sec_length = '{10, 20};
      end
    endcase
  endfunction

  // Register image of the profile page, in register order
  function bit [31:0] register_value(int index);
    case (index)
      PROF_TAPS0, PROF_TAPS1, PROF_TAPS2: return 32'(taps[index-PROF_TAPS0]);
      PROF_SHORT0: return 32'(short_count[0]);
      PROF_SHORT1: return 32'(short_count[1]);
      PROF_SHORT2: return 32'(short_count[2]);
      PROF_CLOCK:
      return 32'(lfsr_slots[0]) << PCLK_SLOTS0_LSB | 32'(lfsr_slots[1]) << PCLK_SLOTS1_LSB |
          32'(lfsr_slots[2]) << PCLK_SLOTS2_LSB | 32'(restart) << PCLK_RESTART_LSB;
      PROF_ARM:
      return 32'(select[0]) << PARM_SELECT0_LSB | 32'(arm_slots[0]) << PARM_SLOTS0_LSB |
          32'(select[1]) << PARM_SELECT1_LSB | 32'(arm_slots[1]) << PARM_SLOTS1_LSB;
      PROF_PERIOD: return 32'(ms_chips) << PPER_MS_CHIPS_LSB | 32'(period_ms) << PPER_PERIOD_MS_LSB;
      PROF_SEC0: return 32'(sec_code[0]) << PSEC_CODE_LSB | 32'(sec_length[0]) << PSEC_LENGTH_LSB;
      PROF_SEC1: return 32'(sec_code[1]) << PSEC_CODE_LSB | 32'(sec_length[1]) << PSEC_LENGTH_LSB;
      PROF_WEIL:
      return 32'(weil_arms) << PWEIL_ARMS_LSB | 32'(modulation[0]) << PWEIL_MOD0_LSB |
          32'(modulation[1]) << PWEIL_MOD1_LSB | 32'(overlay_select) << PWEIL_OVERLAY_LSB |
          32'(pad) << PWEIL_PAD_LSB | 32'(weil_length) << PWEIL_LENGTH_LSB;
      PROF_TMBOC: return tmboc_mask[31:0];
      PROF_OVERLAY:
      return 32'(tmboc_mask[32]) << POVL_TMBOC_TOP_BIT | 32'(overlay_length) << POVL_LENGTH_LSB;
      default: return 0;
    endcase
  endfunction

  function bit dump_period_legal(int unsigned period);
    if (period < 1 || period > ML_DUMP_MS_MAX) return 0;
    return (period_ms % period) == 0 || (period % period_ms) == 0;
  endfunction
endclass

function automatic bit [26:0] galois_step(bit [26:0] state, bit [26:0] taps);
  return state[0] ? (state >> 1) ^ taps : state >> 1;
endfunction

// Initial states of satellite prn (1 to 63) for a kind
function automatic void satellite_init(ml_kind_e kind, int prn, output bit [26:0] init[ML_LFSRS]);
  bit [26:0] g2, cm, cl, xb_i, xb_q;
  g2   = 27'h3FF;
  xb_i = 27'h1FFF;
  for (int step = 0; step < 31 * prn; step++) g2 = galois_step(g2, TAPS_G2);
  for (int step = 0; step < 113 * prn; step++) xb_i = galois_step(xb_i, TAPS_XB);
  xb_q = xb_i;
  for (int step = 0; step < 4001; step++) xb_q = galois_step(xb_q, TAPS_XB);
  cm = 27'(32'h0123_4567 * prn + 32'h9E37_79B9) | 27'h1;
  cl = 27'(32'h89AB_CDEF * prn + 32'h7F4A_7C15) | 27'h2;
  case (kind)
    KIND_CA: init = '{27'h3FF, g2, 27'h0};
    KIND_L2C: init = '{cl, cm, 27'h0};
    KIND_DETECT: init = '{27'h3FF, cm, g2};
    default: init = '{27'h1FFF, xb_i, xb_q};
  endcase
endfunction

class ml_code_gen;
  ml_profile          profile;
  bit          [26:0] init     [ML_LFSRS];
  bit          [26:0] state    [ML_LFSRS];
  int unsigned        counter  [ML_LFSRS];
  int unsigned        ms_count;
  bit                 parity;
  int unsigned        sec_index[ ML_ARMS];

  // WEIL MODE
  ml_l1c_code_t       weil;
  int unsigned        index;  // code index of the next chip
  bit          [10:0] overlay[2];
  int unsigned        overlay_count;
  int unsigned        overlay_bits;  // overlay clocks since reset, the code period number
  bit                 tmboc;  // the last chip sits in a BOC(6,1) slot
  bit                 overlay_bit;
  bit                 first;

  function new(ml_profile profile, bit [26:0] init[ML_LFSRS]);
    this.profile = profile;
    this.init = init;
    reset();
  endfunction

  function void reset();
    for (int k = 0; k < ML_LFSRS; k++) begin
      state[k]   = init[k];
      counter[k] = 0;
    end
    ms_count = 0;
    parity = 0;
    sec_index = '{0, 0};
    index = 0;
    overlay = weil.start;
    overlay_count = 0;
    overlay_bits = 0;
    tmboc = 0;
    first = 1;
  endfunction

  // Puts the generator on an L1C code at chip 0 of the code period that carries overlay bit
  // code.overlay_bit.
  function void set_weil(ml_l1c_code_t code);
    weil = code;
    reset();
    repeat (code.overlay_bit) clock_overlay();
    overlay_bits = 0;
  endfunction

  function void clock_overlay();
    if (profile.overlay_length != 0 && overlay_count + 1 == profile.overlay_length) begin
      overlay = weil.start;
      overlay_count = 0;
    end else begin
      for (int j = 0; j < 2; j++) overlay[j] = overlay_step(overlay[j], weil.taps[j]);
      overlay_count = (overlay_count + 1) % 2048;
    end
    overlay_bits++;
  endfunction

  function void next_weil_chip(output int references[ML_ARMS], output bit ms_start);
    ms_start = ms_count == 0;
    if (index == 0 && !first) clock_overlay();
    first = 0;
    overlay_bit = (weil.select[0] & overlay[0][0]) ^ (weil.select[1] & overlay[1][0]);
    for (int a = 0; a < ML_ARMS; a++) begin
      bit chip = weil_chip(weil.weil[a], weil.insert[a], index, profile.pad);
      if (a == ML_ARM_PILOT) chip ^= overlay_bit;
      references[a] = profile.arm_slots[a] == 0 ? 0 : chip ? -1 : 1;
    end
    tmboc = profile.tmboc_mask[index%TMBOC_SLOTS];
    index = (index + 1) % (profile.weil_length + WEIL_PAD_CHIPS);
    ms_count = (ms_count + 1) % profile.ms_chips;
  endfunction

  // One composite chip, references +1, -1 or 0 per arm
  function void next_chip(output int references[ML_ARMS], output bit ms_start);
    if (profile.weil_arms != 0) begin
      next_weil_chip(references, ms_start);
      return;
    end
    ms_start = ms_count == 0;
    for (int a = 0; a < ML_ARMS; a++) begin
      bit chip = 0;
      references[a] = 0;
      if (profile.arm_slots[a][parity]) begin
        for (int k = 0; k < ML_LFSRS; k++) if (profile.select[a][k]) chip ^= state[k][0];
        if (profile.sec_length[a] != 0 && profile.sec_code[a][sec_index[a]]) chip = !chip;
        references[a] = chip ? -1 : 1;
      end
    end

    for (int k = 0; k < ML_LFSRS; k++) begin
      if (profile.lfsr_slots[k][parity]) begin
        if (profile.short_count[k] != 0 && counter[k] + 1 == profile.short_count[k]) begin
          state[k]   = init[k];
          counter[k] = 0;
        end else begin
          state[k] = galois_step(state[k], profile.taps[k]);
          counter[k]++;
        end
      end
    end

    ms_count++;
    if (ms_count == profile.ms_chips) begin
      ms_count = 0;
      for (int k = 0; k < ML_LFSRS; k++)
      if (profile.restart[k]) begin
        state[k]   = init[k];
        counter[k] = 0;
      end
      for (int a = 0; a < ML_ARMS; a++)
      if (profile.sec_length[a] != 0) sec_index[a] = (sec_index[a] + 1) % profile.sec_length[a];
    end
    parity = !parity;
  endfunction
endclass
