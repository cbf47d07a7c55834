// Code replica of one segment, loaded into the transform two chips every two cycles.
module ml_acq_code (
    clk,
    rst_n,
    code_profile,
    code_init,
    code_arm,
    code_phase,
    code_start,
    code_continue,
    code_load_valid,
    code_load_data,
    code_done
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_profile.vh"
  `include "ml_acq.vh"

  input wire clk;
  input wire rst_n;
  input wire [PBUS_BITS-1:0] code_profile;
  input wire [ML_LFSRS*ML_LFSR_BITS-1:0] code_init;
  input wire code_arm;
  input wire [ACQ_PHASE_BITS-1:0] code_phase;
  input wire code_start;
  input wire code_continue;  // runs on from the previous segment's last chip
  output reg code_load_valid;
  output wire [ACQ_FFT_WORD_BITS-1:0] code_load_data;
  output reg code_done;

  localparam integer SLOT_BITS = ACQ_FFT_ADDR_BITS + 1;  // 1,024 chip slots
  localparam integer CHIP_SLOTS = ACQ_FFT_POINTS / 4;
  localparam integer ZERO_WORDS = ACQ_FFT_POINTS / 8;
  localparam integer LFSR_STATE_BITS = ML_LFSRS * ML_LFSR_BITS;
  localparam integer REF_BITS = 2;

  localparam [1:0] GEN_IDLE = 2'd0;
  localparam [1:0] GEN_SKIP = 2'd1;
  localparam [1:0] GEN_CHIPS = 2'd2;
  localparam [1:0] GEN_ZEROS = 2'd3;

  // PROFILE WITHOUT SECONDARY CODES
  reg [PBUS_BITS-1:0] profile_primary;

  always @(*) begin
    profile_primary = code_profile;
    profile_primary[PBUS_SEC0_LENGTH_LSB+:ML_SEC_INDEX_BITS] = {ML_SEC_INDEX_BITS{1'b0}};
    profile_primary[PBUS_SEC1_LENGTH_LSB+:ML_SEC_INDEX_BITS] = {ML_SEC_INDEX_BITS{1'b0}};
  end

  wire [  ML_MS_CHIP_BITS-1:0] ms_last = code_profile[PBUS_MS_CHIPS_LSB+:ML_MS_CHIP_BITS] - 1'b1;
  wire [  CTX_COUNT0_BITS-1:0] short_last0 = code_profile[PBUS_SHORT0_LSB+:CTX_COUNT0_BITS] - 1'b1;
  wire [  CTX_COUNT1_BITS-1:0] short_last1 = code_profile[PBUS_SHORT1_LSB+:CTX_COUNT1_BITS] - 1'b1;
  wire [  CTX_COUNT2_BITS-1:0] short_last2 = code_profile[PBUS_SHORT2_LSB+:CTX_COUNT2_BITS] - 1'b1;

  // GENERATOR STATE
  reg  [                  1:0] gen_state;
  reg  [  LFSR_STATE_BITS-1:0] gen_lfsr;
  reg  [  CTX_COUNT0_BITS-1:0] gen_count0;
  reg  [  CTX_COUNT1_BITS-1:0] gen_count1;
  reg  [  CTX_COUNT2_BITS-1:0] gen_count2;
  reg  [  ML_MS_CHIP_BITS-1:0] gen_ms_chip;
  reg                          gen_parity;
  reg  [   ACQ_PHASE_BITS-1:0] gen_count;  // chips left to skip, then slots and words
  reg  [         REF_BITS-1:0] gen_ref_even;
  reg  [       2*REF_BITS-1:0] gen_word_refs;

  wire [  LFSR_STATE_BITS-1:0] step_lfsr;
  wire [  CTX_COUNT0_BITS-1:0] step_count0;
  wire [  CTX_COUNT1_BITS-1:0] step_count1;
  wire [  CTX_COUNT2_BITS-1:0] step_count2;
  wire [  ML_MS_CHIP_BITS-1:0] step_ms_chip;
  wire                         step_parity;
  wire [ML_SEC_INDEX_BITS-1:0] step_sec_index0;
  wire [ML_SEC_INDEX_BITS-1:0] step_sec_index1;
  wire [   ML_WINDOW_BITS-1:0] step_window;

  ml_cgen_step u_step (
      .step_profile       (profile_primary),
      .step_init          (code_init),
      .step_ms_last       (ms_last),
      .step_short_last0   (short_last0),
      .step_short_last1   (short_last1),
      .step_short_last2   (short_last2),
      .step_lfsr_in       (gen_lfsr),
      .step_count0_in     (gen_count0),
      .step_count1_in     (gen_count1),
      .step_count2_in     (gen_count2),
      .step_ms_chip_in    (gen_ms_chip),
      .step_parity_in     (gen_parity),
      .step_sec_index0_in ({ML_SEC_INDEX_BITS{1'b0}}),
      .step_sec_index1_in ({ML_SEC_INDEX_BITS{1'b0}}),
      .step_window_in     ({ML_WINDOW_BITS{1'b0}}),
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

  // The new chip enters the window at its top entry, references of the data
  // arm in the low two bits and of the pilot arm above them.
  wire [ML_WINDOW_ENTRY_BITS-1:0] new_entry = step_window[ML_WINDOW_BITS-1-:ML_WINDOW_ENTRY_BITS];
  wire [REF_BITS-1:0] arm_ref = code_arm ? new_entry[2*REF_BITS-1:REF_BITS] : new_entry[REF_BITS-1:0];
  wire [SLOT_BITS-1:0] gen_slot = gen_count[SLOT_BITS-1:0];
  wire last_slot = gen_slot == CHIP_SLOTS[SLOT_BITS-1:0] - 1'b1;
  wire unused_count = &{1'b0, gen_count[ACQ_PHASE_BITS-1:SLOT_BITS]};
  wire [REF_BITS-1:0] slot_ref = last_slot ? REF_ZERO : arm_ref;

  wire unused_step = &{
    1'b0,
    step_sec_index0,
    step_sec_index1,
    step_window[ML_WINDOW_BITS-ML_WINDOW_ENTRY_BITS-1:0],
    new_entry[ML_WINDOW_ENTRY_BITS-1]
  };

  // SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_state       <= GEN_IDLE;
      gen_lfsr        <= {LFSR_STATE_BITS{1'b0}};
      gen_count0      <= {CTX_COUNT0_BITS{1'b0}};
      gen_count1      <= {CTX_COUNT1_BITS{1'b0}};
      gen_count2      <= {CTX_COUNT2_BITS{1'b0}};
      gen_ms_chip     <= {ML_MS_CHIP_BITS{1'b0}};
      gen_parity      <= 1'b0;
      gen_count       <= {ACQ_PHASE_BITS{1'b0}};
      gen_ref_even    <= REF_ZERO;
      gen_word_refs   <= {2 * REF_BITS{1'b0}};
      code_load_valid <= 1'b0;
      code_done       <= 1'b0;
    end else begin
      code_load_valid <= 1'b0;
      code_done       <= 1'b0;
      case (gen_state)
        GEN_IDLE: begin
          if (code_start && code_continue) begin
            gen_count <= {ACQ_PHASE_BITS{1'b0}};
            gen_state <= GEN_CHIPS;
          end else if (code_start) begin
            gen_lfsr    <= code_init;
            gen_count0  <= {CTX_COUNT0_BITS{1'b0}};
            gen_count1  <= {CTX_COUNT1_BITS{1'b0}};
            gen_count2  <= {CTX_COUNT2_BITS{1'b0}};
            gen_ms_chip <= {ML_MS_CHIP_BITS{1'b0}};
            gen_parity  <= 1'b0;
            gen_count   <= code_phase;
            gen_state   <= (code_phase != {ACQ_PHASE_BITS{1'b0}}) ? GEN_SKIP : GEN_CHIPS;
          end
        end
        GEN_SKIP: begin
          gen_lfsr    <= step_lfsr;
          gen_count0  <= step_count0;
          gen_count1  <= step_count1;
          gen_count2  <= step_count2;
          gen_ms_chip <= step_ms_chip;
          gen_parity  <= step_parity;
          gen_count   <= gen_count - 1'b1;
          if (gen_count == {{(ACQ_PHASE_BITS - 1) {1'b0}}, 1'b1}) begin
            gen_state <= GEN_CHIPS;
          end
        end
        GEN_CHIPS: begin
          // The last slot is a zero pair, so the generator holds there and the
          // next segment starts with the chip after this one's 1,023.
          if (!last_slot) begin
            gen_lfsr    <= step_lfsr;
            gen_count0  <= step_count0;
            gen_count1  <= step_count1;
            gen_count2  <= step_count2;
            gen_ms_chip <= step_ms_chip;
            gen_parity  <= step_parity;
          end
          gen_count <= gen_count + 1'b1;
          if (!gen_slot[0]) begin
            gen_ref_even <= slot_ref;
          end else begin
            gen_word_refs   <= {slot_ref, gen_ref_even};
            code_load_valid <= 1'b1;
          end
          if (last_slot) begin
            gen_count <= {ACQ_PHASE_BITS{1'b0}};
            gen_state <= GEN_ZEROS;
          end
        end
        default: begin
          gen_word_refs   <= {2 * REF_BITS{1'b0}};
          code_load_valid <= 1'b1;
          gen_count       <= gen_count + 1'b1;
          if (gen_slot == ZERO_WORDS[SLOT_BITS-1:0] - 1'b1) begin
            gen_state <= GEN_IDLE;
            code_done <= 1'b1;
          end
        end
      endcase
    end
  end

  // LOAD WORD
  function automatic [ACQ_POINT_BITS-1:0] replica_level;
    input [REF_BITS-1:0] reference;
    begin
      case (reference)
        REF_PLUS:  replica_level = ACQ_REPLICA_LEVEL[ACQ_POINT_BITS-1:0];
        REF_MINUS: replica_level = -ACQ_REPLICA_LEVEL[ACQ_POINT_BITS-1:0];
        default:   replica_level = {ACQ_POINT_BITS{1'b0}};
      endcase
    end
  endfunction

  wire [ACQ_POINT_BITS-1:0] level_even = replica_level(gen_word_refs[REF_BITS-1:0]);
  wire [ACQ_POINT_BITS-1:0] level_odd = replica_level(gen_word_refs[2*REF_BITS-1:REF_BITS]);
  wire [ACQ_POINT_BITS-1:0] zero_part = {ACQ_POINT_BITS{1'b0}};

  assign code_load_data = {
    zero_part, level_odd, zero_part, level_odd, zero_part, level_even, zero_part, level_even
  };

endmodule
