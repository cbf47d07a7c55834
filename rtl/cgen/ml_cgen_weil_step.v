// One composite chip in Weil mode with the overlay step, combinational.
module ml_cgen_weil_step (
    step_profile,
    step_weil_arms,
    step_overlay_select,
    step_overlay_setup,
    step_overlay_last,
    step_overlay_cut,
    step_ms_chip_in,
    step_parity_in,
    step_sec_index0_in,
    step_sec_index1_in,
    step_weil_chip,
    step_weil_zero,
    step_overlay_in,
    step_overlay_count_in,
    step_entry_take,
    step_entry_state,
    step_entry_count,
    step_entry,
    step_overlay_out,
    step_overlay_count_out
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_profile.vh"

  localparam integer OVERLAY_SETUP_BITS = 2 * OVERLAY_BITS;
  localparam integer SLOT_BITS = 2;
  localparam integer SEC_SPAN = 1 << ML_SEC_INDEX_BITS;

  input wire [PBUS_WEIL_ARMS_LSB-1:0] step_profile;  // LFSR-mode fields of the profile
  input wire [1:0] step_weil_arms;
  input wire [1:0] step_overlay_select;
  input wire [2*OVERLAY_SETUP_BITS-1:0] step_overlay_setup;  // INIT0 and INIT1 bits 21:0
  input wire [OVERLAY_COUNT_BITS-1:0] step_overlay_last;
  input wire step_overlay_cut;
  input wire [ML_MS_CHIP_BITS-1:0] step_ms_chip_in;
  input wire step_parity_in;
  input wire [ML_SEC_INDEX_BITS-1:0] step_sec_index0_in;
  input wire [ML_SEC_INDEX_BITS-1:0] step_sec_index1_in;
  input wire [1:0] step_weil_chip;
  input wire step_weil_zero;
  input wire [2*OVERLAY_BITS-1:0] step_overlay_in;
  input wire [OVERLAY_COUNT_BITS-1:0] step_overlay_count_in;
  input wire step_entry_take;
  input wire [2*OVERLAY_BITS-1:0] step_entry_state;
  input wire [OVERLAY_COUNT_BITS-1:0] step_entry_count;
  output wire [ML_WINDOW_ENTRY_BITS-1:0] step_entry;
  output wire [2*OVERLAY_BITS-1:0] step_overlay_out;
  output wire [OVERLAY_COUNT_BITS-1:0] step_overlay_count_out;

  // PROFILE FIELDS
  wire [SLOT_BITS-1:0] arm_slots0 = step_profile[PBUS_ARM_SLOTS0_LSB+:SLOT_BITS];
  wire [SLOT_BITS-1:0] arm_slots1 = step_profile[PBUS_ARM_SLOTS1_LSB+:SLOT_BITS];
  wire [ML_SEC_BITS-1:0] sec_code0 = step_profile[PBUS_SEC0_LSB+:ML_SEC_BITS];
  wire [ML_SEC_INDEX_BITS-1:0] sec_length0 = step_profile[PBUS_SEC0_LENGTH_LSB+:ML_SEC_INDEX_BITS];
  wire [ML_SEC_BITS-1:0] sec_code1 = step_profile[PBUS_SEC1_LSB+:ML_SEC_BITS];
  wire [ML_SEC_INDEX_BITS-1:0] sec_length1 = step_profile[PBUS_SEC1_LENGTH_LSB+:ML_SEC_INDEX_BITS];

  wire unused_profile = &{
    1'b0,
    step_profile[PBUS_ARM_SLOTS0_LSB-1:0],
    step_profile[PBUS_ARM_SLOTS1_LSB-1:PBUS_ARM_SLOTS0_LSB+SLOT_BITS],
    step_profile[PBUS_SEC0_LSB-1:PBUS_ARM_SLOTS1_LSB+SLOT_BITS]
  };

  // OVERLAY
  // Only the step that produces chip 0 clocks the overlay, and an entry
  // installed at that step takes the place of the clock.
  wire [OVERLAY_BITS-1:0] overlay0 = step_overlay_in[0+:OVERLAY_BITS];
  wire [OVERLAY_BITS-1:0] overlay1 = step_overlay_in[OVERLAY_BITS+:OVERLAY_BITS];
  wire [OVERLAY_BITS-1:0] init0 = step_overlay_setup[OVL_INIT_LSB+:OVERLAY_BITS];
  wire [OVERLAY_BITS-1:0] taps0 = step_overlay_setup[OVL_TAPS_LSB+:OVERLAY_BITS];
  wire [OVERLAY_BITS-1:0] init1 = step_overlay_setup[OVERLAY_SETUP_BITS+OVL_INIT_LSB+:OVERLAY_BITS];
  wire [OVERLAY_BITS-1:0] taps1 = step_overlay_setup[OVERLAY_SETUP_BITS+OVL_TAPS_LSB+:OVERLAY_BITS];
  wire overlay_end = step_overlay_cut && step_overlay_count_in == step_overlay_last;
  wire overlay_clock = step_weil_zero && !step_entry_take;

  reg [OVERLAY_BITS-1:0] next_overlay0;
  reg [OVERLAY_BITS-1:0] next_overlay1;
  reg [OVERLAY_COUNT_BITS-1:0] next_count;

  always @(*) begin
    next_overlay0 = overlay0;
    next_overlay1 = overlay1;
    next_count = step_overlay_count_in;
    if (step_entry_take) begin
      next_overlay0 = step_entry_state[0+:OVERLAY_BITS];
      next_overlay1 = step_entry_state[OVERLAY_BITS+:OVERLAY_BITS];
      next_count = step_entry_count;
    end else if (overlay_clock && overlay_end) begin
      next_overlay0 = init0;
      next_overlay1 = init1;
      next_count = {OVERLAY_COUNT_BITS{1'b0}};
    end else if (overlay_clock) begin
      next_overlay0 = (overlay0 >> 1) ^ (overlay0[0] ? taps0 : {OVERLAY_BITS{1'b0}});
      next_overlay1 = (overlay1 >> 1) ^ (overlay1[0] ? taps1 : {OVERLAY_BITS{1'b0}});
      next_count = step_overlay_count_in + 1'b1;
    end
  end

  // REFERENCES
  // An arm that is not a Weil arm is off. The pilot takes the overlay bit of
  // the state after this step.
  wire [SEC_SPAN-1:0] sec_word0 = {{(SEC_SPAN - ML_SEC_BITS) {1'b0}}, sec_code0};
  wire [SEC_SPAN-1:0] sec_word1 = {{(SEC_SPAN - ML_SEC_BITS) {1'b0}}, sec_code1};
  wire flip0 = (sec_length0 != 0) && sec_word0[step_sec_index0_in];
  wire flip1 = (sec_length1 != 0) && sec_word1[step_sec_index1_in];
  wire overlay_bit = ^({next_overlay1[0], next_overlay0[0]} & step_overlay_select);
  wire arm_on0 = arm_slots0[step_parity_in] && step_weil_arms[0];
  wire arm_on1 = arm_slots1[step_parity_in] && step_weil_arms[1];
  wire minus0 = step_weil_chip[0] ^ flip0;
  wire minus1 = step_weil_chip[1] ^ flip1 ^ overlay_bit;
  wire [1:0] ref0 = !arm_on0 ? REF_ZERO : (minus0 ? REF_MINUS : REF_PLUS);
  wire [1:0] ref1 = !arm_on1 ? REF_ZERO : (minus1 ? REF_MINUS : REF_PLUS);
  wire ms_start = step_ms_chip_in == {ML_MS_CHIP_BITS{1'b0}};

  assign step_entry = {ms_start, ref1, ref0};
  assign step_overlay_out = {next_overlay1, next_overlay0};
  assign step_overlay_count_out = next_count;

endmodule
