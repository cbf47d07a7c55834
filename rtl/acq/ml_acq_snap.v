// Snapshot capture from one band's acquisition or tracking stream and window reads.
module ml_acq_snap (
    clk,
    rst_n,
    snap_band,
    snap_track,
    snap_now,
    snap_tens,
    snap_keep_first,
    snap_start_index,
    snap_length,
    snap_arm,
    snap_abort,
    track_valid,
    track_sample,
    track_index,
    acq_valid,
    acq_sample,
    acq_index,
    snap_capturing,
    snap_done,
    snap_late,
    snap_first_index,
    snap_read_start,
    snap_read_sample,
    snap_quad_valid,
    snap_quad_data
);

  `include "ml_sizes.vh"
  `include "ml_acq.vh"

  input wire clk;
  input wire rst_n;
  input wire [ML_BAND_BITS-1:0] snap_band;
  input wire snap_track;  // capture the tracking stream instead of the acquisition stream
  input wire snap_now;
  input wire snap_tens;  // start named in tracking samples, ten to an acquisition sample
  input wire snap_keep_first;  // later millisecond, the reported index stays
  input wire [ACQ_START_BITS-1:0] snap_start_index;
  input wire [ACQ_SNAP_INDEX_BITS-1:0] snap_length;
  input wire snap_arm;
  input wire snap_abort;
  input wire [ML_BANDS-1:0] track_valid;
  input wire [ML_BANDS*ML_SAMPLE_BITS-1:0] track_sample;
  input wire [ML_BANDS*ML_INDEX_BITS-1:0] track_index;
  input wire [ML_BANDS-1:0] acq_valid;
  input wire [ML_BANDS*ML_SAMPLE_BITS-1:0] acq_sample;
  input wire [ML_BANDS*ML_INDEX_BITS-1:0] acq_index;
  output wire snap_capturing;
  output reg snap_done;
  output reg snap_late;
  output reg [ACQ_START_BITS-1:0] snap_first_index;
  input wire snap_read_start;
  input wire [ACQ_SNAP_INDEX_BITS-1:0] snap_read_sample;
  output wire snap_quad_valid;
  output wire [ACQ_SNAP_WORD_SAMPLES*ML_SAMPLE_BITS-1:0] snap_quad_data;

  localparam integer WORD_INDEX_BITS = ACQ_SNAP_INDEX_BITS - 2;
  localparam integer BANK_SELECT_BITS = 3;
  localparam integer QUAD_BITS = ACQ_SNAP_WORD_SAMPLES * ML_SAMPLE_BITS;
  localparam integer HALF_BITS = QUAD_BITS / 2;
  localparam integer WINDOW_WORDS = ACQ_FFT_POINTS / ACQ_SNAP_WORD_SAMPLES;
  localparam integer READ_COUNT_BITS = ACQ_FFT_ADDR_BITS + 1;
  localparam [23:0] LATE_SPAN = 24'h80_0000;

  localparam [1:0] CAP_IDLE = 2'd0;
  localparam [1:0] CAP_WAIT = 2'd1;
  localparam [1:0] CAP_RUN = 2'd2;

  // BAND INPUT STAGE
  reg                                in_valid_s1;
  reg  [         ML_SAMPLE_BITS-1:0] in_sample_s1;
  reg  [         ACQ_START_BITS-1:0] in_index_s1;

  wire [               ML_BANDS-1:0] valid_all = snap_track ? track_valid : acq_valid;
  wire [ML_BANDS*ML_SAMPLE_BITS-1:0] sample_all = snap_track ? track_sample : acq_sample;
  wire [ ML_BANDS*ML_INDEX_BITS-1:0] index_all = snap_track ? track_index : acq_index;
  wire [          ML_INDEX_BITS-1:0] band_index = index_all[snap_band*ML_INDEX_BITS+:ML_INDEX_BITS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1  <= 1'b0;
      in_sample_s1 <= {ML_SAMPLE_BITS{1'b0}};
      in_index_s1  <= {ACQ_START_BITS{1'b0}};
    end else begin
      in_valid_s1  <= (snap_band != 2'd3) && valid_all[snap_band];
      in_sample_s1 <= sample_all[snap_band*ML_SAMPLE_BITS+:ML_SAMPLE_BITS];
      in_index_s1  <= band_index[ACQ_START_BITS-1:0];
    end
  end

  wire unused_index = &{1'b0, band_index[ML_INDEX_BITS-1:ACQ_START_BITS]};

  // CAPTURE
  reg [1:0] cap_state;
  reg [ACQ_SNAP_INDEX_BITS-1:0] cap_count;
  reg [3*ML_SAMPLE_BITS-1:0] cap_staging;

  // An acquisition sample k begins at tracking sample 10 k, formed here as one
  // three-input sum so that it stays a single carry chain.
  wire [ACQ_START_BITS-1:0] index_eight = {in_index_s1[ACQ_START_BITS-4:0], 3'b000};
  wire [ACQ_START_BITS-1:0] index_two = {in_index_s1[ACQ_START_BITS-2:0], 1'b0};
  wire [ACQ_START_BITS-1:0] tens_distance = index_eight + index_two - snap_start_index;
  wire [ACQ_START_BITS-1:0] start_distance = snap_tens ? tens_distance : in_index_s1 - snap_start_index;
  wire [ACQ_START_BITS-1:0] start_window = snap_tens ? ACQ_CM_START_SPAN[ACQ_START_BITS-1:0] :
      {{(ACQ_START_BITS - 1) {1'b0}}, 1'b1};
  wire start_ahead = start_distance < start_window;
  wire start_match = snap_now || start_ahead;
  wire start_passed = !start_ahead && (start_distance < LATE_SPAN);
  wire cap_take = in_valid_s1 && ((cap_state == CAP_RUN) || (cap_state == CAP_WAIT && start_match));
  wire cap_last = cap_count == snap_length - 1'b1;
  wire [1:0] cap_lane = cap_count[1:0];
  wire cap_write = cap_take && (cap_lane == 2'd3 || cap_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_state        <= CAP_IDLE;
      cap_count        <= {ACQ_SNAP_INDEX_BITS{1'b0}};
      cap_staging      <= {3 * ML_SAMPLE_BITS{1'b0}};
      snap_first_index <= {ACQ_START_BITS{1'b0}};
      snap_done        <= 1'b0;
      snap_late        <= 1'b0;
    end else begin
      snap_done <= 1'b0;
      snap_late <= 1'b0;
      if (snap_abort) begin
        cap_state        <= CAP_IDLE;
        snap_first_index <= {ACQ_START_BITS{1'b0}};
      end else if (snap_arm) begin
        cap_state <= CAP_WAIT;
        cap_count <= {ACQ_SNAP_INDEX_BITS{1'b0}};
        if (!snap_keep_first) begin
          snap_first_index <= {ACQ_START_BITS{1'b0}};
        end
      end else if (cap_state == CAP_WAIT && in_valid_s1 && !start_match && start_passed) begin
        cap_state <= CAP_IDLE;
        snap_late <= 1'b1;
      end else if (cap_take) begin
        if (cap_state == CAP_WAIT && !snap_keep_first) begin
          snap_first_index <= in_index_s1;
        end
        case (cap_lane)
          2'd0: cap_staging[0*ML_SAMPLE_BITS+:ML_SAMPLE_BITS] <= in_sample_s1;
          2'd1: cap_staging[1*ML_SAMPLE_BITS+:ML_SAMPLE_BITS] <= in_sample_s1;
          2'd2: cap_staging[2*ML_SAMPLE_BITS+:ML_SAMPLE_BITS] <= in_sample_s1;
          default: ;
        endcase
        cap_count <= cap_count + 1'b1;
        if (cap_last) begin
          cap_state <= CAP_IDLE;
          snap_done <= 1'b1;
        end else begin
          cap_state <= CAP_RUN;
        end
      end
    end
  end

  assign snap_capturing = cap_state != CAP_IDLE;

  // The last word of a snapshot whose length is not a multiple of four is
  // written with stale lanes above the last sample, which no window reads.
  reg [QUAD_BITS-1:0] cap_word;

  always @(*) begin
    cap_word = {in_sample_s1, cap_staging};
    case (cap_lane)
      2'd0: cap_word[0*ML_SAMPLE_BITS+:ML_SAMPLE_BITS] = in_sample_s1;
      2'd1: cap_word[1*ML_SAMPLE_BITS+:ML_SAMPLE_BITS] = in_sample_s1;
      2'd2: cap_word[2*ML_SAMPLE_BITS+:ML_SAMPLE_BITS] = in_sample_s1;
      default: ;
    endcase
  end

  // WINDOW READS
  reg                            read_active;
  reg  [    READ_COUNT_BITS-1:0] read_left;
  reg  [    WORD_INDEX_BITS-1:0] read_word;
  reg                            read_offset;
  reg                            read_prime;
  reg                            read_valid_d1;
  reg                            read_prime_d1;
  reg  [   BANK_SELECT_BITS-1:0] read_bank_d1;
  reg                            word_valid_s2;
  reg                            word_prime_s2;
  reg  [          QUAD_BITS-1:0] word_s2;
  reg  [          HALF_BITS-1:0] half_s2;

  wire [ACQ_SNAP_INDEX_BITS-1:0] read_first = snap_read_sample;
  wire                           read_issue = read_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active   <= 1'b0;
      read_left     <= {READ_COUNT_BITS{1'b0}};
      read_word     <= {WORD_INDEX_BITS{1'b0}};
      read_offset   <= 1'b0;
      read_prime    <= 1'b0;
      read_valid_d1 <= 1'b0;
      read_prime_d1 <= 1'b0;
      read_bank_d1  <= {BANK_SELECT_BITS{1'b0}};
    end else begin
      read_valid_d1 <= read_issue;
      read_prime_d1 <= read_issue && read_prime;
      read_bank_d1  <= read_word[WORD_INDEX_BITS-1-:BANK_SELECT_BITS];
      if (snap_abort) begin
        read_active <= 1'b0;
      end else if (snap_read_start) begin
        read_active <= 1'b1;
        read_word <= read_first[ACQ_SNAP_INDEX_BITS-1:2];
        read_offset <= read_first[1];
        read_prime <= read_first[1];
        read_left   <= WINDOW_WORDS[READ_COUNT_BITS-1:0] + {{(READ_COUNT_BITS - 1) {1'b0}}, read_first[1]};
      end else if (read_issue) begin
        read_word  <= read_word + 1'b1;
        read_prime <= 1'b0;
        read_left  <= read_left - 1'b1;
        if (read_left == {{(READ_COUNT_BITS - 1) {1'b0}}, 1'b1}) begin
          read_active <= 1'b0;
        end
      end
    end
  end

  wire unused_read_first = &{1'b0, read_first[0]};

  // SNAPSHOT BANKS
  wire [WORD_INDEX_BITS-1:0] bank_word = read_active ? read_word : cap_count[ACQ_SNAP_INDEX_BITS-1:2];
  wire [BANK_SELECT_BITS-1:0] bank_select = bank_word[WORD_INDEX_BITS-1-:BANK_SELECT_BITS];
  wire bank_access = read_issue || cap_write;
  wire [ACQ_SNAP_WORD_BITS*ACQ_SNAP_BANKS-1:0] bank_read_data;

  genvar bank;
  generate
    for (bank = 0; bank < ACQ_SNAP_BANKS; bank = bank + 1) begin : g_bank
      ml_ram_sp #(
          .WIDTH(ACQ_SNAP_WORD_BITS),
          .DEPTH(ACQ_SNAP_BANK_DEPTH)
      ) u_ram (
          .clk           (clk),
          .ram_enable    (bank_access && bank_select == bank),
          .ram_write     (!read_active),
          .ram_address   (bank_word[ACQ_SNAP_BANK_ADDR_BITS-1:0]),
          .ram_write_data({{(ACQ_SNAP_WORD_BITS - QUAD_BITS) {1'b0}}, cap_word}),
          .ram_read_data (bank_read_data[bank*ACQ_SNAP_WORD_BITS+:ACQ_SNAP_WORD_BITS])
      );
    end
  endgenerate

  wire [ACQ_SNAP_WORD_BITS-1:0] bank_word_out =
      bank_read_data[read_bank_d1*ACQ_SNAP_WORD_BITS+:ACQ_SNAP_WORD_BITS];
  wire unused_bank_word = &{1'b0, bank_word_out[ACQ_SNAP_WORD_BITS-1:QUAD_BITS]};

  // ALIGNMENT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_s2 <= 1'b0;
      word_prime_s2 <= 1'b0;
      word_s2       <= {QUAD_BITS{1'b0}};
      half_s2       <= {HALF_BITS{1'b0}};
    end else begin
      word_valid_s2 <= read_valid_d1;
      word_prime_s2 <= read_prime_d1;
      if (read_valid_d1) begin
        word_s2 <= bank_word_out[QUAD_BITS-1:0];
      end
      if (word_valid_s2) begin
        half_s2 <= word_s2[QUAD_BITS-1:HALF_BITS];
      end
    end
  end

  assign snap_quad_valid = word_valid_s2 && !word_prime_s2;
  assign snap_quad_data  = read_offset ? {word_s2[HALF_BITS-1:0], half_s2} : word_s2;

endmodule
