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
  wire arm_on0 = arm_slots0[step_parity_in];
  wire arm_on1 = arm_slots1[step_parity_in];
  wire chip0 = ^(outputs & select0);
  wire chip1 = ^(outputs & select1);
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

  assign step_lfsr_out   = {next_lfsr2, next_lfsr1, next_lfsr0};
  assign step_count0_out = next_count0;
  assign step_count1_out = next_count1;
  assign step_count2_out = next_count2;

  // SECONDARY INDICES
  wire sec_end0 = (step_sec_index0_in == sec_length0 - 1'b1);
  wire sec_end1 = (step_sec_index1_in == sec_length1 - 1'b1);

  assign step_sec_index0_out = (!ms_end || sec_length0 == 0) ? step_sec_index0_in :
      (sec_end0 ? {ML_SEC_INDEX_BITS{1'b0}} : step_sec_index0_in + 1'b1);
  assign step_sec_index1_out = (!ms_end || sec_length1 == 0) ? step_sec_index1_in :
      (sec_end1 ? {ML_SEC_INDEX_BITS{1'b0}} : step_sec_index1_in + 1'b1);

endmodule
