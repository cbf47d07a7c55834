// Code generator of the engine, one composite chip per prompt advance.
module ml_cgen #(
    parameter integer TABLE = 0
) (
    clk,
    rst_n,
    profile_bus,
    cgen_load_valid,
    cgen_load_index,
    cgen_load_data,
    cgen_advance,
    cgen_window,
    cgen_ms_chip,
    cgen_parity,
    cgen_sec_index0,
    cgen_sec_index1,
    cgen_cl_armed,
    cgen_cl_install,
    cgen_code_word,
    cgen_window_store,
    cgen_tmboc,
    cgen_modulation,
    cgen_weil_ready,
    cgen_table_read,
    cgen_table_row,
    cgen_table_data,
    cgen_table_head
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_engine.vh"
  `include "ml_profile.vh"

  localparam integer TABLE_ROW_BITS = 8;
  localparam integer TABLE_ROW_WIDTH = 64;

  input wire clk;
  input wire rst_n;
  input wire [ML_PROFILES*PBUS_BITS-1:0] profile_bus;
  input wire cgen_load_valid;
  input wire [ML_CTX_INDEX_BITS-1:0] cgen_load_index;
  input wire [ML_CTX_WORD_BITS-1:0] cgen_load_data;
  input wire cgen_advance;
  output wire [ML_WINDOW_BITS-1:0] cgen_window;
  output wire [ML_MS_CHIP_BITS-1:0] cgen_ms_chip;
  output wire cgen_parity;
  output wire [ML_SEC_INDEX_BITS-1:0] cgen_sec_index0;
  output wire [ML_SEC_INDEX_BITS-1:0] cgen_sec_index1;
  input wire cgen_cl_armed;
  output wire cgen_cl_install;
  output wire [ML_CTX_WORD_BITS-1:0] cgen_code_word;  // word 5 as stored
  output wire [ML_WINDOW_BITS-1:0] cgen_window_store;  // word 4 window, signs in Weil mode
  output wire [ML_WINDOW_CHIPS-1:0] cgen_tmboc;  // TMBOC flag of each window entry
  output wire [2*MODULATION_BITS-1:0] cgen_modulation;
  output wire cgen_weil_ready;
  output wire cgen_table_read;
  output wire [TABLE_ROW_BITS-1:0] cgen_table_row;
  input wire [TABLE_ROW_WIDTH-1:0] cgen_table_data;
  input wire [TABLE_ROW_WIDTH-1:0] cgen_table_head;  // table words 0 and 1

  localparam integer INIT_BITS = ML_LFSRS * ML_LFSR_BITS;
  localparam integer CM_SLOTS_LSB = 2;  // clock slots of LFSR 1
  localparam integer BASE_PROFILE_BITS = PBUS_WEIL_ARMS_LSB;
  localparam integer WEIL_PROFILE_BITS = PBUS_BITS - PBUS_WEIL_ARMS_LSB;
  localparam integer WEIL_KEPT_BITS = PBUS_OVERLAY_LENGTH_LSB - PBUS_WEIL_ARMS_LSB;
  localparam integer OVERLAY_SETUP_BITS = 2 * OVERLAY_BITS;
  localparam integer ENTRY_CODE_BITS = 2;

  // GENERATOR STATE
  // The state is a copy of the channel's context words, so it takes no reset.
  reg [BASE_PROFILE_BITS-1:0] cgen_profile;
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

  // WEIL MODE SIGNALS
  wire weil_mode;
  wire [1:0] weil_chip;
  wire weil_zero;
  wire weil_take;
  wire [ML_WINDOW_ENTRY_BITS-1:0] weil_entry;
  wire [2*OVERLAY_BITS-1:0] weil_overlay;
  wire [OVERLAY_COUNT_BITS-1:0] weil_overlay_count;

  ml_cgen_step u_step (
      .step_profile       ({{WEIL_PROFILE_BITS{1'b0}}, cgen_profile}),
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
      cgen_profile     <= selected_profile[BASE_PROFILE_BITS-1:0];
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
  // In Weil mode the window is loaded with the signs of its entries, and the
  // prime of the table streams turns them into references. The chips are
  // kept beside the window to give the signs back at the store.
  wire weil_regen;
  wire [2*ML_WINDOW_CHIPS-1:0] weil_regen_chips;
  wire [2*ML_WINDOW_CHIPS-1:0] cgen_chips;

  function automatic [ENTRY_CODE_BITS-1:0] chip_flip;
    input [ENTRY_CODE_BITS-1:0] code;
    input chip;
    begin
      chip_flip = chip && code[0] ? {~code[1], code[0]} : code;
    end
  endfunction

  function automatic [ML_WINDOW_BITS-1:0] window_flip;
    input [ML_WINDOW_BITS-1:0] window;
    input [2*ML_WINDOW_CHIPS-1:0] chips;
    integer entry;
    begin
      window_flip = window;
      for (entry = 0; entry < ML_WINDOW_CHIPS; entry = entry + 1) begin
        window_flip[entry*ML_WINDOW_ENTRY_BITS+WIN_ARM0_LSB+:ENTRY_CODE_BITS] = chip_flip(
            window[entry*ML_WINDOW_ENTRY_BITS+WIN_ARM0_LSB+:ENTRY_CODE_BITS], chips[2*entry]);
        window_flip[entry*ML_WINDOW_ENTRY_BITS+WIN_ARM1_LSB+:ENTRY_CODE_BITS] = chip_flip(
            window[entry*ML_WINDOW_ENTRY_BITS+WIN_ARM1_LSB+:ENTRY_CODE_BITS], chips[2*entry+1]);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (cgen_load_valid && cgen_load_index == WORD_RATE) begin
      cgen_window_q <= cgen_load_data[CTX_WINDOW_LSB+:ML_WINDOW_BITS];
    end else if (weil_regen) begin
      cgen_window_q <= window_flip(cgen_window_q, weil_regen_chips);
    end else if (cgen_advance && weil_mode) begin
      cgen_window_q <= {weil_entry, cgen_window_q[ML_WINDOW_BITS-1:ML_WINDOW_ENTRY_BITS]};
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
  wire cgen_cl_take = cgen_advance && cgen_cl_armed && cgen_cm_clock && !weil_mode &&
      cgen_count1_q == {CTX_COUNT1_BITS{1'b0}};

  // An overlay entry takes the place of the overlay clock at the step that
  // produces chip 0, inside the step, because that chip already uses it.
  assign weil_take = cgen_advance && cgen_cl_armed && weil_mode && weil_zero;

  // LFSRS AND SHORT-CYCLE COUNTERS
  always @(posedge clk) begin
    if (cgen_load_valid && cgen_load_index == WORD_CODE) begin
      cgen_lfsr_q   <= cgen_load_data[CTX_LFSR0_LSB+:INIT_BITS];
      cgen_count0_q <= cgen_load_data[CTX_COUNT0_LSB+:CTX_COUNT0_BITS];
      cgen_count1_q <= cgen_load_data[CTX_COUNT1_LSB+:CTX_COUNT1_BITS];
      cgen_count2_q <= cgen_load_data[CTX_COUNT2_LSB+:CTX_COUNT2_BITS];
    end else if (cgen_advance && weil_mode) begin
      cgen_lfsr_q[0*ML_LFSR_BITS+:OVERLAY_BITS] <= weil_overlay[0+:OVERLAY_BITS];
      cgen_lfsr_q[1*ML_LFSR_BITS+:OVERLAY_BITS] <= weil_overlay[OVERLAY_BITS+:OVERLAY_BITS];
      cgen_count0_q[OVERLAY_COUNT_BITS-1:0] <= weil_overlay_count;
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
  assign cgen_ms_chip = cgen_ms_chip_q;
  assign cgen_parity = cgen_parity_q;
  assign cgen_sec_index0 = cgen_sec_index0_q;
  assign cgen_sec_index1 = cgen_sec_index1_q;
  assign cgen_cl_install = cgen_cl_take || weil_take;
  assign cgen_window_store = window_flip(cgen_window_q, cgen_chips);

  // STORED CODE WORD
  // Weil mode names only the overlay, the index and slot of entry 0 and the
  // overlay count in word 5. Every other bit is stored as 0.
  wire [WEIL_LENGTH_BITS-1:0] weil_index;
  wire [ TMBOC_SLOT_BITS-1:0] weil_slot;
  reg  [ML_CTX_WORD_BITS-1:0] weil_code_word;

  always @(*) begin
    weil_code_word = {ML_CTX_WORD_BITS{1'b0}};
    weil_code_word[CTX_OVERLAY0_LSB+:OVERLAY_BITS] = cgen_lfsr_q[0*ML_LFSR_BITS+:OVERLAY_BITS];
    weil_code_word[CTX_OVERLAY1_LSB+:OVERLAY_BITS] = cgen_lfsr_q[1*ML_LFSR_BITS+:OVERLAY_BITS];
    weil_code_word[CTX_WEIL_INDEX_LSB+:WEIL_LENGTH_BITS] = weil_index;
    weil_code_word[CTX_WEIL_SLOT_LSB+:TMBOC_SLOT_BITS] = weil_slot;
    weil_code_word[CTX_OVERLAY_COUNT_LSB+:OVERLAY_COUNT_BITS] =
        cgen_count0_q[OVERLAY_COUNT_BITS-1:0];
  end

  assign cgen_code_word = weil_mode ? weil_code_word :
      {cgen_count2_q, cgen_count1_q, cgen_count0_q, cgen_lfsr_q};

  // WEIL GENERATOR
  // Only the engine with the code table has it. Elsewhere the Weil fields of
  // the profile are ignored and every channel runs in LFSR mode.
  generate
    if (TABLE != 0) begin : g_weil
      reg [WEIL_KEPT_BITS-1:0] cgen_weil_profile;
      reg [OVERLAY_COUNT_BITS-1:0] cgen_overlay_last;
      reg cgen_overlay_cut;
      reg [OVERLAY_BITS-1:0] cgen_cl_state1;
      reg [2*ML_WINDOW_CHIPS-1:0] cgen_chips_q;
      reg [ML_WINDOW_CHIPS-1:0] cgen_tmboc_q;
      wire [ML_WINDOW_CHIPS-1:0] regen_flags;
      wire weil_tmboc;
      wire weil_primed;

      always @(posedge clk) begin
        if (cgen_profile_fetch) begin
          cgen_weil_profile <= selected_profile[PBUS_OVERLAY_LENGTH_LSB-1:BASE_PROFILE_BITS];
          cgen_overlay_last <= selected_profile[PBUS_OVERLAY_LENGTH_LSB+:OVERLAY_COUNT_BITS] - 1'b1;
          cgen_overlay_cut <= selected_profile[PBUS_OVERLAY_LENGTH_LSB+:OVERLAY_COUNT_BITS] != 0;
        end
        if (cgen_load_valid && cgen_load_index == WORD_CL) begin
          cgen_cl_state1 <= cgen_load_data[CL_WORD_STATE1_LSB+:OVERLAY_BITS];
        end
      end

      wire [PBUS_BITS-1:0] weil_profile = {
        {OVERLAY_COUNT_BITS{1'b0}}, cgen_weil_profile, {BASE_PROFILE_BITS{1'b0}}
      };

      wire [1:0] weil_arms = weil_profile[PBUS_WEIL_ARMS_LSB+:2];

      assign weil_mode = |weil_arms;
      assign cgen_modulation = weil_profile[PBUS_MOD0_LSB+:2*MODULATION_BITS];

      ml_cgen_weil_step u_weil_step (
          .step_profile(cgen_profile),
          .step_weil_arms(weil_arms),
          .step_overlay_select(weil_profile[PBUS_OVERLAY_LSB+:2]),
          .step_overlay_setup({
            cgen_init[1*ML_LFSR_BITS+:OVERLAY_SETUP_BITS],
            cgen_init[0*ML_LFSR_BITS+:OVERLAY_SETUP_BITS]
          }),
          .step_overlay_last(cgen_overlay_last),
          .step_overlay_cut(cgen_overlay_cut),
          .step_ms_chip_in(cgen_ms_chip_q),
          .step_parity_in(cgen_parity_q),
          .step_sec_index0_in(cgen_sec_index0_q),
          .step_sec_index1_in(cgen_sec_index1_q),
          .step_weil_chip(weil_chip),
          .step_weil_zero(weil_zero),
          .step_overlay_in({
            cgen_lfsr_q[1*ML_LFSR_BITS+:OVERLAY_BITS], cgen_lfsr_q[0*ML_LFSR_BITS+:OVERLAY_BITS]
          }),
          .step_overlay_count_in(cgen_count0_q[OVERLAY_COUNT_BITS-1:0]),
          .step_entry_take(weil_take),
          .step_entry_state({cgen_cl_state1, cgen_cl_state[OVERLAY_BITS-1:0]}),
          .step_entry_count(cgen_cl_count[OVERLAY_COUNT_BITS-1:0]),
          .step_entry(weil_entry),
          .step_overlay_out(weil_overlay),
          .step_overlay_count_out(weil_overlay_count)
      );

      ml_cgen_weil u_weil (
          .clk             (clk),
          .rst_n           (rst_n),
          .weil_enable     (weil_mode),
          .weil_length     (weil_profile[PBUS_WEIL_LENGTH_LSB+:WEIL_LENGTH_BITS]),
          .weil_pad        (weil_profile[PBUS_PAD_LSB+:WEIL_PAD_CHIPS]),
          .weil_tmboc_mask (weil_profile[PBUS_TMBOC_LSB+:TMBOC_SLOTS]),
          .weil_load_valid (cgen_load_valid),
          .weil_load_index (cgen_load_index),
          .weil_load_data  (cgen_load_data),
          .weil_advance    (cgen_advance && weil_mode),
          .weil_table_read (cgen_table_read),
          .weil_table_row  (cgen_table_row),
          .weil_table_data (cgen_table_data),
          .weil_head       (cgen_table_head),
          .weil_chip       (weil_chip),
          .weil_chip_zero  (weil_zero),
          .weil_tmboc      (weil_tmboc),
          .weil_primed     (weil_primed),
          .weil_regen      (weil_regen),
          .weil_regen_chips(weil_regen_chips),
          .weil_regen_flags(regen_flags),
          .weil_index      (weil_index),
          .weil_slot       (weil_slot)
      );

      // LFSR mode keeps the chips at 0, so its window reads back unchanged.
      always @(posedge clk) begin
        if (cgen_load_valid && cgen_load_index == WORD_RATE) begin
          cgen_chips_q <= {2 * ML_WINDOW_CHIPS{1'b0}};
          cgen_tmboc_q <= {ML_WINDOW_CHIPS{1'b0}};
        end else if (weil_regen) begin
          cgen_chips_q <= weil_regen_chips;
          cgen_tmboc_q <= regen_flags;
        end else if (cgen_advance) begin
          cgen_chips_q <= {weil_mode ? weil_chip : 2'b00, cgen_chips_q[2*ML_WINDOW_CHIPS-1:2]};
          cgen_tmboc_q <= {weil_mode && weil_tmboc, cgen_tmboc_q[ML_WINDOW_CHIPS-1:1]};
        end
      end

      assign cgen_chips = cgen_chips_q;
      assign cgen_tmboc = cgen_tmboc_q;
      assign cgen_weil_ready = !weil_mode || weil_primed;

      wire unused_weil_profile = &{1'b0, weil_profile[BASE_PROFILE_BITS-1:0],
                                  weil_profile[PBUS_BITS-1:PBUS_OVERLAY_LENGTH_LSB],
                                  cgen_cl_state[ML_LFSR_BITS-1:OVERLAY_BITS]};
    end else begin : g_no_weil
      assign weil_mode = 1'b0;
      assign weil_chip = 2'b00;
      assign weil_zero = 1'b0;
      assign weil_entry = {ML_WINDOW_ENTRY_BITS{1'b0}};
      assign weil_overlay = {2 * OVERLAY_BITS{1'b0}};
      assign weil_overlay_count = {OVERLAY_COUNT_BITS{1'b0}};
      assign weil_regen = 1'b0;
      assign weil_regen_chips = {2 * ML_WINDOW_CHIPS{1'b0}};
      assign weil_index = {WEIL_LENGTH_BITS{1'b0}};
      assign weil_slot = {TMBOC_SLOT_BITS{1'b0}};
      assign cgen_chips = {2 * ML_WINDOW_CHIPS{1'b0}};
      assign cgen_tmboc = {ML_WINDOW_CHIPS{1'b0}};
      assign cgen_modulation = {2 * MODULATION_BITS{1'b0}};
      assign cgen_weil_ready = 1'b1;
      assign cgen_table_read = 1'b0;
      assign cgen_table_row = {TABLE_ROW_BITS{1'b0}};

      wire unused_table = &{
        1'b0,
        cgen_table_data,
        cgen_table_head,
        selected_profile[PBUS_BITS-1:BASE_PROFILE_BITS],
        weil_chip
      };
    end
  endgenerate

endmodule
