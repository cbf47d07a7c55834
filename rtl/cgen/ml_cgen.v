// Code generator of the engine, one composite chip per prompt advance.
module ml_cgen (
    clk,
    rst_n,
    profile_bus,
    cgen_load_valid,
    cgen_load_index,
    cgen_load_data,
    cgen_advance,
    cgen_window,
    cgen_lfsr,
    cgen_count0,
    cgen_count1,
    cgen_count2,
    cgen_ms_chip,
    cgen_parity,
    cgen_sec_index0,
    cgen_sec_index1,
    cgen_cl_armed,
    cgen_cl_install
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_engine.vh"
  `include "ml_profile.vh"

  input wire clk;
  input wire rst_n;
  input wire [ML_PROFILES*PBUS_BITS-1:0] profile_bus;
  input wire cgen_load_valid;
  input wire [ML_CTX_INDEX_BITS-1:0] cgen_load_index;
  input wire [ML_CTX_WORD_BITS-1:0] cgen_load_data;
  input wire cgen_advance;
  output wire [ML_WINDOW_BITS-1:0] cgen_window;
  output wire [ML_LFSRS*ML_LFSR_BITS-1:0] cgen_lfsr;
  output wire [CTX_COUNT0_BITS-1:0] cgen_count0;
  output wire [CTX_COUNT1_BITS-1:0] cgen_count1;
  output wire [CTX_COUNT2_BITS-1:0] cgen_count2;
  output wire [ML_MS_CHIP_BITS-1:0] cgen_ms_chip;
  output wire cgen_parity;
  output wire [ML_SEC_INDEX_BITS-1:0] cgen_sec_index0;
  output wire [ML_SEC_INDEX_BITS-1:0] cgen_sec_index1;
  input wire cgen_cl_armed;
  output wire cgen_cl_install;

  localparam integer INIT_BITS = ML_LFSRS * ML_LFSR_BITS;
  localparam integer CM_SLOTS_LSB = 2;  // clock slots of LFSR 1

  // GENERATOR STATE
  // The state is a copy of the channel's context words, so it takes no reset.
  reg [PBUS_BITS-1:0] cgen_profile;
  reg [INIT_BITS-1:0] cgen_init;
  reg [ML_MS_CHIP_BITS-1:0] cgen_ms_last;
  reg [CTX_COUNT0_BITS-1:0] cgen_short_last0;
  reg [CTX_COUNT1_BITS-1:0] cgen_short_last1;
  reg [CTX_COUNT2_BITS-1:0] cgen_short_last2;
  reg [INIT_BITS-1:0] cgen_lfsr_q;
  reg [CTX_COUNT0_BITS-1:0] cgen_count0_q;
  reg [CTX_COUNT1_BITS-1:0] cgen_count1_q;
  reg [CTX_COUNT2_BITS-1:0] cgen_count2_q;
  reg [ML_MS_CHIP_BITS-1:0] cgen_ms_chip_q;
  reg cgen_parity_q;
  reg [ML_SEC_INDEX_BITS-1:0] cgen_sec_index0_q;
  reg [ML_SEC_INDEX_BITS-1:0] cgen_sec_index1_q;
  reg [ML_WINDOW_BITS-1:0] cgen_window_q;

  wire [INIT_BITS-1:0] step_lfsr;
  wire [CTX_COUNT0_BITS-1:0] step_count0;
  wire [CTX_COUNT1_BITS-1:0] step_count1;
  wire [CTX_COUNT2_BITS-1:0] step_count2;
  wire [ML_MS_CHIP_BITS-1:0] step_ms_chip;
  wire step_parity;
  wire [ML_SEC_INDEX_BITS-1:0] step_sec_index0;
  wire [ML_SEC_INDEX_BITS-1:0] step_sec_index1;
  wire [ML_WINDOW_BITS-1:0] step_window;

  wire [ML_PROFILE_BITS-1:0] load_profile = cgen_load_data[CFG_PROFILE_LSB+:ML_PROFILE_BITS];
  reg [ML_PROFILE_BITS-1:0] cgen_profile_index;
  reg cgen_profile_fetch;
  wire [PBUS_BITS-1:0] selected_profile = profile_bus[cgen_profile_index*PBUS_BITS+:PBUS_BITS];

  ml_cgen_step u_step (
      .step_profile       (cgen_profile),
      .step_init          (cgen_init),
      .step_ms_last       (cgen_ms_last),
      .step_short_last0   (cgen_short_last0),
      .step_short_last1   (cgen_short_last1),
      .step_short_last2   (cgen_short_last2),
      .step_lfsr_in       (cgen_lfsr_q),
      .step_count0_in     (cgen_count0_q),
      .step_count1_in     (cgen_count1_q),
      .step_count2_in     (cgen_count2_q),
      .step_ms_chip_in    (cgen_ms_chip_q),
      .step_parity_in     (cgen_parity_q),
      .step_sec_index0_in (cgen_sec_index0_q),
      .step_sec_index1_in (cgen_sec_index1_q),
      .step_window_in     (cgen_window_q),
      .step_lfsr_out      (step_lfsr),
      .step_count0_out    (step_count0),
      .step_count1_out    (step_count1),
      .step_count2_out    (step_count2),
      .step_ms_chip_out   (step_ms_chip),
      .step_parity_out    (step_parity),
      .step_sec_index0_out(step_sec_index0),
      .step_sec_index1_out(step_sec_index1),
      .step_window_out    (step_window)
  );

  // PROFILE AND INITIAL STATES
  // The profile is fetched in the cycle after word 0, from a registered index,
  // because the select fans out over the whole bus. Words 1 to 9 still follow,
  // so it is in place long before the first advance. The last millisecond and
  // short-cycle counts are registered with it to keep their decrements out of
  // the one-cycle step.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cgen_profile_fetch <= 1'b0;
    end else begin
      cgen_profile_fetch <= cgen_load_valid && cgen_load_index == WORD_CONFIG;
    end
  end

  always @(posedge clk) begin
    if (cgen_profile_fetch) begin
      cgen_profile     <= selected_profile;
      cgen_ms_last     <= selected_profile[PBUS_MS_CHIPS_LSB+:ML_MS_CHIP_BITS] - 1'b1;
      cgen_short_last0 <= selected_profile[PBUS_SHORT0_LSB+:CTX_COUNT0_BITS] - 1'b1;
      cgen_short_last1 <= selected_profile[PBUS_SHORT1_LSB+:CTX_COUNT1_BITS] - 1'b1;
      cgen_short_last2 <= selected_profile[PBUS_SHORT2_LSB+:CTX_COUNT2_BITS] - 1'b1;
    end
    if (cgen_load_valid && cgen_load_index == WORD_CONFIG) begin
      cgen_profile_index <= load_profile;
      cgen_init[0*ML_LFSR_BITS+:ML_LFSR_BITS] <=
          cgen_load_data[(CTX_LANE_INIT0%ML_CTX_LANES)*ML_CTX_LANE_BITS+:ML_LFSR_BITS];
      cgen_init[1*ML_LFSR_BITS+:ML_LFSR_BITS] <=
          cgen_load_data[(CTX_LANE_INIT1%ML_CTX_LANES)*ML_CTX_LANE_BITS+:ML_LFSR_BITS];
    end
    if (cgen_load_valid && cgen_load_index == WORD_PENDING) begin
      cgen_init[2*ML_LFSR_BITS+:ML_LFSR_BITS] <=
          cgen_load_data[(CTX_LANE_INIT2%ML_CTX_LANES)*ML_CTX_LANE_BITS+:ML_LFSR_BITS];
    end
  end

  // WINDOW
  always @(posedge clk) begin
    if (cgen_load_valid && cgen_load_index == WORD_RATE) begin
      cgen_window_q <= cgen_load_data[CTX_WINDOW_LSB+:ML_WINDOW_BITS];
    end else if (cgen_advance) begin
      cgen_window_q <= step_window;
    end
  end

  // CL ENTRY
  // LFSR 0 takes the entry at the step that clocks LFSR 1 with its counter at
  // 0, which is the first CM chip of a CM period on L2C. CL is not clocked on
  // that slot, so the entry is exactly the state for the next CL chip.
  reg [ML_LFSR_BITS-1:0] cgen_cl_state;
  reg [CTX_COUNT0_BITS-1:0] cgen_cl_count;

  always @(posedge clk) begin
    if (cgen_load_valid && cgen_load_index == WORD_CL) begin
      cgen_cl_state <= cgen_load_data[CL_WORD_STATE_LSB+:ML_LFSR_BITS];
      cgen_cl_count <= cgen_load_data[CL_WORD_COUNT_LSB+:CTX_COUNT0_BITS];
    end
  end

  wire cgen_cm_clock = cgen_profile[PBUS_CLOCK_LSB+CM_SLOTS_LSB+cgen_parity_q];
  wire cgen_cl_take = cgen_advance && cgen_cl_armed && cgen_cm_clock &&
      cgen_count1_q == {CTX_COUNT1_BITS{1'b0}};

  // LFSRS AND SHORT-CYCLE COUNTERS
  always @(posedge clk) begin
    if (cgen_load_valid && cgen_load_index == WORD_CODE) begin
      cgen_lfsr_q   <= cgen_load_data[CTX_LFSR0_LSB+:INIT_BITS];
      cgen_count0_q <= cgen_load_data[CTX_COUNT0_LSB+:CTX_COUNT0_BITS];
      cgen_count1_q <= cgen_load_data[CTX_COUNT1_LSB+:CTX_COUNT1_BITS];
      cgen_count2_q <= cgen_load_data[CTX_COUNT2_LSB+:CTX_COUNT2_BITS];
    end else if (cgen_advance) begin
      cgen_lfsr_q <= cgen_cl_take ? {step_lfsr[INIT_BITS-1:ML_LFSR_BITS], cgen_cl_state} :
          step_lfsr;
      cgen_count0_q <= cgen_cl_take ? cgen_cl_count : step_count0;
      cgen_count1_q <= step_count1;
      cgen_count2_q <= step_count2;
    end
  end

  // MILLISECOND COUNT, PARITY, SECONDARY INDICES
  always @(posedge clk) begin
    if (cgen_load_valid && cgen_load_index == WORD_ACC0) begin
      cgen_ms_chip_q    <= cgen_load_data[CTX_GEN_MS_CHIP_LSB+:ML_MS_CHIP_BITS];
      cgen_sec_index0_q <= cgen_load_data[CTX_SEC_INDEX0_LSB+:ML_SEC_INDEX_BITS];
      cgen_parity_q     <= cgen_load_data[CTX_GEN_PARITY_BIT];
    end else if (cgen_advance) begin
      cgen_ms_chip_q    <= step_ms_chip;
      cgen_sec_index0_q <= step_sec_index0;
      cgen_parity_q     <= step_parity;
    end
  end

  always @(posedge clk) begin
    if (cgen_load_valid && cgen_load_index == WORD_ACC3) begin
      cgen_sec_index1_q <= cgen_load_data[CTX_SEC_INDEX1_LSB+:ML_SEC_INDEX_BITS];
    end else if (cgen_advance) begin
      cgen_sec_index1_q <= step_sec_index1;
    end
  end

  assign cgen_window = cgen_window_q;
  assign cgen_lfsr = cgen_lfsr_q;
  assign cgen_count0 = cgen_count0_q;
  assign cgen_count1 = cgen_count1_q;
  assign cgen_count2 = cgen_count2_q;
  assign cgen_ms_chip = cgen_ms_chip_q;
  assign cgen_parity = cgen_parity_q;
  assign cgen_sec_index0 = cgen_sec_index0_q;
  assign cgen_sec_index1 = cgen_sec_index1_q;
  assign cgen_cl_install = cgen_cl_take;

endmodule
