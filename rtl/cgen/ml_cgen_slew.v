// Slew engine of one band: INIT, SLEW and CL phase states.
module ml_cgen_slew #(
    parameter integer BAND = 0
) (
    clk,
    rst_n,
    profile_bus,
    slew_load_valid,
    slew_load_index,
    slew_load_data,
    slew_start,
    slew_init,
    slew_channel,
    slew_count,
    slew_args,
    slew_busy,
    slew_done,
    slew_store_request,
    slew_store_index,
    slew_store_data
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_profile.vh"
  `include "ml_cmd.vh"

  input wire clk;
  input wire rst_n;
  input wire [ML_PROFILES*PBUS_BITS-1:0] profile_bus;

  // CONTEXT LOAD
  input wire slew_load_valid;
  input wire [ML_CTX_INDEX_BITS-1:0] slew_load_index;
  input wire [ML_CTX_WORD_BITS-1:0] slew_load_data;

  // OPERATION
  input wire slew_start;
  input wire slew_init;
  input wire [ML_CHANNEL_BITS-1:0] slew_channel;
  input wire [ML_SLEW_BITS-1:0] slew_count;
  input wire [CMD_ARGUMENT_BITS-1:0] slew_args;
  output wire slew_busy;
  output wire slew_done;

  // CONTEXT STORE
  input wire slew_store_request;
  input wire [ML_CTX_INDEX_BITS-1:0] slew_store_index;
  output reg [ML_CTX_WORD_BITS-1:0] slew_store_data;

  localparam integer LANE = ML_CTX_LANE_BITS;
  localparam integer WORD = ML_CTX_WORD_BITS;
  localparam integer INIT_BITS = ML_LFSRS * ML_LFSR_BITS;
  localparam integer STEP_COUNT_BITS = 4;
  localparam integer FILL_CHIPS = 5;  // INIT puts the prompt on chip 2
  localparam integer SLOT_BITS = 2;
  localparam integer STEPS = ML_SLEW_CHIPS_PER_CYCLE;
  localparam [ML_BAND_BITS-1:0] BAND_CODE = BAND[ML_BAND_BITS-1:0];

  // Bit offsets of the configuration lanes inside their words
  localparam integer INIT0_LSB = (CTX_LANE_INIT0 % ML_CTX_LANES) * LANE;
  localparam integer INIT1_LSB = (CTX_LANE_INIT1 % ML_CTX_LANES) * LANE;
  localparam integer INIT2_LSB = (CTX_LANE_INIT2 % ML_CTX_LANES) * LANE;
  localparam integer PEND_CARRIER_LSB = (CTX_LANE_PEND_CARRIER % ML_CTX_LANES) * LANE;
  localparam integer PEND_CODE_LSB = (CTX_LANE_PEND_CODE % ML_CTX_LANES) * LANE;
  localparam integer CFG_LSB = (CTX_LANE_CFG % ML_CTX_LANES) * LANE;
  localparam integer CFG_WORD = CTX_LANE_CFG / ML_CTX_LANES;
  localparam integer INIT2_WORD = CTX_LANE_INIT2 / ML_CTX_LANES;

  // Fields of the code state outside word 5
  localparam integer WINDOW_LSB = CTX_WINDOW_LSB;
  localparam integer DUMP_MS_LSB = CTX_DUMP_MS_COUNT_LSB;
  localparam integer MS_CHIP_LSB = CTX_GEN_MS_CHIP_LSB;
  localparam integer SEC0_LSB = CTX_SEC_INDEX0_LSB;
  localparam integer SEC1_LSB = CTX_SEC_INDEX1_LSB;
  localparam integer PARITY_BIT = CTX_GEN_PARITY_BIT;

  localparam integer DYNAMIC_WORDS = ML_CTX_WORDS - CTX_FIRST_DYNAMIC;
  localparam [ML_CTX_INDEX_BITS-1:0] FIRST_STORED = CTX_FIRST_DYNAMIC[ML_CTX_INDEX_BITS-1:0];
  localparam integer FAST_MIN_BITS = 3;  // at least eight chips

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_SETUP = 2'd1;
  localparam [1:0] STATE_STEP = 2'd2;
  localparam [1:0] STATE_FINISH = 2'd3;

  // CONTROL
  reg [1:0] slew_state_s1;
  reg slew_fill_s1;  // INIT in progress
  reg slew_fast_s1;  // eight chips a cycle allowed
  reg [ML_SLEW_BITS-1:0] slew_remaining_s1;
  reg [STEP_COUNT_BITS-1:0] slew_chips_s1;  // 0 outside the step state

  // SCHEDULE OF THE CYCLE
  reg [STEPS-1:0] slew_chip_on_s1;
  reg [STEPS-1:0] slew_ms_end_s1;
  reg [ML_LFSRS*STEPS-1:0] slew_clocked_s1;
  reg [ML_LFSRS*STEPS-1:0] slew_reload_s1;

  // CONFIGURATION FROM WORDS 0 AND 2
  reg [ML_PROFILE_BITS-1:0] slew_profile_select_s1;
  reg [PBUS_BITS-1:0] slew_profile_s1;
  reg [ML_DUMP_MS_BITS-1:0] slew_dump_period_s1;
  reg [INIT_BITS-1:0] slew_initial_s1;
  reg [ML_NCO_BITS-1:0] slew_pend_carrier_s1;
  reg [ML_NCO_BITS-1:0] slew_pend_code_s1;

  // ENGINE-OWNED WORDS 3 TO 9
  reg [WORD-1:0] slew_phase_s1;
  reg [WORD-1:0] slew_rate_s1;
  reg [WORD-1:0] slew_code_s1;
  reg [WORD-1:0] slew_acc0_s1;
  reg [WORD-1:0] slew_acc1_s1;
  reg [WORD-1:0] slew_acc2_s1;
  reg [WORD-1:0] slew_acc3_s1;

  // STEP STATE
  reg [CTX_COUNT0_BITS-1:0] slew_distance0_s1;
  reg [CTX_COUNT1_BITS-1:0] slew_distance1_s1;
  reg [CTX_COUNT2_BITS-1:0] slew_distance2_s1;
  reg [ML_MS_CHIP_BITS-1:0] slew_ms_distance_s1;

  reg [DYNAMIC_WORDS-1:0] slew_store_select_s1;

  wire [ML_CTX_WORDS-1:0] load_word = {{(ML_CTX_WORDS - 1) {1'b0}}, slew_load_valid}
      << slew_load_index;

  wire slew_idle = (slew_state_s1 == STATE_IDLE);
  wire slew_accept = slew_idle && slew_start;

  assign slew_busy = !slew_idle;
  assign slew_done = (slew_state_s1 == STATE_FINISH);

  // PROFILE
  // The profile is taken at the start, so a commit during a slew cannot mix two
  // profiles, and the profile bus stays out of the eight-chip path.
  always @(posedge clk) begin
    if (slew_accept) slew_profile_s1 <= profile_bus[slew_profile_select_s1*PBUS_BITS+:PBUS_BITS];
  end

  wire [PBUS_BITS-1:0] profile = slew_profile_s1;
  wire [CTX_COUNT0_BITS-1:0] short0 = profile[PBUS_SHORT0_LSB+:CTX_COUNT0_BITS];
  wire [CTX_COUNT1_BITS-1:0] short1 = profile[PBUS_SHORT1_LSB+:CTX_COUNT1_BITS];
  wire [CTX_COUNT2_BITS-1:0] short2 = profile[PBUS_SHORT2_LSB+:CTX_COUNT2_BITS];
  wire [SLOT_BITS*ML_LFSRS-1:0] lfsr_slots = profile[PBUS_CLOCK_LSB+:SLOT_BITS*ML_LFSRS];
  wire [ML_MS_CHIP_BITS-1:0] ms_chips = profile[PBUS_MS_CHIPS_LSB+:ML_MS_CHIP_BITS];

  // CODE STATE FIELDS
  wire [CTX_COUNT0_BITS-1:0] count0 = slew_code_s1[CTX_COUNT0_LSB+:CTX_COUNT0_BITS];
  wire [CTX_COUNT1_BITS-1:0] count1 = slew_code_s1[CTX_COUNT1_LSB+:CTX_COUNT1_BITS];
  wire [CTX_COUNT2_BITS-1:0] count2 = slew_code_s1[CTX_COUNT2_LSB+:CTX_COUNT2_BITS];
  wire [ML_MS_CHIP_BITS-1:0] ms_chip = slew_acc0_s1[MS_CHIP_LSB+:ML_MS_CHIP_BITS];

  // RATE CHOICE
  // A millisecond or short cycle below eight chips could end twice in one
  // cycle, so such a profile runs one chip a cycle. No GPS profile needs it.
  wire fast_ms = (ms_chips == 0) || (ms_chips[ML_MS_CHIP_BITS-1:FAST_MIN_BITS] != 0);
  wire fast0 = (short0 == 0) || (short0[CTX_COUNT0_BITS-1:FAST_MIN_BITS] != 0) ||
      (lfsr_slots[0*SLOT_BITS+:SLOT_BITS] == 0);
  wire fast1 = (short1 == 0) || (short1[CTX_COUNT1_BITS-1:FAST_MIN_BITS] != 0) ||
      (lfsr_slots[1*SLOT_BITS+:SLOT_BITS] == 0);
  wire fast2 = (short2 == 0) || (short2[CTX_COUNT2_BITS-1:FAST_MIN_BITS] != 0) ||
      (lfsr_slots[2*SLOT_BITS+:SLOT_BITS] == 0);

  // CHIPS OF THE NEXT CYCLE
  // The upper bits of the remaining count are decremented in parallel and
  // picked by the borrow out of the low bits.
  wire slew_setup = (slew_state_s1 == STATE_SETUP);
  wire slew_step = (slew_state_s1 == STATE_STEP);

  wire [  STEP_COUNT_BITS:0] remaining_low =
      {1'b0, slew_remaining_s1[STEP_COUNT_BITS-1:0]} - {1'b0, slew_chips_s1};
  wire [ML_SLEW_BITS-1:0] remaining_next = {
    remaining_low[STEP_COUNT_BITS] ? slew_remaining_s1[ML_SLEW_BITS-1:STEP_COUNT_BITS] - 1'b1 :
        slew_remaining_s1[ML_SLEW_BITS-1:STEP_COUNT_BITS],
    remaining_low[STEP_COUNT_BITS-1:0]
  };
  wire [ML_SLEW_BITS-1:0] remaining_base = slew_setup ? slew_remaining_s1 : remaining_next;
  wire fast_base = slew_setup ? fast_ms && fast0 && fast1 && fast2 : slew_fast_s1;
  wire [STEP_COUNT_BITS-1:0] chips_next =
      (remaining_base == {ML_SLEW_BITS{1'b0}}) ? {STEP_COUNT_BITS{1'b0}} :
      !fast_base ? {{(STEP_COUNT_BITS - 1) {1'b0}}, 1'b1} :
      (remaining_base[ML_SLEW_BITS-1:FAST_MIN_BITS] != 0) ?
      ML_SLEW_CHIPS_PER_CYCLE[STEP_COUNT_BITS-1:0] : {1'b0, remaining_base[FAST_MIN_BITS-1:0]};
  wire step_last = (remaining_next == {ML_SLEW_BITS{1'b0}});

  // EIGHT-CHIP STEP
  wire [INIT_BITS-1:0] step_lfsr;
  wire [CTX_COUNT0_BITS-1:0] step_distance0;
  wire [CTX_COUNT1_BITS-1:0] step_distance1;
  wire [CTX_COUNT2_BITS-1:0] step_distance2;
  wire [ML_MS_CHIP_BITS-1:0] step_ms_distance;
  wire [ML_MS_CHIP_BITS-1:0] step_ms_chip;
  wire step_parity;
  wire [ML_SEC_INDEX_BITS-1:0] step_sec_index0;
  wire [ML_SEC_INDEX_BITS-1:0] step_sec_index1;
  wire [ML_WINDOW_BITS-1:0] step_window;
  wire [ML_DUMP_MS_BITS-1:0] step_dump_ms;
  wire [STEPS-1:0] plan_chip_on;
  wire [STEPS-1:0] plan_ms_end;
  wire [ML_LFSRS*STEPS-1:0] plan_clocked;
  wire [ML_LFSRS*STEPS-1:0] plan_reload;

  // Step state at the start of the next cycle
  wire [CTX_COUNT0_BITS-1:0] distance0_next = slew_setup ? short0 - count0 - 1'b1 : step_distance0;
  wire [CTX_COUNT1_BITS-1:0] distance1_next = slew_setup ? short1 - count1 - 1'b1 : step_distance1;
  wire [CTX_COUNT2_BITS-1:0] distance2_next = slew_setup ? short2 - count2 - 1'b1 : step_distance2;
  wire [ML_MS_CHIP_BITS-1:0] ms_distance_next =
      slew_setup ? ms_chips - ms_chip - 1'b1 : step_ms_distance;
  wire parity_next = slew_setup ? slew_acc0_s1[PARITY_BIT] : step_parity;

  // The count and the schedule are 0 outside the step state, so they drive the step ungated.
  ml_cgen_slew_step u_step (
      .step_profile         (profile),
      .step_init            (slew_initial_s1),
      .step_chips           (slew_chips_s1),
      .step_chip_on         (slew_chip_on_s1),
      .step_ms_end          (slew_ms_end_s1),
      .step_clocked         (slew_clocked_s1),
      .step_reload          (slew_reload_s1),
      .step_advance         (!slew_fill_s1),
      .step_dump_period     (slew_dump_period_s1),
      .step_lfsr_in         (slew_code_s1[CTX_LFSR0_LSB+:INIT_BITS]),
      .step_distance0_in    (slew_distance0_s1),
      .step_distance1_in    (slew_distance1_s1),
      .step_distance2_in    (slew_distance2_s1),
      .step_ms_distance_in  (slew_ms_distance_s1),
      .step_ms_chip_in      (ms_chip),
      .step_parity_in       (slew_acc0_s1[PARITY_BIT]),
      .step_sec_index0_in   (slew_acc0_s1[SEC0_LSB+:ML_SEC_INDEX_BITS]),
      .step_sec_index1_in   (slew_acc3_s1[SEC1_LSB+:ML_SEC_INDEX_BITS]),
      .step_window_in       (slew_rate_s1[WINDOW_LSB+:ML_WINDOW_BITS]),
      .step_dump_ms_in      (slew_rate_s1[DUMP_MS_LSB+:ML_DUMP_MS_BITS]),
      .step_plan_chips      (chips_next),
      .step_plan_parity     (parity_next),
      .step_plan_distance0  (distance0_next),
      .step_plan_distance1  (distance1_next),
      .step_plan_distance2  (distance2_next),
      .step_plan_ms_distance(ms_distance_next),
      .step_lfsr_out        (step_lfsr),
      .step_distance0_out   (step_distance0),
      .step_distance1_out   (step_distance1),
      .step_distance2_out   (step_distance2),
      .step_ms_distance_out (step_ms_distance),
      .step_ms_chip_out     (step_ms_chip),
      .step_parity_out      (step_parity),
      .step_sec_index0_out  (step_sec_index0),
      .step_sec_index1_out  (step_sec_index1),
      .step_window_out      (step_window),
      .step_dump_ms_out     (step_dump_ms),
      .step_plan_chip_on    (plan_chip_on),
      .step_plan_ms_end     (plan_ms_end),
      .step_plan_clocked    (plan_clocked),
      .step_plan_reload     (plan_reload)
  );

  // SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_state_s1 <= STATE_IDLE;
      slew_fill_s1 <= 1'b0;
      slew_fast_s1 <= 1'b0;
      slew_remaining_s1 <= {ML_SLEW_BITS{1'b0}};
      slew_chips_s1 <= {STEP_COUNT_BITS{1'b0}};
      slew_chip_on_s1 <= {STEPS{1'b0}};
      slew_ms_end_s1 <= {STEPS{1'b0}};
      slew_clocked_s1 <= {(ML_LFSRS * STEPS) {1'b0}};
      slew_reload_s1 <= {(ML_LFSRS * STEPS) {1'b0}};
    end else begin
      case (slew_state_s1)
        STATE_IDLE: begin
          if (slew_start) begin
            slew_state_s1 <= STATE_SETUP;
            slew_fill_s1 <= slew_init;
            slew_remaining_s1 <= !slew_init ? slew_count :
                slew_count[CL_SLEW_FLAG_BIT] ? {1'b0, slew_count[CL_SLEW_FLAG_BIT-1:0]} :
                FILL_CHIPS[ML_SLEW_BITS-1:0];
          end
        end
        STATE_SETUP: begin
          slew_state_s1 <= (slew_remaining_s1 == 0) ? STATE_FINISH : STATE_STEP;
          slew_fast_s1  <= fast_base;
        end
        STATE_STEP: begin
          if (step_last) slew_state_s1 <= STATE_FINISH;
          slew_remaining_s1 <= remaining_next;
        end
        default: slew_state_s1 <= STATE_IDLE;
      endcase
      if (slew_setup || slew_step) begin
        slew_chips_s1   <= chips_next;
        slew_chip_on_s1 <= plan_chip_on;
        slew_ms_end_s1  <= plan_ms_end;
        slew_clocked_s1 <= plan_clocked;
        slew_reload_s1  <= plan_reload;
      end
    end
  end

  // CONFIGURATION LOAD
  always @(posedge clk) begin
    if (load_word[CFG_WORD]) begin
      slew_profile_select_s1 <= slew_load_data[CFG_LSB+CFG_PROFILE_LSB+:ML_PROFILE_BITS];
      slew_dump_period_s1 <= slew_load_data[CFG_LSB+CFG_DUMP_MS_LSB+:ML_DUMP_MS_BITS];
      slew_initial_s1[0*ML_LFSR_BITS+:ML_LFSR_BITS] <= slew_load_data[INIT0_LSB+:ML_LFSR_BITS];
      slew_initial_s1[1*ML_LFSR_BITS+:ML_LFSR_BITS] <= slew_load_data[INIT1_LSB+:ML_LFSR_BITS];
    end
    if (load_word[INIT2_WORD]) begin
      slew_initial_s1[2*ML_LFSR_BITS+:ML_LFSR_BITS] <= slew_load_data[INIT2_LSB+:ML_LFSR_BITS];
      slew_pend_carrier_s1 <= slew_load_data[PEND_CARRIER_LSB+:ML_NCO_BITS];
      slew_pend_code_s1 <= slew_load_data[PEND_CODE_LSB+:ML_NCO_BITS];
    end
  end

  // STEP STATE
  always @(posedge clk) begin
    if (slew_setup || slew_step) begin
      slew_distance0_s1   <= distance0_next;
      slew_distance1_s1   <= distance1_next;
      slew_distance2_s1   <= distance2_next;
      slew_ms_distance_s1 <= ms_distance_next;
    end
  end

  // WORD 3: PHASES AND CHIP COUNT
  always @(posedge clk) begin
    if (load_word[CTX_W_PHASE]) begin
      slew_phase_s1 <= slew_load_data;
    end else if (slew_accept && slew_init) begin
      slew_phase_s1 <= {
        slew_args[2*LANE+:LANE], slew_args[1*LANE+:LANE], {LANE{1'b0}}, slew_args[0+:LANE]
      };
    end else if (slew_accept) begin
      slew_phase_s1[CTX_CHIP_COUNT_LSB+:LANE] <= slew_phase_s1[CTX_CHIP_COUNT_LSB+:LANE] +
          {{(LANE - ML_SLEW_BITS) {1'b0}}, slew_count};
    end
  end

  // WORD 4: RATES, DITHER, WINDOW
  wire [LANE-1:0] dither_seed = ML_DITHER_SEED ^
      {{(LANE - ML_BAND_BITS - ML_CHANNEL_BITS) {1'b0}}, BAND_CODE, slew_channel};

  always @(posedge clk) begin
    if (load_word[CTX_W_RATE]) begin
      slew_rate_s1 <= slew_load_data;
    end else if (slew_accept && slew_init) begin
      slew_rate_s1 <= {
        {(WORD - CTX_WINDOW_LSB) {1'b0}}, dither_seed, slew_pend_code_s1, slew_pend_carrier_s1
      };
    end else if (slew_state_s1 == STATE_STEP) begin
      slew_rate_s1[WINDOW_LSB+:ML_WINDOW_BITS]   <= step_window;
      slew_rate_s1[DUMP_MS_LSB+:ML_DUMP_MS_BITS] <= step_dump_ms;
    end
  end

  // WORD 5: LFSRS AND SHORT-CYCLE COUNTERS
  always @(posedge clk) begin
    if (load_word[CTX_W_CODE]) begin
      slew_code_s1 <= slew_load_data;
    end else if (slew_accept && slew_init) begin
      slew_code_s1 <= {{(WORD - INIT_BITS) {1'b0}}, slew_initial_s1};
    end else if (slew_state_s1 == STATE_STEP) begin
      slew_code_s1[CTX_LFSR0_LSB+:INIT_BITS] <= step_lfsr;
    end else if (slew_state_s1 == STATE_FINISH) begin
      slew_code_s1[CTX_COUNT0_LSB+:CTX_COUNT0_BITS] <= short0 - slew_distance0_s1 - 1'b1;
      slew_code_s1[CTX_COUNT1_LSB+:CTX_COUNT1_BITS] <= short1 - slew_distance1_s1 - 1'b1;
      slew_code_s1[CTX_COUNT2_LSB+:CTX_COUNT2_BITS] <= short2 - slew_distance2_s1 - 1'b1;
    end
  end

  // WORD 6: ACCUMULATORS, MILLISECOND COUNT, SECONDARY INDEX 0, PARITY
  always @(posedge clk) begin
    if (load_word[CTX_W_ACC0]) begin
      slew_acc0_s1 <= slew_load_data;
    end else if (slew_accept && slew_init) begin
      slew_acc0_s1 <= {WORD{1'b0}};
    end else if (slew_state_s1 == STATE_STEP) begin
      slew_acc0_s1[MS_CHIP_LSB+:ML_MS_CHIP_BITS] <= step_ms_chip;
      slew_acc0_s1[SEC0_LSB+:ML_SEC_INDEX_BITS] <= step_sec_index0;
      slew_acc0_s1[PARITY_BIT] <= step_parity;
    end
  end

  // WORDS 7 AND 8: ACCUMULATORS AND COUNTERS
  always @(posedge clk) begin
    if (load_word[CTX_W_ACC1]) begin
      slew_acc1_s1 <= slew_load_data;
    end else if (slew_accept && slew_init) begin
      slew_acc1_s1 <= {WORD{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (load_word[CTX_W_ACC2]) begin
      slew_acc2_s1 <= slew_load_data;
    end else if (slew_accept && slew_init) begin
      slew_acc2_s1 <= {WORD{1'b0}};
    end
  end

  // WORD 9: ACCUMULATORS, SECONDARY INDEX 1, LAST BLOCK
  always @(posedge clk) begin
    if (load_word[CTX_W_ACC3]) begin
      slew_acc3_s1 <= slew_load_data;
    end else if (slew_accept && slew_init) begin
      slew_acc3_s1 <= {WORD{1'b0}};
    end else if (slew_state_s1 == STATE_STEP) begin
      slew_acc3_s1[SEC1_LSB+:ML_SEC_INDEX_BITS] <= step_sec_index1;
    end
  end

  // CONTEXT STORE
  // The request is kept as a one-hot word select, and the data is read from
  // the words in the next cycle. They cannot change in between, because a
  // store never overlaps a load, a start or a step.
  wire [DYNAMIC_WORDS-1:0] store_word = {{(DYNAMIC_WORDS - 1) {1'b0}}, 1'b1}
      << (slew_store_index - FIRST_STORED);

  always @(posedge clk) begin
    if (slew_store_request) slew_store_select_s1 <= store_word;
  end

  always @(*) begin
    slew_store_data = {WORD{1'b0}};
    if (slew_store_select_s1[CTX_W_PHASE-CTX_FIRST_DYNAMIC]) slew_store_data = slew_phase_s1;
    if (slew_store_select_s1[CTX_W_RATE-CTX_FIRST_DYNAMIC])
      slew_store_data = slew_store_data | slew_rate_s1;
    if (slew_store_select_s1[CTX_W_CODE-CTX_FIRST_DYNAMIC])
      slew_store_data = slew_store_data | slew_code_s1;
    if (slew_store_select_s1[CTX_W_ACC0-CTX_FIRST_DYNAMIC])
      slew_store_data = slew_store_data | slew_acc0_s1;
    if (slew_store_select_s1[CTX_W_ACC1-CTX_FIRST_DYNAMIC])
      slew_store_data = slew_store_data | slew_acc1_s1;
    if (slew_store_select_s1[CTX_W_ACC2-CTX_FIRST_DYNAMIC])
      slew_store_data = slew_store_data | slew_acc2_s1;
    if (slew_store_select_s1[CTX_W_ACC3-CTX_FIRST_DYNAMIC])
      slew_store_data = slew_store_data | slew_acc3_s1;
  end

endmodule
