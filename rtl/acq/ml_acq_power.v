// Lag powers of one segment, aligned to the job exponent and accumulated in SRAM.
module ml_acq_power (
    clk,
    rst_n,
    power_start,
    power_data_valid,
    power_data,
    power_first,
    power_area,
    power_shift,
    power_pair_valid,
    power_pair_data,
    power_pair_lag,
    power_saturated,
    power_busy
);

  `include "ml_acq.vh"

  localparam integer SHIFT_BITS = 8;

  input wire clk;
  input wire rst_n;
  input wire power_start;
  input wire power_data_valid;
  input wire [ACQ_FFT_WORD_BITS-1:0] power_data;
  input wire power_first;
  input wire [ACQ_SUM_BIN_BITS-1:0] power_area;  // accumulation area, the bin of an aided job
  input wire [SHIFT_BITS-1:0] power_shift;
  output wire power_pair_valid;
  output wire [2*ACQ_POWER_BITS-1:0] power_pair_data;
  output wire [ACQ_LAG_BITS-1:0] power_pair_lag;
  output reg power_saturated;
  output wire power_busy;

  localparam integer PAIR_POINTS = 2;
  localparam integer HALF_BITS = ACQ_POINT_BITS / 2;
  localparam integer HIGH_BITS = 16;  // up to 2 x 128^2
  localparam integer CROSS_BITS = 17;  // up to 2 x 128 x 255, signed
  localparam integer LOW_BITS = 17;  // up to 2 x 255^2
  localparam integer PARTIAL_BITS = HIGH_BITS + CROSS_BITS + LOW_BITS;
  localparam integer SUM_BITS = ACQ_POWER_BITS + 3;
  localparam integer WIDE_BITS = 2 * ACQ_POWER_BITS;
  localparam integer PAIR_BITS = PAIR_POINTS * ACQ_POWER_BITS;
  localparam integer BANK_ADDR_BITS = ACQ_ACC_ADDR_BITS - 1;
  localparam integer BANK_DEPTH = 1 << BANK_ADDR_BITS;
  localparam integer AREAS = ACQ_AIDED_BINS_MAX;
  localparam [ACQ_POWER_BITS-1:0] POWER_MAX = {ACQ_POWER_BITS{1'b1}};
  localparam [SHIFT_BITS-1:0] SHIFT_LIMIT = ACQ_POWER_BITS[SHIFT_BITS-1:0];

  // PAIR SELECT
  // Every word is read twice on consecutive cycles, so the low pair is taken
  // from the first copy and the high pair from the second without a holding
  // register.
  reg high_pair_s1;
  wire valid_s1 = power_data_valid;
  wire [PAIR_BITS-1:0] pair_points = high_pair_s1 ? power_data[2*PAIR_BITS-1:PAIR_BITS] :
      power_data[PAIR_BITS-1:0];

  // SQUARE PARTIALS
  reg [PAIR_POINTS*PARTIAL_BITS-1:0] partial_next;
  integer point;
  reg signed [HALF_BITS-1:0] re_high;
  reg signed [HALF_BITS-1:0] im_high;
  reg signed [HALF_BITS:0] re_low;
  reg signed [HALF_BITS:0] im_low;
  reg signed [HIGH_BITS:0] high_square;
  reg signed [CROSS_BITS-1:0] cross_sum;
  reg signed [LOW_BITS:0] low_square;

  always @(*) begin
    for (point = 0; point < PAIR_POINTS; point = point + 1) begin
      re_high = pair_points[point*2*ACQ_POINT_BITS+HALF_BITS+:HALF_BITS];
      re_low = {1'b0, pair_points[point*2*ACQ_POINT_BITS+:HALF_BITS]};
      im_high = pair_points[point*2*ACQ_POINT_BITS+ACQ_POINT_BITS+HALF_BITS+:HALF_BITS];
      im_low = {1'b0, pair_points[point*2*ACQ_POINT_BITS+ACQ_POINT_BITS+:HALF_BITS]};
      high_square = re_high * re_high + im_high * im_high;
      cross_sum = re_high * re_low + im_high * im_low;
      low_square = re_low * re_low + im_low * im_low;
      partial_next[point*PARTIAL_BITS+:PARTIAL_BITS] = {
        high_square[HIGH_BITS-1:0], cross_sum, low_square[LOW_BITS-1:0]
      };
    end
  end

  reg                                 valid_s2;
  reg                                 high_pair_s2;
  reg  [PAIR_POINTS*PARTIAL_BITS-1:0] partial_s2;

  // POWER
  wire [               PAIR_BITS-1:0] power_next;

  genvar power_point;
  generate
    for (power_point = 0; power_point < PAIR_POINTS; power_point = power_point + 1) begin : g_power
      wire [PARTIAL_BITS-1:0] partial = partial_s2[power_point*PARTIAL_BITS+:PARTIAL_BITS];
      wire [HIGH_BITS-1:0] high = partial[PARTIAL_BITS-1-:HIGH_BITS];
      wire [CROSS_BITS-1:0] cross_term = partial[LOW_BITS+:CROSS_BITS];
      wire [LOW_BITS-1:0] low = partial[LOW_BITS-1:0];
      wire [SUM_BITS-1:0] total = {{(SUM_BITS - HIGH_BITS - 2 * HALF_BITS) {1'b0}}, high, {2 * HALF_BITS{1'b0}}} +
          {{(SUM_BITS - CROSS_BITS - HALF_BITS - 1) {cross_term[CROSS_BITS-1]}}, cross_term, {HALF_BITS + 1{1'b0}}} +
          {{(SUM_BITS - LOW_BITS) {1'b0}}, low};
      wire unused_total = &{1'b0, total[SUM_BITS-1:ACQ_POWER_BITS]};
      assign power_next[power_point*ACQ_POWER_BITS+:ACQ_POWER_BITS] = total[ACQ_POWER_BITS-1:0];
    end
  endgenerate

  wire                 unused_square = &{1'b0, high_square[HIGH_BITS], low_square[LOW_BITS]};

  reg                  valid_s3;
  reg                  high_pair_s3;
  reg  [PAIR_BITS-1:0] power_s3;

  // ALIGNMENT SHIFT
  function automatic [ACQ_POWER_BITS:0] align;
    input [ACQ_POWER_BITS-1:0] value;
    input [SHIFT_BITS-1:0] shift;
    reg [ WIDE_BITS-1:0] wide;
    reg [SHIFT_BITS-1:0] right;
    begin
      right = -shift;
      if (!shift[SHIFT_BITS-1]) begin
        wide = {{ACQ_POWER_BITS{1'b0}}, value} << shift[5:0];
        if (shift >= SHIFT_LIMIT) begin
          align = (value != 0) ? {1'b1, POWER_MAX} : {ACQ_POWER_BITS + 1{1'b0}};
        end else if (wide[WIDE_BITS-1:ACQ_POWER_BITS] != 0) begin
          align = {1'b1, POWER_MAX};
        end else begin
          align = {1'b0, wide[ACQ_POWER_BITS-1:0]};
        end
      end else if (right >= SHIFT_LIMIT) begin
        align = {ACQ_POWER_BITS + 1{1'b0}};
      end else begin
        align = {1'b0, value >> right[4:0]};
      end
    end
  endfunction

  wire [ACQ_POWER_BITS:0] aligned0 = align(power_s3[0+:ACQ_POWER_BITS], power_shift);
  wire [ACQ_POWER_BITS:0] aligned1 = align(power_s3[ACQ_POWER_BITS+:ACQ_POWER_BITS], power_shift);

  reg valid_s4;
  reg high_pair_s4;
  reg [PAIR_BITS-1:0] weight_s4;

  // ACCUMULATION
  reg [ACQ_ACC_ADDR_BITS-1:0] read_word;
  reg read_bank_d1;
  reg [ACQ_ACC_WORD_BITS-1:0] stored_s4;
  reg [ACQ_ACC_ADDR_BITS-1:0] write_word;
  reg valid_s5;
  reg high_pair_s5;
  reg [PAIR_BITS-1:0] sum_s5;
  reg [PAIR_BITS-1:0] low_pair_s5;

  wire acc_read = valid_s2 && !high_pair_s2 && !power_first;
  wire acc_write = valid_s5 && high_pair_s5;
  wire [ACQ_ACC_WORD_BITS*2*AREAS-1:0] bank_read_data;

  wire [PAIR_BITS-1:0] stored_pair = high_pair_s4 ? stored_s4[2*PAIR_BITS-1:PAIR_BITS] :
      stored_s4[PAIR_BITS-1:0];
  wire [ACQ_POWER_BITS:0] sum0 = power_first ? {1'b0, weight_s4[0+:ACQ_POWER_BITS]} :
      stored_pair[0+:ACQ_POWER_BITS] + weight_s4[0+:ACQ_POWER_BITS];
  wire [ACQ_POWER_BITS:0] sum1 = power_first ? {1'b0, weight_s4[ACQ_POWER_BITS+:ACQ_POWER_BITS]} :
      stored_pair[ACQ_POWER_BITS+:ACQ_POWER_BITS] + weight_s4[ACQ_POWER_BITS+:ACQ_POWER_BITS];

  // Word w of an area sits in bank w[1]. The write of word w comes four cycles
  // after its read, together with the read of word w+2, which is in the other
  // bank.
  genvar area;
  genvar bank;
  generate
    for (area = 0; area < AREAS; area = area + 1) begin : g_area
      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        wire read_here = acc_read && power_area == area && read_word[1] == bank;
        wire write_here = acc_write && power_area == area && write_word[1] == bank;
        wire [BANK_ADDR_BITS-1:0] address = write_here ?
            {write_word[ACQ_ACC_ADDR_BITS-1:2], write_word[0]} :
            {read_word[ACQ_ACC_ADDR_BITS-1:2], read_word[0]};
        ml_ram_sp #(
            .WIDTH(ACQ_ACC_WORD_BITS),
            .DEPTH(BANK_DEPTH)
        ) u_ram (
            .clk           (clk),
            .ram_enable    (read_here || write_here),
            .ram_write     (write_here),
            .ram_address   (address),
            .ram_write_data({sum_s5, low_pair_s5}),
            .ram_read_data (bank_read_data[(2*area+bank)*ACQ_ACC_WORD_BITS+:ACQ_ACC_WORD_BITS])
        );
      end
    end
  endgenerate

  // PIPELINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_pair_s1    <= 1'b0;
      valid_s2        <= 1'b0;
      high_pair_s2    <= 1'b0;
      partial_s2      <= {PAIR_POINTS * PARTIAL_BITS{1'b0}};
      valid_s3        <= 1'b0;
      high_pair_s3    <= 1'b0;
      power_s3        <= {PAIR_BITS{1'b0}};
      valid_s4        <= 1'b0;
      high_pair_s4    <= 1'b0;
      weight_s4       <= {PAIR_BITS{1'b0}};
      read_word       <= {ACQ_ACC_ADDR_BITS{1'b0}};
      read_bank_d1    <= 1'b0;
      stored_s4       <= {ACQ_ACC_WORD_BITS{1'b0}};
      write_word      <= {ACQ_ACC_ADDR_BITS{1'b0}};
      valid_s5        <= 1'b0;
      high_pair_s5    <= 1'b0;
      sum_s5          <= {PAIR_BITS{1'b0}};
      low_pair_s5     <= {PAIR_BITS{1'b0}};
      power_saturated <= 1'b0;
    end else begin
      if (power_start) begin
        high_pair_s1 <= 1'b0;
      end else if (power_data_valid) begin
        high_pair_s1 <= !high_pair_s1;
      end

      valid_s2     <= valid_s1;
      high_pair_s2 <= high_pair_s1;
      if (valid_s1) begin
        partial_s2 <= partial_next;
      end

      valid_s3     <= valid_s2;
      high_pair_s3 <= high_pair_s2;
      if (valid_s2) begin
        power_s3 <= power_next;
      end

      valid_s4     <= valid_s3;
      high_pair_s4 <= high_pair_s3;
      if (valid_s3) begin
        weight_s4 <= {aligned1[ACQ_POWER_BITS-1:0], aligned0[ACQ_POWER_BITS-1:0]};
      end

      read_bank_d1 <= read_word[1];
      if (power_start) begin
        read_word <= {ACQ_ACC_ADDR_BITS{1'b0}};
      end else if (valid_s2 && !high_pair_s2) begin
        read_word <= read_word + 1'b1;
      end
      if (valid_s3 && !high_pair_s3) begin
        stored_s4 <= bank_read_data[{power_area, read_bank_d1}*ACQ_ACC_WORD_BITS+:ACQ_ACC_WORD_BITS];
      end

      valid_s5     <= valid_s4;
      high_pair_s5 <= high_pair_s4;
      if (valid_s4) begin
        sum_s5 <= {
          sum1[ACQ_POWER_BITS] ? POWER_MAX : sum1[ACQ_POWER_BITS-1:0],
          sum0[ACQ_POWER_BITS] ? POWER_MAX : sum0[ACQ_POWER_BITS-1:0]
        };
      end
      if (valid_s5 && !high_pair_s5) begin
        low_pair_s5 <= sum_s5;
      end
      if (power_start) begin
        write_word <= {ACQ_ACC_ADDR_BITS{1'b0}};
      end else if (acc_write) begin
        write_word <= write_word + 1'b1;
      end

      power_saturated <= (valid_s3 && (aligned0[ACQ_POWER_BITS] || aligned1[ACQ_POWER_BITS])) ||
          (valid_s4 && (sum0[ACQ_POWER_BITS] || sum1[ACQ_POWER_BITS]));
    end
  end

  assign power_pair_valid = valid_s5;
  assign power_pair_data  = sum_s5;
  assign power_pair_lag   = {write_word, high_pair_s5, 1'b0};
  assign power_busy       = valid_s1 || valid_s2 || valid_s3 || valid_s4 || valid_s5;

endmodule
