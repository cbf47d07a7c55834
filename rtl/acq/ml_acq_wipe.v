// Carrier wipe-off of four snapshot samples a cycle for the forward transform.
module ml_acq_wipe (
    clk,
    rst_n,
    wipe_rate,
    wipe_offset,
    wipe_prepare,
    wipe_ready,
    wipe_start,
    wipe_keep,
    wipe_quad_valid,
    wipe_quad_data,
    wipe_load_valid,
    wipe_load_data
);

  `include "ml_sizes.vh"
  `include "ml_acq.vh"

  input wire clk;
  input wire rst_n;
  input wire [ACQ_RATE_BITS-1:0] wipe_rate;
  input wire [ACQ_SNAP_INDEX_BITS-1:0] wipe_offset;  // first window sample in the snapshot
  input wire wipe_prepare;
  output wire wipe_ready;
  input wire wipe_start;
  input wire wipe_keep;  // start from the prepared phase instead of zero
  input wire wipe_quad_valid;
  input wire [ACQ_SNAP_WORD_SAMPLES*ML_SAMPLE_BITS-1:0] wipe_quad_data;
  output reg wipe_load_valid;
  output wire [ACQ_FFT_WORD_BITS-1:0] wipe_load_data;

  localparam integer PHASE_INDEX_BITS = 5;
  localparam integer STEP_BITS = 5;
  localparam integer POINTS = ACQ_SNAP_WORD_SAMPLES;
  localparam integer WIPED_BITS = 12;  // |I C + Q S| is at most 630

  // RATE MULTIPLES
  reg [ACQ_RATE_BITS-1:0] phase_quad;

  wire [ACQ_RATE_BITS-1:0] rate_double = {wipe_rate[ACQ_RATE_BITS-2:0], 1'b0};
  wire [ACQ_RATE_BITS-1:0] rate_quad = {wipe_rate[ACQ_RATE_BITS-3:0], 2'b00};
  wire [ACQ_RATE_BITS-1:0] phase1 = phase_quad + wipe_rate;
  wire [ACQ_RATE_BITS-1:0] phase2 = phase_quad + rate_double;
  wire [ACQ_RATE_BITS-1:0] phase3 = phase_quad + rate_double + wipe_rate;

  wire unused_phase = &{
    1'b0,
    phase1[ACQ_RATE_BITS-PHASE_INDEX_BITS-1:0],
    phase2[ACQ_RATE_BITS-PHASE_INDEX_BITS-1:0],
    phase3[ACQ_RATE_BITS-PHASE_INDEX_BITS-1:0]
  };

  // START PHASE
  // The offset times the rate is formed one offset bit a cycle, most
  // significant first, in the phase register itself.
  reg prepare_active;
  reg [STEP_BITS-1:0] prepare_step;

  wire [STEP_BITS-1:0] offset_bit = ACQ_SNAP_INDEX_BITS[STEP_BITS-1:0] - 1'b1 - prepare_step;
  wire [ACQ_RATE_BITS-1:0] prepare_term = wipe_offset[offset_bit[3:0]] ? wipe_rate :
      {ACQ_RATE_BITS{1'b0}};
  wire unused_offset_bit = &{1'b0, offset_bit[STEP_BITS-1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_quad     <= {ACQ_RATE_BITS{1'b0}};
      prepare_active <= 1'b0;
      prepare_step   <= {STEP_BITS{1'b0}};
    end else begin
      if (wipe_prepare) begin
        phase_quad     <= {ACQ_RATE_BITS{1'b0}};
        prepare_active <= 1'b1;
        prepare_step   <= {STEP_BITS{1'b0}};
      end else if (prepare_active) begin
        phase_quad   <= {phase_quad[ACQ_RATE_BITS-2:0], 1'b0} + prepare_term;
        prepare_step <= prepare_step + 1'b1;
        if (prepare_step == ACQ_SNAP_INDEX_BITS[STEP_BITS-1:0] - 1'b1) begin
          prepare_active <= 1'b0;
        end
      end else if (wipe_start && !wipe_keep) begin
        phase_quad <= {ACQ_RATE_BITS{1'b0}};
      end else if (wipe_quad_valid) begin
        phase_quad <= phase_quad + rate_quad;
      end
    end
  end

  assign wipe_ready = !prepare_active && !wipe_prepare;

  // PHASE AND SAMPLE STAGE
  reg [POINTS*PHASE_INDEX_BITS-1:0] phase_s1;
  reg [  POINTS*ML_SAMPLE_BITS-1:0] quad_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_load_valid <= 1'b0;
      phase_s1        <= {POINTS * PHASE_INDEX_BITS{1'b0}};
      quad_s1         <= {POINTS * ML_SAMPLE_BITS{1'b0}};
    end else begin
      wipe_load_valid <= wipe_quad_valid;
      if (wipe_quad_valid) begin
        quad_s1 <= wipe_quad_data;
        phase_s1 <= {
          phase3[ACQ_RATE_BITS-1-:PHASE_INDEX_BITS],
          phase2[ACQ_RATE_BITS-1-:PHASE_INDEX_BITS],
          phase1[ACQ_RATE_BITS-1-:PHASE_INDEX_BITS],
          phase_quad[ACQ_RATE_BITS-1-:PHASE_INDEX_BITS]
        };
      end
    end
  end

  // TRIG TABLE
  function automatic [ACQ_TRIG_BITS-1:0] quarter_value;
    input [2:0] entry;
    begin
      case (entry)
        3'd0: quarter_value = 8'sd64;
        3'd1: quarter_value = 8'sd61;
        3'd2: quarter_value = 8'sd56;
        3'd3: quarter_value = 8'sd49;
        3'd4: quarter_value = 8'sd41;
        3'd5: quarter_value = 8'sd30;
        3'd6: quarter_value = 8'sd19;
        default: quarter_value = 8'sd6;
      endcase
    end
  endfunction

  // Returns {S, C} for a phase index.
  function automatic [2*ACQ_TRIG_BITS-1:0] trig;
    input [PHASE_INDEX_BITS-1:0] index;
    reg [ACQ_TRIG_BITS-1:0] c;
    reg [ACQ_TRIG_BITS-1:0] s;
    begin
      c = quarter_value(index[2:0]);
      s = quarter_value(3'd7 - index[2:0]);
      case (index[4:3])
        2'd0: trig = {s, c};
        2'd1: trig = {c, -s};
        2'd2: trig = {-s, -c};
        default: trig = {-c, s};
      endcase
    end
  endfunction

  // ROTATION
  genvar point;
  generate
    for (point = 0; point < POINTS; point = point + 1) begin : g_point
      wire [ML_SAMPLE_PART_BITS-1:0] code_i = quad_s1[point*ML_SAMPLE_BITS+ML_SAMPLE_PART_BITS+:ML_SAMPLE_PART_BITS];
      wire [ML_SAMPLE_PART_BITS-1:0] code_q = quad_s1[point*ML_SAMPLE_BITS+:ML_SAMPLE_PART_BITS];
      wire marked = code_i == ML_SAMPLE_MARK_I[ML_SAMPLE_PART_BITS-1:0];
      wire signed [ML_SAMPLE_PART_BITS-1:0] level_i = marked ? {ML_SAMPLE_PART_BITS{1'b0}} : code_i;
      wire signed [ML_SAMPLE_PART_BITS-1:0] level_q = marked ? {ML_SAMPLE_PART_BITS{1'b0}} : code_q;
      wire [2*ACQ_TRIG_BITS-1:0] trig_pair = trig(
          phase_s1[point*PHASE_INDEX_BITS+:PHASE_INDEX_BITS]
      );
      wire signed [ACQ_TRIG_BITS-1:0] cosine = trig_pair[ACQ_TRIG_BITS-1:0];
      wire signed [ACQ_TRIG_BITS-1:0] sine = trig_pair[2*ACQ_TRIG_BITS-1:ACQ_TRIG_BITS];
      wire signed [WIPED_BITS-1:0] wiped_i = level_i * cosine + level_q * sine;
      wire signed [WIPED_BITS-1:0] wiped_q = level_q * cosine - level_i * sine;
      wire signed [ACQ_POINT_BITS-1:0] scaled_i = {wiped_i, {ACQ_WIPE_SHIFT{1'b0}}};
      wire signed [ACQ_POINT_BITS-1:0] scaled_q = {wiped_q, {ACQ_WIPE_SHIFT{1'b0}}};
      assign wipe_load_data[point*2*ACQ_POINT_BITS+:2*ACQ_POINT_BITS] = {scaled_q, scaled_i};
    end
  endgenerate

endmodule
