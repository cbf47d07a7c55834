// One composite chip of the code generator, combinational.
module ml_cgen_step (
    step_profile,
    step_init,
    step_ms_last,
    step_short_last0,
    step_short_last1,
    step_short_last2,
    step_lfsr_in,
    step_count0_in,
    step_count1_in,
    step_count2_in,
    step_ms_chip_in,
    step_parity_in,
    step_sec_index0_in,
    step_sec_index1_in,
    step_window_in,
    step_weil,
    step_weil_arms,
    step_weil_chip,
    step_weil_zero,
    step_overlay_select,
    step_overlay_setup,
    step_overlay_last,
    step_overlay_cut,
    step_entry_take,
    step_entry_state,
    step_entry_count,
    step_lfsr_out,
    step_count0_out,
    step_count1_out,
    step_count2_out,
    step_ms_chip_out,
    step_parity_out,
    step_sec_index0_out,
    step_sec_index1_out,
    step_window_out
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_profile.vh"

  localparam integer OVERLAY_SETUP_BITS = 2 * OVERLAY_BITS;

  input wire [PBUS_BITS-1:0] step_profile;
  input wire [ML_LFSRS*ML_LFSR_BITS-1:0] step_init;
  input wire [ML_MS_CHIP_BITS-1:0] step_ms_last;
  input wire [CTX_COUNT0_BITS-1:0] step_short_last0;
  input wire [CTX_COUNT1_BITS-1:0] step_short_last1;
  input wire [CTX_COUNT2_BITS-1:0] step_short_last2;
  input wire [ML_LFSRS*ML_LFSR_BITS-1:0] step_lfsr_in;
  input wire [CTX_COUNT0_BITS-1:0] step_count0_in;
  input wire [CTX_COUNT1_BITS-1:0] step_count1_in;
  input wire [CTX_COUNT2_BITS-1:0] step_count2_in;
  input wire [ML_MS_CHIP_BITS-1:0] step_ms_chip_in;
  input wire step_parity_in;
  input wire [ML_SEC_INDEX_BITS-1:0] step_sec_index0_in;
  input wire [ML_SEC_INDEX_BITS-1:0] step_sec_index1_in;
  input wire [ML_WINDOW_BITS-1:0] step_window_in;
  input wire step_weil;
  input wire [1:0] step_weil_arms;
  input wire [1:0] step_weil_chip;
  input wire step_weil_zero;
  input wire [1:0] step_overlay_select;
  input wire [2*OVERLAY_SETUP_BITS-1:0] step_overlay_setup;  // INIT0 and INIT1 bits 21:0
  input wire [OVERLAY_COUNT_BITS-1:0] step_overlay_last;
  input wire step_overlay_cut;
  input wire step_entry_take;
  input wire [2*OVERLAY_BITS-1:0] step_entry_state;
  input wire [OVERLAY_COUNT_BITS-1:0] step_entry_count;
  output wire [ML_LFSRS*ML_LFSR_BITS-1:0] step_lfsr_out;
  output wire [CTX_COUNT0_BITS-1:0] step_count0_out;
  output wire [CTX_COUNT1_BITS-1:0] step_count1_out;
  output wire [CTX_COUNT2_BITS-1:0] step_count2_out;
  output wire [ML_MS_CHIP_BITS-1:0] step_ms_chip_out;
  output wire step_parity_out;
  output wire [ML_SEC_INDEX_BITS-1:0] step_sec_index0_out;
  output wire [ML_SEC_INDEX_BITS-1:0] step_sec_index1_out;
  output wire [ML_WINDOW_BITS-1:0] step_window_out;

  localparam integer SLOT_BITS = 2;
  localparam integer SELECT_BITS = 3;
  localparam integer SEC_SPAN = 1 << ML_SEC_INDEX_BITS;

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
  wire [ML_SEC_BITS-1:0] sec_code0 = step_profile[PBUS_SEC0_LSB+:ML_SEC_BITS];
  wire [ML_SEC_INDEX_BITS-1:0] sec_length0 = step_profile[PBUS_SEC0_LENGTH_LSB+:ML_SEC_INDEX_BITS];
  wire [ML_SEC_BITS-1:0] sec_code1 = step_profile[PBUS_SEC1_LSB+:ML_SEC_BITS];
  wire [ML_SEC_INDEX_BITS-1:0] sec_length1 = step_profile[PBUS_SEC1_LENGTH_LSB+:ML_SEC_INDEX_BITS];

  wire [ML_LFSR_BITS-1:0] lfsr0 = step_lfsr_in[0*ML_LFSR_BITS+:ML_LFSR_BITS];
  wire [ML_LFSR_BITS-1:0] lfsr1 = step_lfsr_in[1*ML_LFSR_BITS+:ML_LFSR_BITS];
  wire [ML_LFSR_BITS-1:0] lfsr2 = step_lfsr_in[2*ML_LFSR_BITS+:ML_LFSR_BITS];
  wire [ML_LFSR_BITS-1:0] taps0 = step_profile[PBUS_TAPS0_LSB+:ML_LFSR_BITS];
  wire [ML_LFSR_BITS-1:0] taps1 = step_profile[PBUS_TAPS1_LSB+:ML_LFSR_BITS];
  wire [ML_LFSR_BITS-1:0] taps2 = step_profile[PBUS_TAPS2_LSB+:ML_LFSR_BITS];
  wire [ML_LFSR_BITS-1:0] init0 = step_init[0*ML_LFSR_BITS+:ML_LFSR_BITS];
  wire [ML_LFSR_BITS-1:0] init1 = step_init[1*ML_LFSR_BITS+:ML_LFSR_BITS];
  wire [ML_LFSR_BITS-1:0] init2 = step_init[2*ML_LFSR_BITS+:ML_LFSR_BITS];

  wire [ML_LFSRS-1:0] outputs = {lfsr2[0], lfsr1[0], lfsr0[0]};

  // ARM REFERENCES
  // In Weil mode the chips come from the table streams, an arm that is not a
  // Weil arm is off, and the overlay bit of the new state flips the pilot.
  wire arm_on0 = arm_slots0[step_parity_in] && (!step_weil || step_weil_arms[0]);
  wire arm_on1 = arm_slots1[step_parity_in] && (!step_weil || step_weil_arms[1]);
  wire overlay_bit0;
  wire overlay_bit1;
  wire overlay_minus = step_weil && ^({overlay_bit1, overlay_bit0} & step_overlay_select);
  wire chip0 = step_weil ? step_weil_chip[0] : ^(outputs & select0);
  wire chip1 = step_weil ? step_weil_chip[1] ^ overlay_minus : ^(outputs & select1);
  // An index past the code reads as 0, which only a corrupt context can reach.
  wire [SEC_SPAN-1:0] sec_word0 = {{(SEC_SPAN - ML_SEC_BITS) {1'b0}}, sec_code0};
  wire [SEC_SPAN-1:0] sec_word1 = {{(SEC_SPAN - ML_SEC_BITS) {1'b0}}, sec_code1};
  wire flip0 = (sec_length0 != 0) && sec_word0[step_sec_index0_in];
  wire flip1 = (sec_length1 != 0) && sec_word1[step_sec_index1_in];
  wire minus0 = chip0 ^ flip0;
  wire minus1 = chip1 ^ flip1;
  wire [1:0] ref0 = !arm_on0 ? REF_ZERO : (minus0 ? REF_MINUS : REF_PLUS);
  wire [1:0] ref1 = !arm_on1 ? REF_ZERO : (minus1 ? REF_MINUS : REF_PLUS);

  // WINDOW SHIFT
  wire ms_start = (step_ms_chip_in == {ML_MS_CHIP_BITS{1'b0}});
  wire [ML_WINDOW_ENTRY_BITS-1:0] entry = {ms_start, ref1, ref0};

  assign step_window_out = {entry, step_window_in[ML_WINDOW_BITS-1:ML_WINDOW_ENTRY_BITS]};

  wire unused_step = &{
    1'b0,
    step_window_in[ML_WINDOW_ENTRY_BITS-1:0],
    step_profile[PBUS_MS_CHIPS_LSB+:ML_MS_CHIP_BITS+ML_DUMP_MS_BITS],
    step_profile[PBUS_BITS-1:PBUS_WEIL_ARMS_LSB]
  };

  // MILLISECOND COUNT
  wire ms_end = step_ms_chip_in == step_ms_last;

  assign step_ms_chip_out = ms_end ? {ML_MS_CHIP_BITS{1'b0}} : step_ms_chip_in + 1'b1;
  assign step_parity_out  = ~step_parity_in;

  // LFSR CLOCKING
  wire clock0 = lfsr_slots[0*SLOT_BITS+step_parity_in];
  wire clock1 = lfsr_slots[1*SLOT_BITS+step_parity_in];
  wire clock2 = lfsr_slots[2*SLOT_BITS+step_parity_in];

  wire short_end0 = (short0 != 0) && step_count0_in == step_short_last0;
  wire short_end1 = (short1 != 0) && step_count1_in == step_short_last1;
  wire short_end2 = (short2 != 0) && step_count2_in == step_short_last2;

  wire [ML_LFSR_BITS-1:0] galois0 = (lfsr0 >> 1) ^ (lfsr0[0] ? taps0 : {ML_LFSR_BITS{1'b0}});
  wire [ML_LFSR_BITS-1:0] galois1 = (lfsr1 >> 1) ^ (lfsr1[0] ? taps1 : {ML_LFSR_BITS{1'b0}});
  wire [ML_LFSR_BITS-1:0] galois2 = (lfsr2 >> 1) ^ (lfsr2[0] ? taps2 : {ML_LFSR_BITS{1'b0}});

  reg [ML_LFSR_BITS-1:0] next_lfsr0;
  reg [ML_LFSR_BITS-1:0] next_lfsr1;
  reg [ML_LFSR_BITS-1:0] next_lfsr2;
  reg [CTX_COUNT0_BITS-1:0] next_count0;
  reg [CTX_COUNT1_BITS-1:0] next_count1;
  reg [CTX_COUNT2_BITS-1:0] next_count2;

  always @(*) begin
    next_lfsr0  = lfsr0;
    next_count0 = step_count0_in;
    if (ms_end && restart[0]) begin
      next_lfsr0  = init0;
      next_count0 = {CTX_COUNT0_BITS{1'b0}};
    end else if (clock0 && short_end0) begin
      next_lfsr0  = init0;
      next_count0 = {CTX_COUNT0_BITS{1'b0}};
    end else if (clock0) begin
      next_lfsr0  = galois0;
      next_count0 = step_count0_in + 1'b1;
    end
  end

  always @(*) begin
    next_lfsr1  = lfsr1;
    next_count1 = step_count1_in;
    if (ms_end && restart[1]) begin
      next_lfsr1  = init1;
      next_count1 = {CTX_COUNT1_BITS{1'b0}};
    end else if (clock1 && short_end1) begin
      next_lfsr1  = init1;
      next_count1 = {CTX_COUNT1_BITS{1'b0}};
    end else if (clock1) begin
      next_lfsr1  = galois1;
      next_count1 = step_count1_in + 1'b1;
    end
  end

  always @(*) begin
    next_lfsr2  = lfsr2;
    next_count2 = step_count2_in;
    if (ms_end && restart[2]) begin
      next_lfsr2  = init2;
      next_count2 = {CTX_COUNT2_BITS{1'b0}};
    end else if (clock2 && short_end2) begin
      next_lfsr2  = init2;
      next_count2 = {CTX_COUNT2_BITS{1'b0}};
    end else if (clock2) begin
      next_lfsr2  = galois2;
      next_count2 = step_count2_in + 1'b1;
    end
  end

  // OVERLAY
  // In Weil mode LFSR 0 and 1 are the overlay generators, clocked only by
  // the step that produces chip 0, and LFSR 2 and counters 1 and 2 rest.
  wire [OVERLAY_BITS-1:0] overlay0 = lfsr0[OVERLAY_BITS-1:0];
  wire [OVERLAY_BITS-1:0] overlay1 = lfsr1[OVERLAY_BITS-1:0];
  wire [OVERLAY_COUNT_BITS-1:0] overlay_count = step_count0_in[OVERLAY_COUNT_BITS-1:0];
  wire [OVERLAY_BITS-1:0] overlay_init0 = step_overlay_setup[OVL_INIT_LSB+:OVERLAY_BITS];
  wire [OVERLAY_BITS-1:0] overlay_taps0 = step_overlay_setup[OVL_TAPS_LSB+:OVERLAY_BITS];
  wire [OVERLAY_BITS-1:0] overlay_init1 =
      step_overlay_setup[OVERLAY_SETUP_BITS+OVL_INIT_LSB+:OVERLAY_BITS];
  wire [OVERLAY_BITS-1:0] overlay_taps1 =
      step_overlay_setup[OVERLAY_SETUP_BITS+OVL_TAPS_LSB+:OVERLAY_BITS];
  wire overlay_end = step_overlay_cut && overlay_count == step_overlay_last;
  wire overlay_clock = step_weil_zero && !step_entry_take;
  reg [OVERLAY_BITS-1:0] overlay0_step;
  reg [OVERLAY_BITS-1:0] overlay1_step;
  reg [OVERLAY_COUNT_BITS-1:0] overlay_count_step;

  always @(*) begin
    overlay0_step = overlay0;
    overlay1_step = overlay1;
    overlay_count_step = overlay_count;
    if (step_entry_take) begin
      overlay0_step = step_entry_state[0+:OVERLAY_BITS];
      overlay1_step = step_entry_state[OVERLAY_BITS+:OVERLAY_BITS];
      overlay_count_step = step_entry_count;
    end else if (overlay_clock && overlay_end) begin
      overlay0_step = overlay_init0;
      overlay1_step = overlay_init1;
      overlay_count_step = {OVERLAY_COUNT_BITS{1'b0}};
    end else if (overlay_clock) begin
      overlay0_step = (overlay0 >> 1) ^ (overlay0[0] ? overlay_taps0 : {OVERLAY_BITS{1'b0}});
      overlay1_step = (overlay1 >> 1) ^ (overlay1[0] ? overlay_taps1 : {OVERLAY_BITS{1'b0}});
      overlay_count_step = overlay_count + 1'b1;
    end
  end

  assign overlay_bit0 = overlay0_step[0];
  assign overlay_bit1 = overlay1_step[0];

  wire [ML_LFSR_BITS-OVERLAY_BITS-1:0] lfsr0_top = lfsr0[ML_LFSR_BITS-1:OVERLAY_BITS];
  wire [ML_LFSR_BITS-OVERLAY_BITS-1:0] lfsr1_top = lfsr1[ML_LFSR_BITS-1:OVERLAY_BITS];
  wire [CTX_COUNT0_BITS-OVERLAY_COUNT_BITS-1:0] count0_top =
      step_count0_in[CTX_COUNT0_BITS-1:OVERLAY_COUNT_BITS];

  assign step_lfsr_out = step_weil ? {lfsr2, lfsr1_top, overlay1_step, lfsr0_top, overlay0_step} :
      {next_lfsr2, next_lfsr1, next_lfsr0};
  assign step_count0_out = step_weil ? {count0_top, overlay_count_step} : next_count0;
  assign step_count1_out = step_weil ? step_count1_in : next_count1;
  assign step_count2_out = step_weil ? step_count2_in : next_count2;

  // SECONDARY INDICES
  wire sec_end0 = (step_sec_index0_in == sec_length0 - 1'b1);
  wire sec_end1 = (step_sec_index1_in == sec_length1 - 1'b1);

  assign step_sec_index0_out = (!ms_end || sec_length0 == 0) ? step_sec_index0_in :
      (sec_end0 ? {ML_SEC_INDEX_BITS{1'b0}} : step_sec_index0_in + 1'b1);
  assign step_sec_index1_out = (!ms_end || sec_length1 == 0) ? step_sec_index1_in :
      (sec_end1 ? {ML_SEC_INDEX_BITS{1'b0}} : step_sec_index1_in + 1'b1);

endmodule
