// PROFILE KINDS, ALSO THE PROFILE NUMBERS THE TESTS PROGRAM
typedef enum int {
  KIND_CA     = 0,
  KIND_L2C    = 1,
  KIND_DETECT = 2,
  KIND_L5     = 3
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
  endfunction

  // One composite chip, references +1, -1 or 0 per arm
  function void next_chip(output int references[ML_ARMS], output bit ms_start);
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
