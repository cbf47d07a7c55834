// Time-shared K=7 rate-1/2 Viterbi step.
module ml_sym_viterbi (
    clk,
    rst_n,
    vit_start,
    vit_slot,
    vit_pointer,
    vit_first,
    vit_norm,
    vit_trace,
    vit_sign1,
    vit_magnitude1,
    vit_sign2,
    vit_magnitude2,
    vit_g1,
    vit_g2,
    vit_done,
    vit_norm_next,
    vit_best,
    vit_bit
);

  `include "ml_sym.vh"

  input wire clk;
  input wire rst_n;
  input wire vit_start;
  input wire [SYM_SLOT_BITS-1:0] vit_slot;
  input wire [VIT_DEPTH_BITS-1:0] vit_pointer;
  input wire vit_first;
  input wire [VIT_METRIC_BITS-1:0] vit_norm;
  input wire vit_trace;
  input wire vit_sign1;
  input wire [SYM_MAGNITUDE_BITS-1:0] vit_magnitude1;
  input wire vit_sign2;
  input wire [SYM_MAGNITUDE_BITS-1:0] vit_magnitude2;
  input wire [SYM_POLY_BITS-1:0] vit_g1;
  input wire [SYM_POLY_BITS-1:0] vit_g2;
  output reg vit_done;
  output reg [VIT_METRIC_BITS-1:0] vit_norm_next;
  output reg [VIT_STATE_BITS-1:0] vit_best;
  output reg vit_bit;

  localparam integer METRIC_RAM_DEPTH = 256;
  localparam integer METRIC_ADDRESS_BITS = 8;
  localparam integer DECISION_RAM_DEPTH = 2048;
  localparam integer DECISION_ADDRESS_BITS = 11;
  localparam integer DECISION_RAM_WIDTH = 39;
  localparam integer HALF_BITS = 32;
  localparam integer WORD_BITS = 3;
  localparam integer BRANCH_BITS = 4;
  localparam integer BUTTERFLIES = 4;
  localparam integer MACRO_BITS = 2;  // bank and slot bit 5
  localparam integer CODE_BITS = 2;  // c1 and c2
  localparam integer CANDIDATE_BITS = VIT_METRIC_BITS + VIT_STATE_BITS;
  localparam [VIT_DEPTH_BITS:0] TRACE_MOVES = VIT_TRACE_MOVES[VIT_DEPTH_BITS:0];

  localparam integer STATE_BITS = 3;
  localparam [STATE_BITS-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_BITS-1:0] STATE_ACS = 3'd1;
  localparam [STATE_BITS-1:0] STATE_DRAIN = 3'd2;
  localparam [STATE_BITS-1:0] STATE_TRACE = 3'd3;
  localparam [STATE_BITS-1:0] STATE_FINISH = 3'd4;

  reg [STATE_BITS-1:0] vit_state;
  reg [SYM_SLOT_BITS-1:0] vit_slot_q;
  reg [VIT_DEPTH_BITS-1:0] vit_pointer_q;
  reg vit_first_q;
  reg [VIT_METRIC_BITS-1:0] vit_norm_q;
  reg vit_trace_q;
  reg [SYM_POLY_BITS-1:0] vit_g1_q;
  reg [SYM_POLY_BITS-1:0] vit_g2_q;
  reg [BRANCH_BITS-1:0] vit_branch[0:3];  // by c1, c2

  // READ ISSUE
  reg [WORD_BITS:0] vit_read_count;
  reg [VIT_DEPTH_BITS:0] vit_trace_count;
  wire vit_read_issue = vit_state == STATE_ACS && !vit_read_count[WORD_BITS];
  reg vit_decision_write;
  wire vit_trace_issue = vit_state == STATE_TRACE && vit_trace_count < TRACE_MOVES &&
      !vit_decision_write;
  wire vit_parity = vit_pointer_q[0];

  reg vit_valid_s1;
  reg [WORD_BITS-1:0] vit_word_s1;
  reg vit_valid_s2;
  reg [WORD_BITS-1:0] vit_word_s2;
  reg vit_trace_s1;
  reg vit_trace_s2;
  reg [VIT_STATES-1:0] vit_read_s2;

  // METRIC RAMS
  // Four macros by bank and slot bit 5. A step reads the bank of the pointer
  // parity and writes the other one, so reads and writes never share a macro.
  reg vit_write_enable;
  reg [WORD_BITS-1:0] vit_write_word;
  reg [VIT_STATES-1:0] vit_write_data;
  wire [VIT_STATES-1:0] vit_metric_read[0:3];
  wire [METRIC_ADDRESS_BITS-1:0] vit_read_address = {
    vit_slot_q[4:0], vit_read_count[WORD_BITS-1:0]
  };
  wire [METRIC_ADDRESS_BITS-1:0] vit_write_address = {vit_slot_q[4:0], vit_write_word};
  wire [MACRO_BITS-1:0] vit_read_macro = {vit_parity, vit_slot_q[5]};
  wire [MACRO_BITS-1:0] vit_write_macro = {!vit_parity, vit_slot_q[5]};

  genvar macro;
  generate
    for (macro = 0; macro < 4; macro = macro + 1) begin : g_metrics
      wire read_here = vit_read_issue && vit_read_macro == macro;
      wire write_here = vit_write_enable && vit_write_macro == macro;

      ml_ram_sp #(
          .WIDTH(VIT_STATES),
          .DEPTH(METRIC_RAM_DEPTH)
      ) u_metrics (
          .clk           (clk),
          .ram_enable    (read_here || write_here),
          .ram_write     (write_here),
          .ram_address   (write_here ? vit_write_address : vit_read_address),
          .ram_write_data(vit_write_data),
          .ram_read_data (vit_metric_read[macro])
      );
    end
  endgenerate

  // DECISION RAMS
  reg [VIT_STATES-1:0] vit_decisions;
  wire [VIT_DEPTH_BITS-1:0] vit_trace_index = vit_pointer_q - vit_trace_count[VIT_DEPTH_BITS-1:0];
  wire [DECISION_ADDRESS_BITS-1:0] vit_decision_address = vit_decision_write ?
      {vit_slot_q, vit_pointer_q} : {vit_slot_q, vit_trace_index};
  wire [DECISION_RAM_WIDTH-1:0] vit_decision_low;
  wire [DECISION_RAM_WIDTH-1:0] vit_decision_high;
  wire vit_decision_unused = |{vit_decision_low[DECISION_RAM_WIDTH-1:HALF_BITS],
      vit_decision_high[DECISION_RAM_WIDTH-1:HALF_BITS]};

  ml_ram_sp #(
      .WIDTH(DECISION_RAM_WIDTH),
      .DEPTH(DECISION_RAM_DEPTH)
  ) u_decisions_low (
      .clk           (clk),
      .ram_enable    (vit_decision_write || vit_trace_issue),
      .ram_write     (vit_decision_write),
      .ram_address   (vit_decision_address),
      .ram_write_data({{(DECISION_RAM_WIDTH - HALF_BITS) {1'b0}}, vit_decisions[HALF_BITS-1:0]}),
      .ram_read_data (vit_decision_low)
  );

  ml_ram_sp #(
      .WIDTH(DECISION_RAM_WIDTH),
      .DEPTH(DECISION_RAM_DEPTH)
  ) u_decisions_high (
      .clk(clk),
      .ram_enable(vit_decision_write || vit_trace_issue),
      .ram_write(vit_decision_write),
      .ram_address(vit_decision_address),
      .ram_write_data({
        {(DECISION_RAM_WIDTH - HALF_BITS) {1'b0}}, vit_decisions[VIT_STATES-1:HALF_BITS]
      }),
      .ram_read_data(vit_decision_high)
  );

  // SRAM OUTPUT REGISTER
  reg [MACRO_BITS-1:0] vit_read_macro_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_valid_s1 <= 1'b0;
      vit_valid_s2 <= 1'b0;
      vit_trace_s1 <= 1'b0;
      vit_trace_s2 <= 1'b0;
      vit_word_s1 <= {WORD_BITS{1'b0}};
      vit_word_s2 <= {WORD_BITS{1'b0}};
      vit_read_macro_s1 <= 2'd0;
    end else begin
      vit_valid_s1 <= vit_read_issue;
      vit_valid_s2 <= vit_valid_s1;
      vit_trace_s1 <= vit_trace_issue;
      vit_trace_s2 <= vit_trace_s1;
      vit_word_s1 <= vit_read_count[WORD_BITS-1:0];
      vit_word_s2 <= vit_word_s1;
      vit_read_macro_s1 <= vit_read_macro;
    end
  end

  always @(posedge clk) begin
    if (vit_trace_s1) begin
      vit_read_s2 <= {vit_decision_high[HALF_BITS-1:0], vit_decision_low[HALF_BITS-1:0]};
    end else if (vit_valid_s1) begin
      vit_read_s2 <= vit_first_q ? {VIT_STATES{1'b0}} : vit_metric_read[vit_read_macro_s1];
    end
  end

  // ADD, COMPARE, SELECT
  // Word k holds old states 8k to 8k+7, which feed butterflies 4k to 4k+3.
  // New states 4k+i go to the low half of the result and 32+4k+i to the high half.
  reg [VIT_STATES-1:0] vit_result_s3;
  reg [2*BUTTERFLIES-1:0] vit_select_s3;
  reg vit_valid_s3;
  reg [WORD_BITS-1:0] vit_word_s3;
  reg [VIT_STATES-1:0] acs_metrics;
  reg [2*BUTTERFLIES-1:0] acs_select;

  integer butterfly;
  integer high;
  reg [VIT_STATE_BITS-1:0] acs_state;
  reg [SYM_POLY_BITS-1:0] acs_register;
  reg [VIT_METRIC_BITS-1:0] acs_old0;
  reg [VIT_METRIC_BITS-1:0] acs_old1;
  reg [VIT_METRIC_BITS-1:0] acs_sum0;
  reg [VIT_METRIC_BITS-1:0] acs_sum1;
  reg [VIT_METRIC_BITS-1:0] acs_best;
  reg [CODE_BITS-1:0] acs_code0;
  reg [CODE_BITS-1:0] acs_code1;

  always @(*) begin
    acs_metrics = {VIT_STATES{1'b0}};
    acs_select  = {2 * BUTTERFLIES{1'b0}};
    for (butterfly = 0; butterfly < BUTTERFLIES; butterfly = butterfly + 1) begin
      for (high = 0; high < 2; high = high + 1) begin
        acs_state = {high[0], vit_word_s2, butterfly[1:0]};
        acs_old0 = vit_read_s2[16*butterfly+:VIT_METRIC_BITS];
        acs_old1 = vit_read_s2[16*butterfly+VIT_METRIC_BITS+:VIT_METRIC_BITS];
        acs_register = {acs_state[5], acs_state[4:0], 1'b0};
        acs_code0 = {^(acs_register & vit_g1_q), ^(acs_register & vit_g2_q)};
        acs_register = {acs_state[5], acs_state[4:0], 1'b1};
        acs_code1 = {^(acs_register & vit_g1_q), ^(acs_register & vit_g2_q)};
        acs_sum0 = acs_old0 + {4'd0, vit_branch[acs_code0]};
        acs_sum1 = acs_old1 + {4'd0, vit_branch[acs_code1]};
        acs_best = acs_sum1 < acs_sum0 ? acs_sum1 : acs_sum0;
        acs_metrics[VIT_METRIC_BITS*(4*high+butterfly)+:VIT_METRIC_BITS] = acs_best - vit_norm_q;
        acs_select[4*high+butterfly] = acs_sum1 < acs_sum0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_valid_s3 <= 1'b0;
      vit_word_s3  <= {WORD_BITS{1'b0}};
    end else begin
      vit_valid_s3 <= vit_valid_s2;
      vit_word_s3  <= vit_word_s2;
    end
  end

  always @(posedge clk) begin
    if (vit_valid_s2) begin
      vit_result_s3 <= acs_metrics;
      vit_select_s3 <= acs_select;
    end
  end

  // MINIMUM
  // Candidates compare by metric and then by state, so the order in which
  // words arrive does not matter and a tie goes to the lowest state.
  reg [CANDIDATE_BITS-1:0] min_candidate[0:7];
  reg [CANDIDATE_BITS-1:0] min_pair_s4[0:1];
  reg min_valid_s4;
  reg [WORD_BITS-1:0] min_word_s4;
  reg [CANDIDATE_BITS-1:0] min_running;
  integer position;

  always @(*) begin
    for (position = 0; position < 8; position = position + 1) begin
      min_candidate[position] = {
        vit_result_s3[VIT_METRIC_BITS*position+:VIT_METRIC_BITS],
        position[2],
        vit_word_s3,
        position[1:0]
      };
    end
  end

  wire [CANDIDATE_BITS-1:0] min_level1[0:3];
  wire [CANDIDATE_BITS-1:0] min_level2[0:1];

  genvar pair;
  generate
    for (pair = 0; pair < 4; pair = pair + 1) begin : g_min_level1
      assign min_level1[pair] = min_candidate[2*pair+1] < min_candidate[2*pair] ?
          min_candidate[2*pair+1] : min_candidate[2*pair];
    end
    for (pair = 0; pair < 2; pair = pair + 1) begin : g_min_level2
      assign min_level2[pair] = min_level1[2*pair+1] < min_level1[2*pair] ?
          min_level1[2*pair+1] : min_level1[2*pair];
    end
  endgenerate

  always @(posedge clk) begin
    min_pair_s4[0] <= min_level2[0];
    min_pair_s4[1] <= min_level2[1];
  end

  wire [CANDIDATE_BITS-1:0] min_step = min_pair_s4[1] < min_pair_s4[0] ? min_pair_s4[1] :
      min_pair_s4[0];
  wire [CANDIDATE_BITS-1:0] min_merged = min_step < min_running ? min_step : min_running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_valid_s4 <= 1'b0;
      min_word_s4  <= {WORD_BITS{1'b0}};
    end else begin
      min_valid_s4 <= vit_valid_s3;
      min_word_s4  <= vit_word_s3;
    end
  end

  // RESULT HOLD AND WRITE BACK
  reg [VIT_STATES-1:0] vit_hold;
  reg [VIT_STATES-1:0] vit_hold_high;
  reg vit_hold_high_pending;
  reg [WORD_BITS-1:0] vit_hold_high_word;
  wire [HALF_BITS-1:0] vit_hold_low_half = vit_hold[HALF_BITS-1:0];
  wire [HALF_BITS-1:0] vit_hold_high_half = vit_hold[VIT_STATES-1:HALF_BITS];

  always @(*) begin
    vit_write_enable = 1'b0;
    vit_write_word   = {WORD_BITS{1'b0}};
    vit_write_data   = {VIT_STATES{1'b0}};
    if (vit_valid_s3 && vit_word_s3[0]) begin
      vit_write_enable = 1'b1;
      vit_write_word   = {1'b0, vit_word_s3[2:1]};
      vit_write_data   = {vit_result_s3[HALF_BITS-1:0], vit_hold_low_half};
    end else if (vit_hold_high_pending) begin
      vit_write_enable = 1'b1;
      vit_write_word   = vit_hold_high_word;
      vit_write_data   = vit_hold_high;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_hold_high_pending <= 1'b0;
      vit_hold_high_word <= {WORD_BITS{1'b0}};
    end else begin
      vit_hold_high_pending <= vit_valid_s3 && vit_word_s3[0];
      vit_hold_high_word <= {1'b1, vit_word_s3[2:1]};
    end
  end

  integer decision;

  always @(posedge clk) begin
    if (vit_valid_s3 && !vit_word_s3[0]) begin
      vit_hold <= vit_result_s3;
    end
    if (vit_valid_s3 && vit_word_s3[0]) begin
      vit_hold_high <= {vit_result_s3[VIT_STATES-1:HALF_BITS], vit_hold_high_half};
    end
    if (vit_valid_s3) begin
      for (decision = 0; decision < 8; decision = decision + 1) begin
        vit_decisions[{decision[2], vit_word_s3, decision[1:0]}] <= vit_select_s3[decision];
      end
    end
  end

  // SEQUENCE
  reg [VIT_STATE_BITS-1:0] vit_trace_state;
  wire vit_trace_decision = vit_read_s2[vit_trace_state];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_state <= STATE_IDLE;
      vit_slot_q <= 6'd0;
      vit_pointer_q <= 5'd0;
      vit_first_q <= 1'b0;
      vit_norm_q <= 8'd0;
      vit_trace_q <= 1'b0;
      vit_g1_q <= 7'd0;
      vit_g2_q <= 7'd0;
      vit_branch[0] <= {BRANCH_BITS{1'b0}};
      vit_branch[1] <= {BRANCH_BITS{1'b0}};
      vit_branch[2] <= {BRANCH_BITS{1'b0}};
      vit_branch[3] <= {BRANCH_BITS{1'b0}};
      vit_read_count <= {(WORD_BITS + 1) {1'b0}};
      vit_trace_count <= {(VIT_DEPTH_BITS + 1) {1'b0}};
      vit_trace_state <= 6'd0;
      vit_decision_write <= 1'b0;
      min_running <= {CANDIDATE_BITS{1'b0}};
      vit_done <= 1'b0;
      vit_norm_next <= 8'd0;
      vit_best <= 6'd0;
      vit_bit <= 1'b0;
    end else begin
      vit_done <= 1'b0;
      vit_decision_write <= 1'b0;
      if (min_valid_s4) begin
        min_running <= min_word_s4 == {WORD_BITS{1'b0}} ? min_step : min_merged;
      end
      case (vit_state)
        STATE_IDLE: begin
          if (vit_start) begin
            vit_state <= STATE_ACS;
            vit_slot_q <= vit_slot;
            vit_pointer_q <= vit_pointer;
            vit_first_q <= vit_first;
            vit_norm_q <= vit_first ? 8'd0 : vit_norm;
            vit_trace_q <= vit_trace;
            vit_g1_q <= vit_g1;
            vit_g2_q <= vit_g2;
            vit_branch[0] <= {1'b0, vit_sign1 ? vit_magnitude1 : 3'd0} +
                {1'b0, vit_sign2 ? vit_magnitude2 : 3'd0};
            vit_branch[1] <= {1'b0, vit_sign1 ? vit_magnitude1 : 3'd0} +
                {1'b0, vit_sign2 ? 3'd0 : vit_magnitude2};
            vit_branch[2] <= {1'b0, vit_sign1 ? 3'd0 : vit_magnitude1} +
                {1'b0, vit_sign2 ? vit_magnitude2 : 3'd0};
            vit_branch[3] <= {1'b0, vit_sign1 ? 3'd0 : vit_magnitude1} +
                {1'b0, vit_sign2 ? 3'd0 : vit_magnitude2};
            vit_read_count <= {(WORD_BITS + 1) {1'b0}};
          end
        end
        STATE_ACS: begin
          vit_read_count <= vit_read_count + 1'b1;
          if (vit_read_count[WORD_BITS]) begin
            vit_state <= STATE_DRAIN;
          end
        end
        STATE_DRAIN: begin
          // The last word leaves the minimum stage five cycles after its read.
          if (!vit_valid_s1 && !vit_valid_s2 && !vit_valid_s3 && !min_valid_s4 &&
              !vit_hold_high_pending) begin
            vit_decision_write <= 1'b1;
            vit_norm_next <= min_running[CANDIDATE_BITS-1:VIT_STATE_BITS];
            vit_best <= min_running[VIT_STATE_BITS-1:0];
            vit_trace_state <= min_running[VIT_STATE_BITS-1:0];
            vit_trace_count <= {(VIT_DEPTH_BITS + 1) {1'b0}};
            vit_state <= vit_trace_q ? STATE_TRACE : STATE_FINISH;
          end
        end
        STATE_TRACE: begin
          if (vit_trace_issue) begin
            vit_trace_count <= vit_trace_count + 1'b1;
          end
          if (vit_trace_s2) begin
            vit_trace_state <= {vit_trace_state[4:0], vit_trace_decision};
          end
          if (vit_trace_count == TRACE_MOVES && !vit_trace_s1 && !vit_trace_s2) begin
            vit_state <= STATE_FINISH;
          end
        end
        default: begin
          vit_bit   <= vit_trace_state[5];
          vit_done  <= 1'b1;
          vit_state <= STATE_IDLE;
        end
      endcase
    end
  end

endmodule
