// Memory-based 4,096-point transform of the acquisition unit.
module ml_fft (
    clk,
    rst_n,
    fft_start,
    fft_inverse,
    fft_busy,
    fft_done,
    fft_exponent,
    fft_load_valid,
    fft_load_address,
    fft_load_data,
    fft_read_valid,
    fft_read_address,
    fft_read_data
);

  `include "ml_fft.vh"

  input wire clk;
  input wire rst_n;

  // CONTROL
  input wire fft_start;
  input wire fft_inverse;
  output wire fft_busy;
  output wire fft_done;
  output wire [FFT_EXPONENT_BITS-1:0] fft_exponent;

  // LOAD
  input wire fft_load_valid;
  input wire [FFT_ADDRESS_BITS-1:0] fft_load_address;
  input wire [FFT_WORD_BITS-1:0] fft_load_data;

  // READ
  input wire fft_read_valid;
  input wire [FFT_ADDRESS_BITS-1:0] fft_read_address;
  output wire [FFT_WORD_BITS-1:0] fft_read_data;

  localparam integer LANES = FFT_WORD_POINTS;
  localparam integer POINT = FFT_POINT_BITS;
  localparam integer SAMPLE = FFT_SAMPLE_BITS;
  localparam integer ADDRESS = FFT_ADDRESS_BITS;
  localparam integer COUNT_BITS = 11;
  localparam integer PIPELINE = 9;  // address stage to the last stage before the write
  localparam [COUNT_BITS-1:0] LAST_READ = FFT_BUTTERFLIES[COUNT_BITS-1:0] - 1'b1;
  localparam [COUNT_BITS-1:0] LAST_COUNT = FFT_PASS_CYCLES[COUNT_BITS-1:0] - 1'b1;
  localparam [FFT_PASS_BITS-1:0] LAST_PASS = FFT_PASSES[FFT_PASS_BITS-1:0] - 1'b1;

  // SEQUENCER
  reg fft_running;
  reg fft_inverse_run;
  reg fft_input_buffer;  // buffer that loads write, the other holds the result
  reg [FFT_PASS_BITS-1:0] fft_pass;
  reg [COUNT_BITS-1:0] fft_count;
  reg fft_done_reg;

  wire fft_start_accept = fft_start && !fft_running;
  wire fft_reading = fft_running && fft_count <= LAST_READ;
  wire fft_pass_first = fft_running && fft_count == {COUNT_BITS{1'b0}};
  wire fft_pass_last = fft_running && fft_count == LAST_COUNT;
  wire fft_finish = fft_pass_last && fft_pass == LAST_PASS;
  wire fft_read_buffer = fft_input_buffer ^ fft_pass[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_running      <= 1'b0;
      fft_inverse_run  <= 1'b0;
      fft_input_buffer <= 1'b0;
      fft_pass         <= {FFT_PASS_BITS{1'b0}};
      fft_count        <= {COUNT_BITS{1'b0}};
      fft_done_reg     <= 1'b0;
    end else begin
      fft_done_reg <= fft_running && fft_pass == LAST_PASS && fft_count == LAST_COUNT - 1'b1;
      if (fft_start_accept) begin
        fft_running     <= 1'b1;
        fft_inverse_run <= fft_inverse;
        fft_pass        <= {FFT_PASS_BITS{1'b0}};
        fft_count       <= {COUNT_BITS{1'b0}};
      end else if (fft_pass_last) begin
        fft_pass  <= fft_pass + 1'b1;
        fft_count <= {COUNT_BITS{1'b0}};
        if (fft_finish) begin
          fft_running      <= 1'b0;
          fft_input_buffer <= !fft_input_buffer;
        end
      end else if (fft_running) begin
        fft_count <= fft_count + 1'b1;
      end
    end
  end

  assign fft_busy = fft_running;
  assign fft_done = fft_done_reg;

  // STAGE VALIDS
  reg [ PIPELINE:1] fft_valid;
  reg [ADDRESS-1:0] fft_write_butterfly;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_valid <= {PIPELINE{1'b0}};
      fft_write_butterfly <= {ADDRESS{1'b0}};
    end else begin
      fft_valid <= {fft_valid[PIPELINE-1:1], fft_reading};
      if (fft_pass_first) begin
        fft_write_butterfly <= {ADDRESS{1'b0}};
      end else if (fft_valid[PIPELINE]) begin
        fft_write_butterfly <= fft_write_butterfly + 1'b1;
      end
    end
  end

  wire fft_valid_s2 = fft_valid[2];
  wire fft_valid_s3 = fft_valid[3];
  wire fft_valid_s9 = fft_valid[9];

  // PORT ROTATION
  // Word a holds points or bins 4a+j, and both sit in bank (digit sum of a + j)
  // modulo 4. Bins are stored digit-reversed, so bin 4a+j is at bank address
  // {j, reversed low four digits of a}.
  wire [1:0] fft_load_rotation = fft_load_address[1:0] + fft_load_address[3:2] +
      fft_load_address[5:4] + fft_load_address[7:6] + fft_load_address[9:8];
  wire [1:0] fft_port_rotation = fft_read_address[1:0] + fft_read_address[3:2] +
      fft_read_address[5:4] + fft_read_address[7:6] + fft_read_address[9:8];
  wire [LANES*ADDRESS-1:0] fft_port_address;
  wire [LANES*POINT-1:0] fft_load_banks;

  genvar bank;
  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_port
      wire [1:0] read_lane = bank[1:0] - fft_port_rotation;
      wire [1:0] load_lane = bank[1:0] - fft_load_rotation;

      assign fft_port_address[bank*ADDRESS+:ADDRESS] = {
        read_lane,
        fft_read_address[1:0],
        fft_read_address[3:2],
        fft_read_address[5:4],
        fft_read_address[7:6]
      };
      assign fft_load_banks[bank*POINT+:POINT] = fft_load_data[load_lane*POINT+:POINT];
    end
  endgenerate

  wire unused_read_digit = &{1'b0, fft_read_address[9:8]};

  // READ ADDRESS STAGE
  wire [LANES*ADDRESS-1:0] fft_engine_read_address;
  wire [1:0] fft_engine_read_rotation;

  ml_fft_address u_read_address (
      .address_butterfly(fft_count[ADDRESS-1:0]),
      .address_pass     (fft_pass),
      .address_bank     (fft_engine_read_address),
      .address_rotation (fft_engine_read_rotation)
  );

  wire fft_port_read = fft_read_valid && !fft_running;
  wire fft_port_load = fft_load_valid && !fft_running;

  reg fft_read_valid_s1;
  reg fft_read_buffer_s1;
  reg [LANES*ADDRESS-1:0] fft_read_address_s1;
  reg [1:0] fft_rotation_s1;
  reg [1:0] fft_rotation_s2;
  reg [1:0] fft_rotation_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_read_valid_s1 <= 1'b0;
    end else begin
      fft_read_valid_s1 <= fft_reading || fft_port_read;
    end
  end

  always @(posedge clk) begin
    if (fft_running) begin
      fft_read_buffer_s1  <= fft_read_buffer;
      fft_read_address_s1 <= fft_engine_read_address;
      fft_rotation_s1     <= fft_engine_read_rotation;
    end else begin
      fft_read_buffer_s1  <= !fft_input_buffer;
      fft_read_address_s1 <= fft_port_address;
      fft_rotation_s1     <= fft_port_rotation;
    end
    fft_rotation_s2 <= fft_rotation_s1;
    fft_rotation_s3 <= fft_rotation_s2;
  end

  // MEMORY
  reg fft_write_valid_s10;
  reg fft_write_buffer_s10;
  reg [LANES*ADDRESS-1:0] fft_write_address_s10;
  reg [LANES*POINT-1:0] fft_write_data_s10;
  wire [LANES*POINT-1:0] fft_bank_data_s3;

  ml_fft_memory u_memory (
      .clk                 (clk),
      .rst_n               (rst_n),
      .memory_read_valid   (fft_read_valid_s1),
      .memory_read_buffer  (fft_read_buffer_s1),
      .memory_read_address (fft_read_address_s1),
      .memory_write_valid  (fft_write_valid_s10),
      .memory_write_buffer (fft_write_buffer_s10),
      .memory_write_address(fft_write_address_s10),
      .memory_write_data   (fft_write_data_s10),
      .memory_read_data    (fft_bank_data_s3)
  );

  // SHIFT RULE
  // Flags of 2^12, 2^13 and 2^14 collect over everything written, loads
  // included, and the next pass takes its shift from them. A load in the
  // fft_start cycle is still in the write stage at the first pass cycle, so
  // the write stage is looked at directly there.
  reg [2:0] fft_peak;
  reg [FFT_SHIFT_BITS-1:0] fft_shift;
  reg [FFT_EXPONENT_BITS-1:0] fft_exponent_reg;

  function [2:0] peak_flags;
    input [LANES*POINT-1:0] word;
    integer component;
    integer level;
    reg signed [SAMPLE-1:0] value;
    reg signed [SAMPLE-1:0] limit;
    begin
      peak_flags = 3'b000;
      for (component = 0; component < 2 * LANES; component = component + 1) begin
        value = word[component*SAMPLE+:SAMPLE];
        for (level = 0; level < 3; level = level + 1) begin
          limit = 16'sd1 <<< (FFT_PEAK_LOW_BITS + level);
          if (value >= limit || value <= -limit) begin
            peak_flags[level] = 1'b1;
          end
        end
      end
    end
  endfunction

  wire [2:0] fft_peak_now = fft_write_valid_s10 ? peak_flags(fft_write_data_s10) : 3'b000;
  wire [2:0] fft_peak_seen = fft_peak | fft_peak_now;
  wire [FFT_SHIFT_BITS-1:0] fft_shift_next =
      fft_peak_seen[2] ? 2'd3 : fft_peak_seen[1] ? 2'd2 : fft_peak_seen[0] ? 2'd1 : 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_peak         <= 3'b000;
      fft_shift        <= {FFT_SHIFT_BITS{1'b0}};
      fft_exponent_reg <= {FFT_EXPONENT_BITS{1'b0}};
    end else begin
      if (fft_finish) begin
        fft_peak  <= 3'b000;
        fft_shift <= {FFT_SHIFT_BITS{1'b0}};
      end else if (fft_pass_first) begin
        fft_peak  <= 3'b000;
        fft_shift <= fft_shift_next;
      end else begin
        fft_peak <= fft_peak_seen;
      end

      if (fft_start_accept) begin
        fft_exponent_reg <= {FFT_EXPONENT_BITS{1'b0}};
      end else if (fft_pass_first) begin
        fft_exponent_reg <= fft_exponent_reg + {{FFT_EXPONENT_BITS - FFT_SHIFT_BITS{1'b0}}, fft_shift_next};
      end
    end
  end

  assign fft_exponent = fft_exponent_reg;

  // LANE STAGE
  // The rounding constant of the block shift goes on lane 0 only, because
  // every butterfly output carries a0 with a plus sign. Port reads pass this
  // stage with no constant.
  wire [SAMPLE:0] fft_rounding = fft_valid_s3 && fft_shift != 2'd0 ?
      {{SAMPLE{1'b0}}, 1'b1} << (fft_shift - 1'b1) : {(SAMPLE + 1) {1'b0}};
  wire [POINT-1:0] fft_lane0_s3 = fft_bank_data_s3[fft_rotation_s3*POINT+:POINT];

  reg [SAMPLE:0] fft_first_i_s4;
  reg [SAMPLE:0] fft_first_q_s4;
  wire [(LANES-1)*POINT-1:0] fft_other_s4;

  always @(posedge clk) begin
    fft_first_i_s4 <= {fft_lane0_s3[SAMPLE-1], fft_lane0_s3[0+:SAMPLE]} + fft_rounding;
    fft_first_q_s4 <= {fft_lane0_s3[POINT-1], fft_lane0_s3[SAMPLE+:SAMPLE]} + fft_rounding;
  end

  genvar lane;
  generate
    for (lane = 1; lane < LANES; lane = lane + 1) begin : g_lane
      wire [1:0] source = fft_rotation_s3 + lane[1:0];
      reg [POINT-1:0] point_s4;

      always @(posedge clk) begin
        point_s4 <= fft_bank_data_s3[source*POINT+:POINT];
      end

      assign fft_other_s4[(lane-1)*POINT+:POINT] = point_s4;
    end
  endgenerate

  assign fft_read_data = {fft_other_s4, fft_first_q_s4[SAMPLE-1:0], fft_first_i_s4[SAMPLE-1:0]};

  wire unused_first = &{1'b0, fft_first_i_s4[SAMPLE], fft_first_q_s4[SAMPLE]};

  // BUTTERFLY
  wire [LANES*POINT-1:0] fft_butterfly_s6;

  ml_fft_butterfly u_butterfly (
      .clk                 (clk),
      .butterfly_first_i_s4(fft_first_i_s4),
      .butterfly_first_q_s4(fft_first_q_s4),
      .butterfly_other_s4  (fft_other_s4),
      .butterfly_inverse   (fft_inverse_run),
      .butterfly_shift     (fft_shift),
      .butterfly_result_s6 (fft_butterfly_s6)
  );

  // TWIDDLES
  wire [(LANES-1)*POINT-1:0] fft_twiddle_s6;

  ml_fft_twiddle u_twiddle (
      .clk             (clk),
      .rst_n           (rst_n),
      .twiddle_clear   (fft_pass_first),
      .twiddle_step_s2 (fft_valid_s2),
      .twiddle_pass    (fft_pass),
      .twiddle_inverse (fft_inverse_run),
      .twiddle_value_s6(fft_twiddle_s6)
  );

  // PRODUCTS
  // Lane 0 always has the twiddle 1 and only waits for the other lanes.
  reg [POINT-1:0] fft_lane0_s7;
  reg [POINT-1:0] fft_lane0_s8;
  reg [POINT-1:0] fft_lane0_s9;

  always @(posedge clk) begin
    fft_lane0_s7 <= fft_butterfly_s6[0+:POINT];
    fft_lane0_s8 <= fft_lane0_s7;
    fft_lane0_s9 <= fft_lane0_s8;
  end

  wire [LANES*POINT-1:0] fft_result_s9;

  assign fft_result_s9[0+:POINT] = fft_lane0_s9;

  generate
    for (lane = 1; lane < LANES; lane = lane + 1) begin : g_multiply
      ml_fft_multiply u_multiply (
          .clk                (clk),
          .multiply_point_s6  (fft_butterfly_s6[lane*POINT+:POINT]),
          .multiply_twiddle_s6(fft_twiddle_s6[(lane-1)*POINT+:POINT]),
          .multiply_result_s9 (fft_result_s9[lane*POINT+:POINT])
      );
    end
  endgenerate

  // WRITE STAGE
  wire [LANES*ADDRESS-1:0] fft_engine_write_address;
  wire [1:0] fft_engine_write_rotation;

  ml_fft_address u_write_address (
      .address_butterfly(fft_write_butterfly),
      .address_pass     (fft_pass),
      .address_bank     (fft_engine_write_address),
      .address_rotation (fft_engine_write_rotation)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_write_valid_s10 <= 1'b0;
    end else begin
      fft_write_valid_s10 <= fft_valid_s9 || fft_port_load;
    end
  end

  wire [LANES*POINT-1:0] fft_result_banks;

  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_write
      wire [1:0] source = bank[1:0] - fft_engine_write_rotation;

      assign fft_result_banks[bank*POINT+:POINT] = fft_result_s9[source*POINT+:POINT];
    end
  endgenerate

  always @(posedge clk) begin
    if (fft_running) begin
      fft_write_buffer_s10  <= !fft_read_buffer;
      fft_write_address_s10 <= fft_engine_write_address;
      fft_write_data_s10    <= fft_result_banks;
    end else begin
      fft_write_buffer_s10  <= fft_input_buffer;
      fft_write_address_s10 <= {LANES{fft_load_address}};
      fft_write_data_s10    <= fft_load_banks;
    end
  end

endmodule
