// Slew engine of one band: INIT, SLEW, CL phase states and overlay states.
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

  localparam integer OVERLAY_FLAG_BIT = CL_SLEW_FLAG_BIT - 1;  // with bit 23: overlay bit k
  localparam integer WEIL_INDEX_WIDTH = WEIL_LENGTH_BITS;
  localparam integer WEIL_FILL_SLOT = TMBOC_SLOTS - FILL_CHIPS;  // slot 0 after the fill
  localparam integer PROFILE_COPY_BITS = PBUS_WEIL_ARMS_LSB;  // LFSR-mode fields
  localparam integer OVERLAY_STATE_BITS = 2 * OVERLAY_BITS;
  localparam integer CODE_SPARE_LSB = CTX_WEIL_SLOT_LSB + TMBOC_SLOT_BITS;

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
  reg [PROFILE_COPY_BITS-1:0] slew_profile_s1;
  reg [1:0] slew_weil_arms_s1;
  reg [1:0] slew_overlay_select_s1;
  reg [OVERLAY_COUNT_BITS-1:0] slew_overlay_length_s1;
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

  // WEIL STATE
  reg slew_weil_s1;  // the profile is in Weil mode
  reg slew_overlay_run_s1;  // overlay state for a request
  reg [WEIL_LENGTH_BITS:0] slew_weil_length_s1;  // N + 7
  reg [WEIL_INDEX_WIDTH-1:0] slew_weil_index_s1;  // index of the next chip made
  reg [WEIL_INDEX_WIDTH-1:0] slew_weil_distance_s1;  // chips before index N + 6

  wire [ML_CTX_WORDS-1:0] load_word = {{(ML_CTX_WORDS - 1) {1'b0}}, slew_load_valid}
      << slew_load_index;

  wire slew_idle = (slew_state_s1 == STATE_IDLE);
  wire slew_accept = slew_idle && slew_start;

  assign slew_busy = !slew_idle;
  assign slew_done = (slew_state_s1 == STATE_FINISH);

  // PROFILE
  // The profile is taken at the start, so a commit during a slew cannot mix two
  // profiles, and the profile bus stays out of the eight-chip path.
  wire [PBUS_BITS-1:0] profile_selected = profile_bus[slew_profile_select_s1*PBUS_BITS+:PBUS_BITS];

  always @(posedge clk) begin
    if (slew_accept) begin
      slew_profile_s1 <= profile_selected[PROFILE_COPY_BITS-1:0];
      slew_weil_arms_s1 <= profile_selected[PBUS_WEIL_ARMS_LSB+:2];
      slew_overlay_select_s1 <= profile_selected[PBUS_OVERLAY_LSB+:2];
      slew_overlay_length_s1 <= profile_selected[PBUS_OVERLAY_LENGTH_LSB+:OVERLAY_COUNT_BITS];
    end
  end

  wire unused_selected = &{
    1'b0,
    profile_selected[PBUS_MOD0_LSB+:2*MODULATION_BITS],
    profile_selected[PBUS_PAD_LSB+:WEIL_PAD_CHIPS],
    profile_selected[PBUS_TMBOC_LSB+:TMBOC_SLOTS]
  };

  // The step sees a whole profile, with the fields it does not use at 0.
  wire [PBUS_BITS-1:0] profile = {
    slew_overlay_length_s1,
    {(PBUS_OVERLAY_LENGTH_LSB - PBUS_OVERLAY_LSB - 2) {1'b0}},
    slew_overlay_select_s1,
    {(PBUS_OVERLAY_LSB - PBUS_WEIL_ARMS_LSB - 2) {1'b0}},
    slew_weil_arms_s1,
    slew_profile_s1
  };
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
  // In Weil mode the LFSRs are idle, and a code of at least eight chips
  // wraps at most once in a cycle. The overlay computation always runs fast.
  wire fast_weil = slew_weil_length_s1[WEIL_LENGTH_BITS:FAST_MIN_BITS] != 0;
  wire fast_profile = slew_weil_s1 ? fast_ms && fast_weil : fast_ms && fast0 && fast1 && fast2;
  wire fast_base = !slew_setup ? slew_fast_s1 : slew_overlay_run_s1 || fast_profile;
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
  wire [WEIL_INDEX_WIDTH-1:0] step_weil_index;
  wire [WEIL_INDEX_WIDTH-1:0] step_weil_distance;
  wire [TMBOC_SLOT_BITS-1:0] step_weil_slot;
  wire [OVERLAY_STATE_BITS-1:0] step_overlay;
  wire [OVERLAY_COUNT_BITS-1:0] step_overlay_count;

  // Overlay taps and initial states from INIT0 and INIT1
  wire [OVERLAY_STATE_BITS-1:0] overlay_init = {
    slew_initial_s1[1*ML_LFSR_BITS+OVL_INIT_LSB+:OVERLAY_BITS],
    slew_initial_s1[0*ML_LFSR_BITS+OVL_INIT_LSB+:OVERLAY_BITS]
  };
  wire [OVERLAY_STATE_BITS-1:0] overlay_taps = {
    slew_initial_s1[1*ML_LFSR_BITS+OVL_TAPS_LSB+:OVERLAY_BITS],
    slew_initial_s1[0*ML_LFSR_BITS+OVL_TAPS_LSB+:OVERLAY_BITS]
  };
  wire [OVERLAY_STATE_BITS-1:0] overlay_now = {
    slew_code_s1[CTX_OVERLAY1_LSB+:OVERLAY_BITS], slew_code_s1[CTX_OVERLAY0_LSB+:OVERLAY_BITS]
  };
  wire [OVERLAY_COUNT_BITS-1:0] overlay_count_now =
      slew_code_s1[CTX_OVERLAY_COUNT_LSB+:OVERLAY_COUNT_BITS];

  // Step state at the start of the next cycle
  wire [CTX_COUNT0_BITS-1:0] distance0_next = slew_setup ? short0 - count0 - 1'b1 : step_distance0;
  wire [CTX_COUNT1_BITS-1:0] distance1_next = slew_setup ? short1 - count1 - 1'b1 : step_distance1;
  wire [CTX_COUNT2_BITS-1:0] distance2_next = slew_setup ? short2 - count2 - 1'b1 : step_distance2;
  wire [ML_MS_CHIP_BITS-1:0] ms_distance_next =
      slew_setup ? ms_chips - ms_chip - 1'b1 : step_ms_distance;
  wire parity_next = slew_setup ? slew_acc0_s1[PARITY_BIT] : step_parity;

  // The count and the schedule are 0 outside the step state, so they drive the step ungated.
  ml_cgen_slew_step u_step (
      .step_profile          (profile),
      .step_init             (slew_initial_s1),
      .step_chips            (slew_chips_s1),
      .step_chip_on          (slew_chip_on_s1),
      .step_ms_end           (slew_ms_end_s1),
      .step_clocked          (slew_clocked_s1),
      .step_reload           (slew_reload_s1),
      .step_advance          (!slew_fill_s1),
      .step_dump_period      (slew_dump_period_s1),
      .step_lfsr_in          (slew_code_s1[CTX_LFSR0_LSB+:INIT_BITS]),
      .step_distance0_in     (slew_distance0_s1),
      .step_distance1_in     (slew_distance1_s1),
      .step_distance2_in     (slew_distance2_s1),
      .step_ms_distance_in   (slew_ms_distance_s1),
      .step_ms_chip_in       (ms_chip),
      .step_parity_in        (slew_acc0_s1[PARITY_BIT]),
      .step_sec_index0_in    (slew_acc0_s1[SEC0_LSB+:ML_SEC_INDEX_BITS]),
      .step_sec_index1_in    (slew_acc3_s1[SEC1_LSB+:ML_SEC_INDEX_BITS]),
      .step_window_in        (slew_rate_s1[WINDOW_LSB+:ML_WINDOW_BITS]),
      .step_dump_ms_in       (slew_rate_s1[DUMP_MS_LSB+:ML_DUMP_MS_BITS]),
      .step_plan_chips       (chips_next),
      .step_plan_parity      (parity_next),
      .step_plan_distance0   (distance0_next),
      .step_plan_distance1   (distance1_next),
      .step_plan_distance2   (distance2_next),
      .step_plan_ms_distance (ms_distance_next),
      .step_weil             (slew_weil_s1),
      .step_weil_length      (slew_weil_length_s1),
      .step_weil_index_in    (slew_weil_index_s1),
      .step_weil_distance_in (slew_weil_distance_s1),
      .step_weil_slot_in     (slew_code_s1[CTX_WEIL_SLOT_LSB+:TMBOC_SLOT_BITS]),
      .step_overlay_init     (overlay_init),
      .step_overlay_taps     (overlay_taps),
      .step_overlay_in       (overlay_now),
      .step_overlay_count_in (overlay_count_now),
      .step_lfsr_out         (step_lfsr),
      .step_distance0_out    (step_distance0),
      .step_distance1_out    (step_distance1),
      .step_distance2_out    (step_distance2),
      .step_ms_distance_out  (step_ms_distance),
      .step_ms_chip_out      (step_ms_chip),
      .step_parity_out       (step_parity),
      .step_sec_index0_out   (step_sec_index0),
      .step_sec_index1_out   (step_sec_index1),
      .step_window_out       (step_window),
      .step_dump_ms_out      (step_dump_ms),
      .step_plan_chip_on     (plan_chip_on),
      .step_plan_ms_end      (plan_ms_end),
      .step_plan_clocked     (plan_clocked),
      .step_plan_reload      (plan_reload),
      .step_weil_index_out   (step_weil_index),
      .step_weil_distance_out(step_weil_distance),
      .step_weil_slot_out    (step_weil_slot),
      .step_overlay_out      (step_overlay),
      .step_overlay_count_out(step_overlay_count)
  );

  // WEIL INDEX SETUP
  // At the start the index of the next chip, T + 5 modulo N + 7, is chosen
  // from two sums formed side by side. The setup cycle then forms its
  // distance to the wrap. INIT starts at chip 0, so the fill makes chips 0 to 4.
  wire overlay_request = slew_init && slew_count[CL_SLEW_FLAG_BIT] && slew_count[OVERLAY_FLAG_BIT];
  wire weil_selected = profile_selected[PBUS_WEIL_ARMS_LSB+:2] != 2'b00;
  wire [WEIL_LENGTH_BITS-1:0] weil_n = profile_selected[PBUS_WEIL_LENGTH_LSB+:WEIL_LENGTH_BITS];
  wire [WEIL_LENGTH_BITS-1:0] weil_t = slew_code_s1[CTX_WEIL_INDEX_LSB+:WEIL_LENGTH_BITS];
  wire [WEIL_LENGTH_BITS+1:0] weil_ahead = {2'b00, weil_t} + FILL_CHIPS[WEIL_LENGTH_BITS+1:0];
  wire [WEIL_LENGTH_BITS+1:0] weil_folded = {2'b00, weil_t} + {2'b11, ~weil_n} -
      (WEIL_PAD_CHIPS[WEIL_LENGTH_BITS+1:0] - FILL_CHIPS[WEIL_LENGTH_BITS+1:0] - 1'b1);
  wire [WEIL_INDEX_WIDTH-1:0] weil_index_start = slew_init ? {WEIL_INDEX_WIDTH{1'b0}} :
      !weil_folded[WEIL_LENGTH_BITS+1] ? weil_folded[WEIL_INDEX_WIDTH-1:0] :
      weil_ahead[WEIL_INDEX_WIDTH-1:0];
  wire [WEIL_LENGTH_BITS:0] weil_distance_start = slew_weil_length_s1 + {1'b1, ~slew_weil_index_s1};

  always @(posedge clk) begin
    if (slew_accept) begin
      slew_weil_length_s1 <= {1'b0, weil_n} + WEIL_PAD_CHIPS[WEIL_LENGTH_BITS:0];
      slew_weil_index_s1  <= weil_index_start;
    end else if (slew_setup) begin
      slew_weil_distance_s1 <= weil_distance_start[WEIL_INDEX_WIDTH-1:0];
    end else if (slew_step) begin
      slew_weil_index_s1 <= step_weil_index;
      slew_weil_distance_s1 <= step_weil_distance;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_weil_s1 <= 1'b0;
      slew_overlay_run_s1 <= 1'b0;
    end else if (slew_accept) begin
      slew_weil_s1 <= weil_selected && !overlay_request;
      slew_overlay_run_s1 <= overlay_request;
    end
  end

  // T from the index of the next chip, at the finish
  wire [WEIL_LENGTH_BITS:0] weil_t_low = {1'b0, slew_weil_index_s1} -
      FILL_CHIPS[WEIL_LENGTH_BITS:0];
  wire [WEIL_LENGTH_BITS:0] weil_t_high = {1'b0, slew_weil_index_s1} + slew_weil_length_s1 -
      FILL_CHIPS[WEIL_LENGTH_BITS:0];
  wire [WEIL_LENGTH_BITS-1:0] weil_t_end = weil_t_low[WEIL_LENGTH_BITS] ?
      weil_t_high[WEIL_LENGTH_BITS-1:0] : weil_t_low[WEIL_LENGTH_BITS-1:0];

  wire unused_weil = &{
    1'b0,
    weil_ahead[WEIL_LENGTH_BITS+1:WEIL_INDEX_WIDTH],
    weil_distance_start[WEIL_LENGTH_BITS],
    weil_t_high[WEIL_LENGTH_BITS]
  };

  // OVERLAY COMPUTATION
  // Up to eight Galois clocks a cycle from the initial states. The request
  // checks keep k below the overlay length, so the cut never falls inside.
  reg [OVERLAY_STATE_BITS-1:0] overlay_run_next;
  reg [OVERLAY_STATE_BITS-1:0] overlay_run_step;
  integer overlay_step;

  always @(*) begin
    overlay_run_next = overlay_now;
    for (overlay_step = 0; overlay_step < STEPS; overlay_step = overlay_step + 1) begin
      overlay_run_step = {
        galois(
          overlay_run_next[OVERLAY_BITS+:OVERLAY_BITS], overlay_taps[OVERLAY_BITS+:OVERLAY_BITS]
        ),
        galois(overlay_run_next[0+:OVERLAY_BITS], overlay_taps[0+:OVERLAY_BITS])
      };
      if (slew_chip_on_s1[overlay_step]) overlay_run_next = overlay_run_step;
    end
  end

  function automatic [OVERLAY_BITS-1:0] galois;
    input [OVERLAY_BITS-1:0] state;
    input [OVERLAY_BITS-1:0] taps;
    begin
      galois = (state >> 1) ^ (state[0] ? taps : {OVERLAY_BITS{1'b0}});
    end
  endfunction

  wire [OVERLAY_COUNT_BITS-1:0] overlay_run_count = overlay_count_now +
      {{(OVERLAY_COUNT_BITS - STEP_COUNT_BITS) {1'b0}}, slew_chips_s1};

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
                overlay_request ? {
              {(ML_SLEW_BITS - OVERLAY_COUNT_BITS) {1'b0}}, slew_count[OVERLAY_COUNT_BITS-1:0]
            } : slew_count[CL_SLEW_FLAG_BIT] ? {1'b0, slew_count[CL_SLEW_FLAG_BIT-1:0]} :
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
  // SLEW adds N in the setup cycle, from the registered count, so the
  // 32-bit add does not hang off the start port.
  always @(posedge clk) begin
    if (load_word[CTX_W_PHASE]) begin
      slew_phase_s1 <= slew_load_data;
    end else if (slew_accept && slew_init) begin
      slew_phase_s1 <= {
        slew_args[2*LANE+:LANE], slew_args[1*LANE+:LANE], {LANE{1'b0}}, slew_args[0+:LANE]
      };
    end else if (slew_setup && !slew_fill_s1) begin
      slew_phase_s1[CTX_CHIP_COUNT_LSB+:LANE] <= slew_phase_s1[CTX_CHIP_COUNT_LSB+:LANE] +
          {{(LANE - ML_SLEW_BITS) {1'b0}}, slew_remaining_s1};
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
  // In Weil mode and for the overlay computation word 5 holds the overlay
  // states and count, T and the TMBOC slot, and every other bit is 0.
  wire [WORD-1:0] weil_code_start = weil_code(
      overlay_init,
      {OVERLAY_COUNT_BITS{1'b0}},
      WEIL_FILL_SLOT[TMBOC_SLOT_BITS-1:0],
      {WEIL_LENGTH_BITS{1'b0}}
  );

  function [WORD-1:0] weil_code;
    input [OVERLAY_STATE_BITS-1:0] overlay;
    input [OVERLAY_COUNT_BITS-1:0] count;
    input [TMBOC_SLOT_BITS-1:0] slot;
    input [WEIL_LENGTH_BITS-1:0] index;
    begin
      weil_code = {WORD{1'b0}};
      weil_code[CTX_OVERLAY0_LSB+:OVERLAY_BITS] = overlay[0+:OVERLAY_BITS];
      weil_code[CTX_OVERLAY1_LSB+:OVERLAY_BITS] = overlay[OVERLAY_BITS+:OVERLAY_BITS];
      weil_code[CTX_WEIL_INDEX_LSB+:WEIL_LENGTH_BITS] = index;
      weil_code[CTX_WEIL_SLOT_LSB+:TMBOC_SLOT_BITS] = slot;
      weil_code[CTX_OVERLAY_COUNT_LSB+:OVERLAY_COUNT_BITS] = count;
    end
  endfunction

  wire weil_start = weil_selected || overlay_request;

  always @(posedge clk) begin
    if (load_word[CTX_W_CODE]) begin
      slew_code_s1 <= slew_load_data;
    end else if (slew_accept && slew_init) begin
      slew_code_s1 <= weil_start ? weil_code_start : {{(WORD - INIT_BITS) {1'b0}}, slew_initial_s1};
    end else if (slew_state_s1 == STATE_STEP && slew_overlay_run_s1) begin
      slew_code_s1 <= weil_code(overlay_run_next, overlay_run_count, {TMBOC_SLOT_BITS{1'b0}},
                                {WEIL_LENGTH_BITS{1'b0}});
    end else if (slew_state_s1 == STATE_STEP && slew_weil_s1) begin
      slew_code_s1 <=
          weil_code(step_overlay, step_overlay_count, step_weil_slot, {WEIL_LENGTH_BITS{1'b0}});
    end else if (slew_state_s1 == STATE_STEP) begin
      slew_code_s1[CTX_LFSR0_LSB+:INIT_BITS] <= step_lfsr;
    end else if (slew_state_s1 == STATE_FINISH && slew_weil_s1) begin
      slew_code_s1 <= weil_code(
          overlay_now,
          overlay_count_now,
          slew_code_s1[CTX_WEIL_SLOT_LSB+:TMBOC_SLOT_BITS],
          weil_t_end
      );
    end else if (slew_state_s1 == STATE_FINISH && !slew_overlay_run_s1) begin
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
