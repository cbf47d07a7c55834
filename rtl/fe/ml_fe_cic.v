// CIC decimation by ten of one band's tracking samples for acquisition.
module ml_fe_cic (
    clk,
    rst_n,
    track_valid,
    track_sample,
    acq_valid,
    acq_sample,
    acq_index
);

  `include "ml_sizes.vh"
  `include "ml_fe.vh"

  input wire clk;
  input wire rst_n;
  input wire track_valid;
  input wire [ML_SAMPLE_BITS-1:0] track_sample;
  output reg acq_valid;
  output reg [ML_SAMPLE_BITS-1:0] acq_sample;
  output reg [ML_INDEX_BITS-1:0] acq_index;

  localparam [ML_SAMPLE_PART_BITS-1:0] MARK_I = ML_SAMPLE_MARK_I[ML_SAMPLE_PART_BITS-1:0];
  localparam [ML_SAMPLE_PART_BITS-1:0] MARK_Q_GAP = ML_SAMPLE_MARK_Q_GAP[ML_SAMPLE_PART_BITS-1:0];
  localparam [ML_SAMPLE_PART_BITS-1:0] MARK_Q_BLANK =
      ML_SAMPLE_MARK_Q_BLANK[ML_SAMPLE_PART_BITS-1:0];
  localparam [FE_CIC_COUNT_BITS-1:0] COUNT_LAST = FE_CIC_RATIO[FE_CIC_COUNT_BITS-1:0] - 1'b1;
  localparam signed [FE_CIC_SCALED_BITS-1:0] LEVEL_MAX = ML_TRACK_LEVEL_MAX[FE_CIC_SCALED_BITS-1:0];
  localparam signed [FE_CIC_SCALED_BITS-1:0] LEVEL_MIN = -LEVEL_MAX;
  localparam signed [FE_CIC_SUM_BITS+2:0] ROUND = FE_CIC_ROUND[FE_CIC_SUM_BITS+2:0];

  // INTEGRATE AND DUMP
  // Marked samples enter as level 0
  wire [ML_SAMPLE_PART_BITS-1:0] code_i;
  wire [ML_SAMPLE_PART_BITS-1:0] code_q;
  wire marked;
  wire is_gap;
  wire is_blank;
  wire first;
  wire signed [FE_CIC_SUM_BITS-1:0] level_i;
  wire signed [FE_CIC_SUM_BITS-1:0] level_q;
  reg [FE_CIC_COUNT_BITS-1:0] cic_count;
  reg signed [FE_CIC_SUM_BITS-1:0] cic_sum_i;
  reg signed [FE_CIC_SUM_BITS-1:0] cic_sum_q;
  reg cic_gap;
  reg cic_all_blank;
  reg cic_last_s1;

  assign {code_i, code_q} = track_sample;
  assign marked = code_i == MARK_I;
  assign is_gap = marked && code_q == MARK_Q_GAP;
  assign is_blank = marked && code_q == MARK_Q_BLANK;
  assign first = cic_count == {FE_CIC_COUNT_BITS{1'b0}};
  assign level_i = marked ? {FE_CIC_SUM_BITS{1'b0}}
      : {{(FE_CIC_SUM_BITS - ML_SAMPLE_PART_BITS) {code_i[ML_SAMPLE_PART_BITS-1]}}, code_i};
  assign level_q = marked ? {FE_CIC_SUM_BITS{1'b0}}
      : {{(FE_CIC_SUM_BITS - ML_SAMPLE_PART_BITS) {code_q[ML_SAMPLE_PART_BITS-1]}}, code_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cic_count   <= {FE_CIC_COUNT_BITS{1'b0}};
      cic_last_s1 <= 1'b0;
    end else begin
      cic_last_s1 <= track_valid && cic_count == COUNT_LAST;
      if (track_valid) begin
        cic_count <= cic_count == COUNT_LAST ? {FE_CIC_COUNT_BITS{1'b0}} : cic_count + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (track_valid) begin
      cic_sum_i <= (first ? {FE_CIC_SUM_BITS{1'b0}} : cic_sum_i) + level_i;
      cic_sum_q <= (first ? {FE_CIC_SUM_BITS{1'b0}} : cic_sum_q) + level_q;
      cic_gap <= (!first && cic_gap) || is_gap;
      cic_all_blank <= (first || cic_all_blank) && is_blank;
    end
  end

  // SCALE
  // (5 sigma + 8) >>> 4, at most 22 in magnitude
  wire signed [FE_CIC_SUM_BITS+2:0] wide_i;
  wire signed [FE_CIC_SUM_BITS+2:0] wide_q;
  wire signed [FE_CIC_SUM_BITS+2:0] scaled_i;
  wire signed [FE_CIC_SUM_BITS+2:0] scaled_q;
  wire [FE_CIC_SHIFT-1:0] scaled_unused;
  reg signed [FE_CIC_SCALED_BITS-1:0] cic_scaled_i_s2;
  reg signed [FE_CIC_SCALED_BITS-1:0] cic_scaled_q_s2;
  reg cic_gap_s2;
  reg cic_blank_s2;
  reg cic_last_s2;

  assign wide_i = {{3{cic_sum_i[FE_CIC_SUM_BITS-1]}}, cic_sum_i};
  assign wide_q = {{3{cic_sum_q[FE_CIC_SUM_BITS-1]}}, cic_sum_q};
  assign scaled_i = (wide_i <<< 2) + wide_i + ROUND;
  assign scaled_q = (wide_q <<< 2) + wide_q + ROUND;
  assign scaled_unused = scaled_i[FE_CIC_SHIFT-1:0] ^ scaled_q[FE_CIC_SHIFT-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cic_last_s2 <= 1'b0;
    end else begin
      cic_last_s2 <= cic_last_s1;
    end
  end

  always @(posedge clk) begin
    cic_scaled_i_s2 <= scaled_i[FE_CIC_SUM_BITS+2:FE_CIC_SHIFT];
    cic_scaled_q_s2 <= scaled_q[FE_CIC_SUM_BITS+2:FE_CIC_SHIFT];
    cic_gap_s2 <= cic_gap;
    cic_blank_s2 <= cic_all_blank;
  end

  // LIMIT AND MARK
  reg [ML_SAMPLE_PART_BITS-1:0] limited_i;
  reg [ML_SAMPLE_PART_BITS-1:0] limited_q;

  always @(*) begin
    if (cic_scaled_i_s2 > LEVEL_MAX) limited_i = LEVEL_MAX[ML_SAMPLE_PART_BITS-1:0];
    else if (cic_scaled_i_s2 < LEVEL_MIN) limited_i = LEVEL_MIN[ML_SAMPLE_PART_BITS-1:0];
    else limited_i = cic_scaled_i_s2[ML_SAMPLE_PART_BITS-1:0];
    if (cic_scaled_q_s2 > LEVEL_MAX) limited_q = LEVEL_MAX[ML_SAMPLE_PART_BITS-1:0];
    else if (cic_scaled_q_s2 < LEVEL_MIN) limited_q = LEVEL_MIN[ML_SAMPLE_PART_BITS-1:0];
    else limited_q = cic_scaled_q_s2[ML_SAMPLE_PART_BITS-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_valid <= 1'b0;
      acq_index <= {ML_INDEX_BITS{1'b0}};
    end else begin
      acq_valid <= cic_last_s2;
      if (acq_valid) begin
        acq_index <= acq_index + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cic_last_s2) begin
      if (cic_gap_s2) begin
        acq_sample <= {MARK_I, MARK_Q_GAP};
      end else if (cic_blank_s2) begin
        acq_sample <= {MARK_I, MARK_Q_BLANK};
      end else begin
        acq_sample <= {limited_i, limited_q};
      end
    end
  end

endmodule
