// Up to eight prompt advances of a parked channel in one cycle, combinational.
module ml_cgen_slew_step (
    step_profile,
    step_init,
    step_chips,
    step_chip_on,
    step_ms_end,
    step_clocked,
    step_reload,
    step_advance,
    step_dump_period,
    step_lfsr_in,
    step_distance0_in,
    step_distance1_in,
    step_distance2_in,
    step_ms_distance_in,
    step_ms_chip_in,
    step_parity_in,
    step_sec_index0_in,
    step_sec_index1_in,
    step_window_in,
    step_dump_ms_in,
    step_plan_chips,
    step_plan_parity,
    step_plan_distance0,
    step_plan_distance1,
    step_plan_distance2,
    step_plan_ms_distance,
    step_weil,
    step_weil_length,
    step_weil_index_in,
    step_weil_distance_in,
    step_weil_slot_in,
    step_overlay_init,
    step_overlay_taps,
    step_overlay_in,
    step_overlay_count_in,
    step_lfsr_out,
    step_distance0_out,
    step_distance1_out,
    step_distance2_out,
    step_ms_distance_out,
    step_ms_chip_out,
    step_parity_out,
    step_sec_index0_out,
    step_sec_index1_out,
    step_window_out,
    step_dump_ms_out,
    step_plan_chip_on,
    step_plan_ms_end,
    step_plan_clocked,
    step_plan_reload,
    step_weil_index_out,
    step_weil_distance_out,
    step_weil_slot_out,
    step_overlay_out,
    step_overlay_count_out
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_profile.vh"

  input wire [PBUS_BITS-1:0] step_profile;
  input wire [ML_LFSRS*ML_LFSR_BITS-1:0] step_init;
  input wire [ML_SLEW_STEP_BITS-1:0] step_chips;  // 0 to 8 composite chips
  input wire [ML_SLEW_CHIPS_PER_CYCLE-1:0] step_chip_on;  // sub-steps taken
  input wire [ML_SLEW_CHIPS_PER_CYCLE-1:0] step_ms_end;  // sub-step that ends a millisecond
  input wire [ML_LFSRS*ML_SLEW_CHIPS_PER_CYCLE-1:0] step_clocked;  // LFSR clocks, eight per LFSR
  input wire [ML_LFSRS*ML_SLEW_CHIPS_PER_CYCLE-1:0] step_reload;  // LFSR reloads, eight per LFSR
  input wire step_advance;  // 1 for prompt advances, 0 for the INIT fill
  input wire [ML_DUMP_MS_BITS-1:0] step_dump_period;
  input wire [ML_LFSRS*ML_LFSR_BITS-1:0] step_lfsr_in;
  input wire [CTX_COUNT0_BITS-1:0] step_distance0_in;
  input wire [CTX_COUNT1_BITS-1:0] step_distance1_in;
  input wire [CTX_COUNT2_BITS-1:0] step_distance2_in;
  input wire [ML_MS_CHIP_BITS-1:0] step_ms_distance_in;  // chips left before the millisecond end
  input wire [ML_MS_CHIP_BITS-1:0] step_ms_chip_in;
  input wire step_parity_in;
  input wire [ML_SEC_INDEX_BITS-1:0] step_sec_index0_in;
  input wire [ML_SEC_INDEX_BITS-1:0] step_sec_index1_in;
  input wire [ML_WINDOW_BITS-1:0] step_window_in;
  input wire [ML_DUMP_MS_BITS-1:0] step_dump_ms_in;
  input wire [ML_SLEW_STEP_BITS-1:0] step_plan_chips;  // chips of the next cycle
  input wire step_plan_parity;
  input wire [CTX_COUNT0_BITS-1:0] step_plan_distance0;
  input wire [CTX_COUNT1_BITS-1:0] step_plan_distance1;
  input wire [CTX_COUNT2_BITS-1:0] step_plan_distance2;
  input wire [ML_MS_CHIP_BITS-1:0] step_plan_ms_distance;
  input wire step_weil;  // the profile is in Weil mode
  input wire [WEIL_LENGTH_BITS:0] step_weil_length;  // code length N + 7
  input wire [WEIL_LENGTH_BITS-1:0] step_weil_index_in;  // index of the next chip made
  input wire [WEIL_LENGTH_BITS-1:0] step_weil_distance_in;  // chips before index N + 6
  input wire [TMBOC_SLOT_BITS-1:0] step_weil_slot_in;  // TMBOC slot of window entry 0
  input wire [2*OVERLAY_BITS-1:0] step_overlay_init;
  input wire [2*OVERLAY_BITS-1:0] step_overlay_taps;
  input wire [2*OVERLAY_BITS-1:0] step_overlay_in;
  input wire [OVERLAY_COUNT_BITS-1:0] step_overlay_count_in;
  output wire [ML_LFSRS*ML_LFSR_BITS-1:0] step_lfsr_out;
  output wire [CTX_COUNT0_BITS-1:0] step_distance0_out;
  output wire [CTX_COUNT1_BITS-1:0] step_distance1_out;
  output wire [CTX_COUNT2_BITS-1:0] step_distance2_out;
  output wire [ML_MS_CHIP_BITS-1:0] step_ms_distance_out;
  output wire [ML_MS_CHIP_BITS-1:0] step_ms_chip_out;
  output wire step_parity_out;
  output wire [ML_SEC_INDEX_BITS-1:0] step_sec_index0_out;
  output wire [ML_SEC_INDEX_BITS-1:0] step_sec_index1_out;
  output wire [ML_WINDOW_BITS-1:0] step_window_out;
  output wire [ML_DUMP_MS_BITS-1:0] step_dump_ms_out;
  output reg [ML_SLEW_CHIPS_PER_CYCLE-1:0] step_plan_chip_on;
  output reg [ML_SLEW_CHIPS_PER_CYCLE-1:0] step_plan_ms_end;
  output wire [ML_LFSRS*ML_SLEW_CHIPS_PER_CYCLE-1:0] step_plan_clocked;
  output wire [ML_LFSRS*ML_SLEW_CHIPS_PER_CYCLE-1:0] step_plan_reload;
  output wire [WEIL_LENGTH_BITS-1:0] step_weil_index_out;
  output wire [WEIL_LENGTH_BITS-1:0] step_weil_distance_out;
  output wire [TMBOC_SLOT_BITS-1:0] step_weil_slot_out;
  output wire [2*OVERLAY_BITS-1:0] step_overlay_out;
  output wire [OVERLAY_COUNT_BITS-1:0] step_overlay_count_out;

  localparam integer STEPS = ML_SLEW_CHIPS_PER_CYCLE;
  localparam integer STEP_COUNT_BITS = 4;
  localparam integer NEAR_BITS = 3;
  localparam integer SLOT_BITS = 2;
  localparam integer SELECT_BITS = 3;
  localparam integer SEC_SPAN = 1 << ML_SEC_INDEX_BITS;
  localparam integer OLD_ENTRIES = ML_WINDOW_CHIPS;
  localparam integer CHAIN_ENTRIES = OLD_ENTRIES + STEPS;
  localparam integer CHAIN_BITS = CHAIN_ENTRIES * ML_WINDOW_ENTRY_BITS;
  localparam integer PROMPT_ENTRY = 2;

  integer plan_step;
  integer chain_step;
  integer shift_step;
  integer mark_step;

  // PROFILE FIELDS
  wire [CTX_COUNT0_BITS-1:0] short0 = step_profile[PBUS_SHORT0_LSB+:CTX_COUNT0_BITS];
  wire [CTX_COUNT1_BITS-1:0] short1 = step_profile[PBUS_SHORT1_LSB+:CTX_COUNT1_BITS];
  wire [CTX_COUNT2_BITS-1:0] short2 = step_profile[PBUS_SHORT2_LSB+:CTX_COUNT2_BITS];
  wire [SLOT_BITS*ML_LFSRS-1:0] lfsr_slots = step_profile[PBUS_CLOCK_LSB+:SLOT_BITS*ML_LFSRS];
  wire [ML_LFSRS-1:0] restart = step_profile[PBUS_CLOCK_LSB+SLOT_BITS*ML_LFSRS+:ML_LFSRS];
  wire [SELECT_BITS-1:0] select0 = step_profile[PBUS_ARM_LSB+:SELECT_BITS];
  wire [SLOT_BITS-1:0] arm_slots0 = step_profile[PBUS_ARM_LSB+SELECT_BITS+:SLOT_BITS];
  wire [SELECT_BITS-1:0] select1 = step_profile[PBUS_ARM_LSB+SELECT_BITS+SLOT_BITS+:SELECT_BITS];
  wire [SLOT_BITS-1:0] arm_slots1 = step_profile[PBUS_ARM_LSB+2*SELECT_BITS+SLOT_BITS+:SLOT_BITS];
  wire [ML_MS_CHIP_BITS-1:0] ms_chips = step_profile[PBUS_MS_CHIPS_LSB+:ML_MS_CHIP_BITS];
  wire [ML_SEC_BITS-1:0] sec_code0 = step_profile[PBUS_SEC0_LSB+:ML_SEC_BITS];
  wire [ML_SEC_INDEX_BITS-1:0] sec_length0 = step_profile[PBUS_SEC0_LENGTH_LSB+:ML_SEC_INDEX_BITS];
  wire [ML_SEC_BITS-1:0] sec_code1 = step_profile[PBUS_SEC1_LSB+:ML_SEC_BITS];
  wire [ML_SEC_INDEX_BITS-1:0] sec_length1 = step_profile[PBUS_SEC1_LENGTH_LSB+:ML_SEC_INDEX_BITS];

  wire [1:0] weil_arms = step_profile[PBUS_WEIL_ARMS_LSB+:2];
  wire [1:0] overlay_select = step_profile[PBUS_OVERLAY_LSB+:2];
  wire [OVERLAY_COUNT_BITS-1:0] overlay_length =
      step_profile[PBUS_OVERLAY_LENGTH_LSB+:OVERLAY_COUNT_BITS];

  wire unused_profile = &{
    1'b0,
    step_profile[PBUS_PERIOD_MS_LSB+:ML_DUMP_MS_BITS],
    step_profile[PBUS_MOD0_LSB+:2*MODULATION_BITS],
    step_profile[PBUS_PAD_LSB+:WEIL_PAD_CHIPS+WEIL_LENGTH_BITS+TMBOC_SLOTS]
  };

  // NEXT CYCLE SCHEDULE
  // The sub-step enables and the millisecond end of the next cycle are decided
  // one cycle ahead and registered by the controller, so no compare sits in
  // front of the LFSR chains. At most one millisecond ends in a cycle of eight
  // chips, because shorter milliseconds are run one chip a cycle.
  wire plan_ms_near = (step_plan_ms_distance[ML_MS_CHIP_BITS-1:NEAR_BITS] == 0);

  always @(*) begin
    for (plan_step = 0; plan_step < STEPS; plan_step = plan_step + 1) begin
      step_plan_chip_on[plan_step] = (plan_step < step_plan_chips);
      step_plan_ms_end[plan_step] = step_plan_chip_on[plan_step] && plan_ms_near &&
          (step_plan_ms_distance[NEAR_BITS-1:0] == plan_step[NEAR_BITS-1:0]);
    end
  end

  // MILLISECOND END
  wire [STEPS-1:0] chip_on = step_chip_on;
  wire [STEPS-1:0] ms_end = step_ms_end;
  wire ms_ended = |ms_end;

  // Chips after the end of the millisecond, in this cycle
  wire [STEP_COUNT_BITS-1:0] ms_back = step_chips - {1'b0, step_ms_distance_in[NEAR_BITS-1:0]};
  wire [STEP_COUNT_BITS-1:0] chips_after = ms_back - 1'b1;

  wire [ML_MS_CHIP_BITS-1:0] ms_distance_end = minus_small(ms_chips, ms_back);
  wire [ML_MS_CHIP_BITS-1:0] ms_distance_run = minus_small(step_ms_distance_in, step_chips);
  wire [ML_MS_CHIP_BITS-1:0] ms_chip_end = {
    {(ML_MS_CHIP_BITS - STEP_COUNT_BITS) {1'b0}}, chips_after
  };
  wire [ML_MS_CHIP_BITS-1:0] ms_chip_run = plus_small(step_ms_chip_in, step_chips);

  assign step_ms_distance_out = ms_ended ? ms_distance_end : ms_distance_run;
  assign step_ms_chip_out = ms_ended ? ms_chip_end : ms_chip_run;

  // Add or subtract 0 to 8. The upper bits are stepped in parallel and picked
  // by the carry out of the low bits, to keep the carry chain short.
  function [ML_MS_CHIP_BITS-1:0] minus_small;
    input [ML_MS_CHIP_BITS-1:0] value;
    input [STEP_COUNT_BITS-1:0] amount;
    reg [STEP_COUNT_BITS:0] low;
    begin
      low = {1'b0, value[STEP_COUNT_BITS-1:0]} - {1'b0, amount};
      minus_small = {
        low[STEP_COUNT_BITS] ? value[ML_MS_CHIP_BITS-1:STEP_COUNT_BITS] - 1'b1 :
            value[ML_MS_CHIP_BITS-1:STEP_COUNT_BITS],
        low[STEP_COUNT_BITS-1:0]
      };
    end
  endfunction

  function [ML_MS_CHIP_BITS-1:0] plus_small;
    input [ML_MS_CHIP_BITS-1:0] value;
    input [STEP_COUNT_BITS-1:0] amount;
    reg [STEP_COUNT_BITS:0] low;
    begin
      low = {1'b0, value[STEP_COUNT_BITS-1:0]} + {1'b0, amount};
      plus_small = {
        low[STEP_COUNT_BITS] ? value[ML_MS_CHIP_BITS-1:STEP_COUNT_BITS] + 1'b1 :
            value[ML_MS_CHIP_BITS-1:STEP_COUNT_BITS],
        low[STEP_COUNT_BITS-1:0]
      };
    end
  endfunction

  // LFSRS
  // In Weil mode the three LFSRs are not clocked, so their plans are held at 0.
  wire [ML_LFSRS*STEPS-1:0] lfsr_plan_clocked;
  wire [ML_LFSRS*STEPS-1:0] lfsr_plan_reload;

  assign step_plan_clocked = step_weil ? {(ML_LFSRS * STEPS) {1'b0}} : lfsr_plan_clocked;
  assign step_plan_reload  = step_weil ? {(ML_LFSRS * STEPS) {1'b0}} : lfsr_plan_reload;

  wire [ML_LFSR_BITS-1:0] lfsr_next0;
  wire [ML_LFSR_BITS-1:0] lfsr_next1;
  wire [ML_LFSR_BITS-1:0] lfsr_next2;
  wire [STEPS-1:0] lfsr_out0;
  wire [STEPS-1:0] lfsr_out1;
  wire [STEPS-1:0] lfsr_out2;

  ml_cgen_slew_lfsr #(
      .COUNT_BITS(CTX_COUNT0_BITS)
  ) u_lfsr0 (
      .lfsr_state        (step_lfsr_in[0*ML_LFSR_BITS+:ML_LFSR_BITS]),
      .lfsr_taps         (step_profile[PBUS_TAPS0_LSB+:ML_LFSR_BITS]),
      .lfsr_init         (step_init[0*ML_LFSR_BITS+:ML_LFSR_BITS]),
      .lfsr_short        (short0),
      .lfsr_distance     (step_distance0_in),
      .lfsr_slots        (lfsr_slots[0*SLOT_BITS+:SLOT_BITS]),
      .lfsr_restart      (restart[0]),
      .lfsr_clocked      (step_clocked[0*STEPS+:STEPS]),
      .lfsr_reload       (step_reload[0*STEPS+:STEPS]),
      .lfsr_ms_end       (ms_end),
      .lfsr_plan_distance(step_plan_distance0),
      .lfsr_plan_parity  (step_plan_parity),
      .lfsr_plan_chip_on (step_plan_chip_on),
      .lfsr_plan_ms_end  (step_plan_ms_end),
      .lfsr_plan_clocked (lfsr_plan_clocked[0*STEPS+:STEPS]),
      .lfsr_plan_reload  (lfsr_plan_reload[0*STEPS+:STEPS]),
      .lfsr_outputs      (lfsr_out0),
      .lfsr_state_next   (lfsr_next0),
      .lfsr_distance_next(step_distance0_out)
  );

  ml_cgen_slew_lfsr #(
      .COUNT_BITS(CTX_COUNT1_BITS)
  ) u_lfsr1 (
      .lfsr_state        (step_lfsr_in[1*ML_LFSR_BITS+:ML_LFSR_BITS]),
      .lfsr_taps         (step_profile[PBUS_TAPS1_LSB+:ML_LFSR_BITS]),
      .lfsr_init         (step_init[1*ML_LFSR_BITS+:ML_LFSR_BITS]),
      .lfsr_short        (short1),
      .lfsr_distance     (step_distance1_in),
      .lfsr_slots        (lfsr_slots[1*SLOT_BITS+:SLOT_BITS]),
      .lfsr_restart      (restart[1]),
      .lfsr_clocked      (step_clocked[1*STEPS+:STEPS]),
      .lfsr_reload       (step_reload[1*STEPS+:STEPS]),
      .lfsr_ms_end       (ms_end),
      .lfsr_plan_distance(step_plan_distance1),
      .lfsr_plan_parity  (step_plan_parity),
      .lfsr_plan_chip_on (step_plan_chip_on),
      .lfsr_plan_ms_end  (step_plan_ms_end),
      .lfsr_plan_clocked (lfsr_plan_clocked[1*STEPS+:STEPS]),
      .lfsr_plan_reload  (lfsr_plan_reload[1*STEPS+:STEPS]),
      .lfsr_outputs      (lfsr_out1),
      .lfsr_state_next   (lfsr_next1),
      .lfsr_distance_next(step_distance1_out)
  );

  ml_cgen_slew_lfsr #(
      .COUNT_BITS(CTX_COUNT2_BITS)
  ) u_lfsr2 (
      .lfsr_state        (step_lfsr_in[2*ML_LFSR_BITS+:ML_LFSR_BITS]),
      .lfsr_taps         (step_profile[PBUS_TAPS2_LSB+:ML_LFSR_BITS]),
      .lfsr_init         (step_init[2*ML_LFSR_BITS+:ML_LFSR_BITS]),
      .lfsr_short        (short2),
      .lfsr_distance     (step_distance2_in),
      .lfsr_slots        (lfsr_slots[2*SLOT_BITS+:SLOT_BITS]),
      .lfsr_restart      (restart[2]),
      .lfsr_clocked      (step_clocked[2*STEPS+:STEPS]),
      .lfsr_reload       (step_reload[2*STEPS+:STEPS]),
      .lfsr_ms_end       (ms_end),
      .lfsr_plan_distance(step_plan_distance2),
      .lfsr_plan_parity  (step_plan_parity),
      .lfsr_plan_chip_on (step_plan_chip_on),
      .lfsr_plan_ms_end  (step_plan_ms_end),
      .lfsr_plan_clocked (lfsr_plan_clocked[2*STEPS+:STEPS]),
      .lfsr_plan_reload  (lfsr_plan_reload[2*STEPS+:STEPS]),
      .lfsr_outputs      (lfsr_out2),
      .lfsr_state_next   (lfsr_next2),
      .lfsr_distance_next(step_distance2_out)
  );

  assign step_lfsr_out = {lfsr_next2, lfsr_next1, lfsr_next0};

  // SECONDARY INDICES
  // An index past the code reads as 0, which only a corrupt context can reach.
  wire [SEC_SPAN-1:0] sec_word0 = {{(SEC_SPAN - ML_SEC_BITS) {1'b0}}, sec_code0};
  wire [SEC_SPAN-1:0] sec_word1 = {{(SEC_SPAN - ML_SEC_BITS) {1'b0}}, sec_code1};
  wire sec_on0 = (sec_length0 != 0);
  wire sec_on1 = (sec_length1 != 0);
  wire [ML_SEC_INDEX_BITS-1:0] sec_wrap0 =
      (step_sec_index0_in == sec_length0 - 1'b1) ? {ML_SEC_INDEX_BITS{1'b0}} :
      step_sec_index0_in + 1'b1;
  wire [ML_SEC_INDEX_BITS-1:0] sec_wrap1 =
      (step_sec_index1_in == sec_length1 - 1'b1) ? {ML_SEC_INDEX_BITS{1'b0}} :
      step_sec_index1_in + 1'b1;
  wire [ML_SEC_INDEX_BITS-1:0] sec_next0 = sec_on0 ? sec_wrap0 : step_sec_index0_in;
  wire [ML_SEC_INDEX_BITS-1:0] sec_next1 = sec_on1 ? sec_wrap1 : step_sec_index1_in;
  wire flip_now0 = sec_on0 && sec_word0[step_sec_index0_in];
  wire flip_now1 = sec_on1 && sec_word1[step_sec_index1_in];
  wire flip_next0 = sec_on0 && sec_word0[sec_next0];
  wire flip_next1 = sec_on1 && sec_word1[sec_next1];

  assign step_sec_index0_out = ms_ended ? sec_next0 : step_sec_index0_in;
  assign step_sec_index1_out = ms_ended ? sec_next1 : step_sec_index1_in;

  // WEIL CODE INDEX
  // The index of the next chip made wraps from N + 6 to 0 at sub-step d when
  // its distance is d, and the chip made after it is chip 0.
  wire weil_near = (step_weil_distance_in[WEIL_LENGTH_BITS-1:NEAR_BITS] == 0);
  wire [NEAR_BITS-1:0] weil_low = step_weil_distance_in[NEAR_BITS-1:0];
  wire weil_wrapped = weil_near && ({1'b0, weil_low} < step_chips);
  wire weil_at_zero = (step_weil_index_in == {WEIL_LENGTH_BITS{1'b0}});
  wire [STEP_COUNT_BITS-1:0] weil_back = step_chips - {1'b0, weil_low};
  wire [STEP_COUNT_BITS-1:0] weil_after = weil_back - 1'b1;

  wire [WEIL_LENGTH_BITS:0] weil_distance_reload = minus_small_weil(step_weil_length, weil_back);
  wire [WEIL_LENGTH_BITS:0] weil_distance_run = minus_small_weil(
      {1'b0, step_weil_distance_in}, step_chips
  );
  wire [WEIL_LENGTH_BITS:0] weil_index_run = plus_small_weil(
      {1'b0, step_weil_index_in}, step_chips
  );

  assign step_weil_index_out = weil_wrapped ?
      {{(WEIL_LENGTH_BITS - STEP_COUNT_BITS) {1'b0}}, weil_after} :
      weil_index_run[WEIL_LENGTH_BITS-1:0];
  assign step_weil_distance_out = weil_wrapped ? weil_distance_reload[WEIL_LENGTH_BITS-1:0] :
      weil_distance_run[WEIL_LENGTH_BITS-1:0];

  function [WEIL_LENGTH_BITS:0] minus_small_weil;
    input [WEIL_LENGTH_BITS:0] value;
    input [STEP_COUNT_BITS-1:0] amount;
    reg [STEP_COUNT_BITS:0] low;
    begin
      low = {1'b0, value[STEP_COUNT_BITS-1:0]} - {1'b0, amount};
      minus_small_weil = {
        low[STEP_COUNT_BITS] ? value[WEIL_LENGTH_BITS:STEP_COUNT_BITS] - 1'b1 :
            value[WEIL_LENGTH_BITS:STEP_COUNT_BITS],
        low[STEP_COUNT_BITS-1:0]
      };
    end
  endfunction

  function [WEIL_LENGTH_BITS:0] plus_small_weil;
    input [WEIL_LENGTH_BITS:0] value;
    input [STEP_COUNT_BITS-1:0] amount;
    reg [STEP_COUNT_BITS:0] low;
    begin
      low = {1'b0, value[STEP_COUNT_BITS-1:0]} + {1'b0, amount};
      plus_small_weil = {
        low[STEP_COUNT_BITS] ? value[WEIL_LENGTH_BITS:STEP_COUNT_BITS] + 1'b1 :
            value[WEIL_LENGTH_BITS:STEP_COUNT_BITS],
        low[STEP_COUNT_BITS-1:0]
      };
    end
  endfunction

  // Sub-steps that make chip 0, at most one in a cycle
  reg [STEPS-1:0] weil_zero;
  integer zero_step;

  always @(*) begin
    for (zero_step = 0; zero_step < STEPS; zero_step = zero_step + 1) begin
      if (zero_step == 0) weil_zero[zero_step] = chip_on[zero_step] && weil_at_zero;
      else
        weil_zero[zero_step] = chip_on[zero_step] && weil_near &&
            (weil_low == zero_step[NEAR_BITS-1:0] - 1'b1);
    end
  end

  // TMBOC SLOT
  // The slot of entry 0 counts modulo 33, and one at or above 33 runs on to
  // its 6-bit wrap.
  localparam [TMBOC_SLOT_BITS:0] SLOT_COUNT = TMBOC_SLOTS[TMBOC_SLOT_BITS:0];
  wire [TMBOC_SLOT_BITS:0] slot_sum = {1'b0, step_weil_slot_in} +
      {{(TMBOC_SLOT_BITS + 1 - STEP_COUNT_BITS) {1'b0}}, step_chips};
  wire slot_wrap = ({1'b0, step_weil_slot_in} < SLOT_COUNT) && (slot_sum >= SLOT_COUNT);
  wire [TMBOC_SLOT_BITS:0] slot_folded = slot_sum - SLOT_COUNT;

  assign step_weil_slot_out = slot_wrap ? slot_folded[TMBOC_SLOT_BITS-1:0] :
      slot_sum[TMBOC_SLOT_BITS-1:0];

  // OVERLAY
  // The overlay is clocked once at chip 0, except in the INIT fill. Chips
  // made before that sub-step use the old overlay bit and the rest the new one.
  wire [OVERLAY_BITS-1:0] overlay0 = step_overlay_in[0+:OVERLAY_BITS];
  wire [OVERLAY_BITS-1:0] overlay1 = step_overlay_in[OVERLAY_BITS+:OVERLAY_BITS];
  wire [OVERLAY_BITS-1:0] taps0 = step_overlay_taps[0+:OVERLAY_BITS];
  wire [OVERLAY_BITS-1:0] taps1 = step_overlay_taps[OVERLAY_BITS+:OVERLAY_BITS];
  wire [OVERLAY_COUNT_BITS-1:0] overlay_count_next = step_overlay_count_in + 1'b1;
  wire overlay_cut = (overlay_length != 0) && (overlay_count_next == overlay_length);
  wire overlay_clock = step_weil && step_advance && (weil_zero != {STEPS{1'b0}});

  wire [OVERLAY_BITS-1:0] overlay0_step = (overlay0 >> 1) ^ (overlay0[0] ? taps0 : {OVERLAY_BITS{1'b0}});
  wire [OVERLAY_BITS-1:0] overlay1_step = (overlay1 >> 1) ^ (overlay1[0] ? taps1 : {OVERLAY_BITS{1'b0}});
  wire [2*OVERLAY_BITS-1:0] overlay_clocked = overlay_cut ? step_overlay_init :
      {overlay1_step, overlay0_step};

  assign step_overlay_out = overlay_clock ? overlay_clocked : step_overlay_in;
  assign step_overlay_count_out = !overlay_clock ? step_overlay_count_in :
      overlay_cut ? {OVERLAY_COUNT_BITS{1'b0}} : overlay_count_next;

  wire overlay_bit_old = ^(overlay_select &{overlay1[0], overlay0[0]});
  wire overlay_bit_new = ^(overlay_select &{overlay_clocked[OVERLAY_BITS], overlay_clocked[0]});

  wire unused_weil = &{
    1'b0,
    weil_distance_reload[WEIL_LENGTH_BITS],
    weil_distance_run[WEIL_LENGTH_BITS],
    weil_index_run[WEIL_LENGTH_BITS],
    slot_folded[TMBOC_SLOT_BITS]
  };

  // GENERATED CHIPS
  // A count at or above ms_chips runs on to the wrap of its 14 bits without a
  // millisecond end, and the chip after that wrap still carries the mark.
  wire ms_top = &step_ms_chip_in[ML_MS_CHIP_BITS-1:NEAR_BITS];

  reg [STEPS*ML_WINDOW_ENTRY_BITS-1:0] generated;
  reg [ML_LFSRS-1:0] bits;
  reg parity;
  reg after_end;
  reg ms_start;
  reg minus0;
  reg minus1;
  reg [1:0] ref0;
  reg [1:0] ref1;
  reg after_clock;
  reg overlay_bit;

  // In Weil mode the window holds signs: the secondary code bit, and on the
  // pilot also the overlay bit. An arm that is not a Weil arm reads 0.
  always @(*) begin
    after_end = 1'b0;
    after_clock = 1'b0;
    ms_start = (step_ms_chip_in == {ML_MS_CHIP_BITS{1'b0}});
    for (chain_step = 0; chain_step < STEPS; chain_step = chain_step + 1) begin
      bits = {lfsr_out2[chain_step], lfsr_out1[chain_step], lfsr_out0[chain_step]};
      parity = step_parity_in ^ chain_step[0];
      after_clock = after_clock || (overlay_clock && weil_zero[chain_step]);
      overlay_bit = after_clock ? overlay_bit_new : overlay_bit_old;
      if (step_weil) begin
        minus0 = after_end ? flip_next0 : flip_now0;
        minus1 = (after_end ? flip_next1 : flip_now1) ^ overlay_bit;
      end else begin
        minus0 = (^(bits & select0)) ^ (after_end ? flip_next0 : flip_now0);
        minus1 = (^(bits & select1)) ^ (after_end ? flip_next1 : flip_now1);
      end
      ref0 = (!arm_slots0[parity] || (step_weil && !weil_arms[0])) ? REF_ZERO :
          (minus0 ? REF_MINUS : REF_PLUS);
      ref1 = (!arm_slots1[parity] || (step_weil && !weil_arms[1])) ? REF_ZERO :
          (minus1 ? REF_MINUS : REF_PLUS);
      generated[chain_step*ML_WINDOW_ENTRY_BITS+:ML_WINDOW_ENTRY_BITS] = {ms_start, ref1, ref0};
      after_end = after_end || ms_end[chain_step];
      ms_start = ms_end[chain_step] || (!after_end && ms_top &&
          ({1'b0, step_ms_chip_in[NEAR_BITS-1:0]} + chain_step[STEP_COUNT_BITS-1:0] + 1'b1 ==
           STEPS[STEP_COUNT_BITS-1:0]));
    end
  end

  // WINDOW
  // The old window followed by the new chips, oldest first. After k chips the
  // window is entries k to k + 4 of this chain. The shift is a one-hot select
  // from the registered enables, merged in order of k, so the last chips out
  // of the LFSR chains pass a single OR gate.
  wire [CHAIN_BITS-1:0] chain = {generated, step_window_in};
  wire [STEPS:0] shift_hot = {chip_on, 1'b1} & ~{1'b0, chip_on};
  reg [ML_WINDOW_BITS-1:0] window_next;

  always @(*) begin
    window_next = {ML_WINDOW_BITS{1'b0}};
    for (shift_step = 0; shift_step <= STEPS; shift_step = shift_step + 1) begin
      window_next = window_next | ({ML_WINDOW_BITS{shift_hot[shift_step]}} &
          chain[shift_step*ML_WINDOW_ENTRY_BITS+:ML_WINDOW_BITS]);
    end
  end

  assign step_window_out = window_next;
  assign step_parity_out = step_parity_in ^ step_chips[0];

  // DUMP MILLISECOND COUNT
  // The prompt after sub-step k is chain entry k + 3. The two old entries can
  // carry any marks, but the generated ones hold at most one mark in a cycle.
  localparam integer MARK_OLD3 = (PROMPT_ENTRY + 1) * ML_WINDOW_ENTRY_BITS + WIN_MS_START_BIT;
  localparam integer MARK_OLD4 = (PROMPT_ENTRY + 2) * ML_WINDOW_ENTRY_BITS + WIN_MS_START_BIT;

  reg mark_new;

  always @(*) begin
    mark_new = 1'b0;
    for (mark_step = PROMPT_ENTRY; mark_step < STEPS; mark_step = mark_step + 1) begin
      mark_new = mark_new || (chip_on[mark_step] &&
          generated[(mark_step-PROMPT_ENTRY)*ML_WINDOW_ENTRY_BITS+WIN_MS_START_BIT]);
    end
  end

  wire mark_old3 = step_advance && chip_on[0] && step_window_in[MARK_OLD3];
  wire mark_old4 = step_advance && chip_on[1] && step_window_in[MARK_OLD4];
  wire mark_gen = step_advance && mark_new;

  function [ML_DUMP_MS_BITS-1:0] dump_increment;
    input [ML_DUMP_MS_BITS-1:0] count;
    input [ML_DUMP_MS_BITS-1:0] period;
    input mark;
    begin
      if (!mark) dump_increment = count;
      else if (count + 1'b1 == period) dump_increment = {ML_DUMP_MS_BITS{1'b0}};
      else dump_increment = count + 1'b1;
    end
  endfunction

  wire [ML_DUMP_MS_BITS-1:0] period = step_dump_period;
  wire [ML_DUMP_MS_BITS-1:0] dump_ms_old3 = dump_increment(step_dump_ms_in, period, mark_old3);
  wire [ML_DUMP_MS_BITS-1:0] dump_ms_old4 = dump_increment(dump_ms_old3, period, mark_old4);

  assign step_dump_ms_out = dump_increment(dump_ms_old4, period, mark_gen);

endmodule
