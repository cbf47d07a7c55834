// Frequency-domain sums of the aided searches, one bin of 4,096 points each, in SRAM.
module ml_acq_sum (
    clk,
    rst_n,
    sum_bin,
    sum_start,
    sum_mac,
    sum_scan,
    sum_load,
    sum_first,
    sum_read_request,
    sum_product_valid,
    sum_product_low,
    sum_product_high,
    sum_load_valid,
    sum_load_data,
    sum_scale,
    sum_saturated,
    sum_busy
);

  `include "ml_acq.vh"

  input wire clk;
  input wire rst_n;
  input wire [ACQ_SUM_BIN_BITS-1:0] sum_bin;
  input wire sum_start;
  input wire sum_mac;  // add products into the bin
  input wire sum_scan;  // find the highest magnitude bit of the bin
  input wire sum_load;  // read the bin scaled for the inverse transform
  input wire sum_first;  // the first segment overwrites the bin
  input wire sum_read_request;
  input wire sum_product_valid;
  input wire [ACQ_FFT_WORD_BITS-1:0] sum_product_low;  // aligned parts, low 16 bits each
  input wire [ACQ_SUM_ALIGN_HIGH_BITS-1:0] sum_product_high;
  output wire sum_load_valid;
  output wire [ACQ_FFT_WORD_BITS-1:0] sum_load_data;
  output wire [ACQ_SUM_SCALE_BITS-1:0] sum_scale;
  output wire sum_saturated;
  output wire sum_busy;

  localparam integer POINTS = 4;
  localparam integer PARTS = 2 * POINTS;
  localparam integer WORD_BITS = PARTS * ACQ_SUM_BITS;
  localparam integer MAGNITUDE_BITS = ACQ_SUM_BITS - 1;
  localparam integer ALIGN_EXTRA_BITS = ACQ_SUM_ALIGN_BITS - ACQ_POINT_BITS;
  localparam integer TOTAL_BITS = ACQ_SUM_ALIGN_BITS + 1;
  localparam integer WORDS = ACQ_FFT_POINTS / POINTS;
  localparam [ACQ_FFT_ADDR_BITS-1:0] LAST_WORD = WORDS[ACQ_FFT_ADDR_BITS-1:0] - 1'b1;
  localparam signed [TOTAL_BITS-1:0] SUM_MAX = (1 << (ACQ_SUM_BITS - 1)) - 1;
  localparam signed [TOTAL_BITS-1:0] SUM_MIN = -(1 << (ACQ_SUM_BITS - 1));


  // READ AND WRITE COUNTERS
  reg scan_active;
  reg [ACQ_FFT_ADDR_BITS-1:0] read_word;
  reg [ACQ_FFT_ADDR_BITS-1:0] write_word;
  reg read_valid_d1;
  reg stored_valid_s2;
  reg write_pending;
  reg [ACQ_SUM_ROW_BITS-1:0] read_row_d1;
  reg [WORD_BITS-1:0] stored_s2;

  wire scan_read = scan_active;
  wire mac_read = sum_mac && sum_read_request && !sum_first;
  wire sum_read = scan_read || mac_read;
  wire sum_write = write_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active     <= 1'b0;
      read_word       <= {ACQ_FFT_ADDR_BITS{1'b0}};
      write_word      <= {ACQ_FFT_ADDR_BITS{1'b0}};
      read_valid_d1   <= 1'b0;
      stored_valid_s2 <= 1'b0;
      write_pending   <= 1'b0;
    end else begin
      read_valid_d1   <= sum_read;
      stored_valid_s2 <= read_valid_d1;
      write_pending   <= sum_mac && sum_product_valid;
      if (sum_start) begin
        scan_active <= sum_scan || sum_load;
        read_word   <= {ACQ_FFT_ADDR_BITS{1'b0}};
        write_word  <= {ACQ_FFT_ADDR_BITS{1'b0}};
      end else begin
        if (scan_read || (sum_mac && sum_read_request)) begin
          read_word <= read_word + 1'b1;
          if (scan_read && read_word == LAST_WORD) begin
            scan_active <= 1'b0;
          end
        end
        if (sum_write) begin
          write_word <= write_word + 1'b1;
        end
      end
    end
  end

  // SUM MEMORY
  // Reads and writes of a product pass fall on alternate cycles, so one
  // single-port row serves both.
  wire [ACQ_SUM_ADDR_BITS-1:0] read_address = {sum_bin, read_word};
  wire [ACQ_SUM_ADDR_BITS-1:0] write_address = {sum_bin, write_word};
  wire [ACQ_SUM_ADDR_BITS-1:0] ram_address = sum_write ? write_address : read_address;
  wire [ACQ_SUM_ROW_BITS-1:0] ram_row = ram_address[ACQ_SUM_ADDR_BITS-1-:ACQ_SUM_ROW_BITS];
  wire [WORD_BITS-1:0] write_word_data;
  wire [ACQ_SUM_ROWS*POINTS*ACQ_SUM_LANE_BITS-1:0] row_read_data;
  wire [POINTS*ACQ_SUM_LANE_BITS-1:0] read_lanes =
      row_read_data[read_row_d1*POINTS*ACQ_SUM_LANE_BITS+:POINTS*ACQ_SUM_LANE_BITS];

  genvar row;
  genvar lane;
  generate
    for (row = 0; row < ACQ_SUM_ROWS; row = row + 1) begin : g_row
      for (lane = 0; lane < POINTS; lane = lane + 1) begin : g_lane
        ml_ram_sp #(
            .WIDTH(ACQ_SUM_LANE_BITS),
            .DEPTH(ACQ_SUM_ROW_DEPTH)
        ) u_ram (
            .clk           (clk),
            .ram_enable    ((sum_read || sum_write) && ram_row == row),
            .ram_write     (sum_write),
            .ram_address   (ram_address[ACQ_SUM_ROW_ADDR_BITS-1:0]),
            .ram_write_data({1'b0, write_word_data[lane*2*ACQ_SUM_BITS+:2*ACQ_SUM_BITS]}),
            .ram_read_data (row_read_data[(row*POINTS+lane)*ACQ_SUM_LANE_BITS+:ACQ_SUM_LANE_BITS])
        );
      end
    end
  endgenerate

  // READ REGISTER
  integer read_point;
  reg [WORD_BITS-1:0] read_parts;

  always @(*) begin
    for (read_point = 0; read_point < POINTS; read_point = read_point + 1) begin
      read_parts[read_point*2*ACQ_SUM_BITS+:2*ACQ_SUM_BITS] =
          read_lanes[read_point*ACQ_SUM_LANE_BITS+:2*ACQ_SUM_BITS];
    end
  end

  wire unused_lanes = &{
    1'b0,
    read_lanes[1*ACQ_SUM_LANE_BITS-1],
    read_lanes[2*ACQ_SUM_LANE_BITS-1],
    read_lanes[3*ACQ_SUM_LANE_BITS-1],
    read_lanes[4*ACQ_SUM_LANE_BITS-1]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_row_d1 <= {ACQ_SUM_ROW_BITS{1'b0}};
      stored_s2   <= {WORD_BITS{1'b0}};
    end else begin
      if (sum_read) begin
        read_row_d1 <= ram_row;
      end
      if (read_valid_d1) begin
        stored_s2 <= read_parts;
      end
    end
  end

  // PRODUCT SUM
  // Both operands are registers, the aligned product in the load register and
  // the stored sum in the read register.
  reg [PARTS-1:0] part_clamped;
  integer part;
  reg signed [TOTAL_BITS-1:0] total;
  reg [ACQ_SUM_ALIGN_BITS-1:0] aligned;
  reg [ACQ_SUM_BITS-1:0] previous;
  reg [WORD_BITS-1:0] sum_parts;

  always @(*) begin
    for (part = 0; part < PARTS; part = part + 1) begin
      aligned = {
        sum_product_high[part*ALIGN_EXTRA_BITS+:ALIGN_EXTRA_BITS],
        sum_product_low[part*ACQ_POINT_BITS+:ACQ_POINT_BITS]
      };
      previous = sum_first ? {ACQ_SUM_BITS{1'b0}} : stored_s2[part*ACQ_SUM_BITS+:ACQ_SUM_BITS];
      total = $signed({{(TOTAL_BITS - ACQ_SUM_BITS) {previous[ACQ_SUM_BITS-1]}}, previous}) +
          $signed({aligned[ACQ_SUM_ALIGN_BITS-1], aligned});
      part_clamped[part] = total > SUM_MAX || total < SUM_MIN;
      if (total > SUM_MAX) begin
        total = SUM_MAX;
      end else if (total < SUM_MIN) begin
        total = SUM_MIN;
      end
      sum_parts[part*ACQ_SUM_BITS+:ACQ_SUM_BITS] = total[ACQ_SUM_BITS-1:0];
    end
  end

  assign write_word_data = sum_parts;
  assign sum_saturated   = sum_write && |part_clamped;

  // SCAN
  reg [MAGNITUDE_BITS-1:0] scan_or;
  reg [MAGNITUDE_BITS-1:0] word_or;
  integer scan_part;

  always @(*) begin
    word_or = {MAGNITUDE_BITS{1'b0}};
    for (scan_part = 0; scan_part < PARTS; scan_part = scan_part + 1) begin
      word_or = word_or | (stored_s2[scan_part*ACQ_SUM_BITS+:MAGNITUDE_BITS] ^
          {MAGNITUDE_BITS{stored_s2[scan_part*ACQ_SUM_BITS+MAGNITUDE_BITS]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_or <= {MAGNITUDE_BITS{1'b0}};
    end else if (sum_start && sum_scan) begin
      scan_or <= {MAGNITUDE_BITS{1'b0}};
    end else if (sum_scan && stored_valid_s2) begin
      scan_or <= scan_or | word_or;
    end
  end

  // Highest set bit less ACQ_SUM_TOP, or 0.
  reg [ACQ_SUM_SCALE_BITS-1:0] scale;
  integer bit_index;

  always @(*) begin
    scale = {ACQ_SUM_SCALE_BITS{1'b0}};
    for (bit_index = ACQ_SUM_TOP + 1; bit_index < MAGNITUDE_BITS; bit_index = bit_index + 1) begin
      if (scan_or[bit_index]) begin
        scale = bit_index[ACQ_SUM_SCALE_BITS-1:0] - ACQ_SUM_TOP[ACQ_SUM_SCALE_BITS-1:0];
      end
    end
  end

  assign sum_scale = scale;

  // INVERSE LOAD
  genvar load_part;
  generate
    for (load_part = 0; load_part < PARTS; load_part = load_part + 1) begin : g_load
      wire signed [ACQ_SUM_BITS-1:0] value = stored_s2[load_part*ACQ_SUM_BITS+:ACQ_SUM_BITS];
      wire signed [ACQ_SUM_BITS-1:0] scaled = value >>> scale;
      wire unused_scaled = &{1'b0, scaled[ACQ_SUM_BITS-1:ACQ_POINT_BITS]};
      assign sum_load_data[load_part*ACQ_POINT_BITS+:ACQ_POINT_BITS] = scaled[ACQ_POINT_BITS-1:0];
    end
  endgenerate

  assign sum_load_valid = sum_load && stored_valid_s2;
  assign sum_busy = scan_active || read_valid_d1 || stored_valid_s2 || write_pending;

endmodule
