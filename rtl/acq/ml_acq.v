// FFT acquisition unit: job intake, snapshot, per-bin search and result records.
module ml_acq (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         acq_reg_request,
    input  wire         ureg_write,
    input  wire [ 15:0] ureg_address,
    input  wire [ 31:0] ureg_write_data,
    output wire         acq_reg_done,
    output reg          acq_reg_error,
    output reg  [ 31:0] acq_reg_read_data,
    input  wire [863:0] profile_bus,
    input  wire [  2:0] track_valid,
    input  wire [ 23:0] track_sample,
    input  wire [ 95:0] track_index,
    input  wire [  2:0] acq_valid,
    input  wire [ 23:0] acq_sample,
    input  wire [ 95:0] acq_index,
    input  wire         loop_job_valid,
    output wire         loop_job_ready,
    input  wire [191:0] loop_job_data,
    output wire         acq_loop_valid,
    output wire [159:0] acq_loop_data,
    output wire         acq_record_valid,
    output wire [  1:0] acq_record_beat,
    output wire [127:0] acq_record_data,
    input  wire         acq_record_ready,
    output wire [  1:0] acq_irq_event
);

  `include "ml_sizes.vh"
  `include "ml_regs.vh"
  `include "ml_profile.vh"
  `include "ml_record.vh"
  `include "ml_fft.vh"
  `include "ml_acq.vh"

  localparam integer WORD_BITS = ML_AXIL_DATA_BITS;
  localparam integer PACKED_BITS = 179;  // defined job bits of the six words
  localparam integer COUNT_BITS = 32;
  localparam integer LOAD_COUNT_BITS = ACQ_FFT_ADDR_BITS + 1;
  localparam integer SEGMENT_BITS = ACQ_NONCOHERENT_BITS;
  localparam integer EXP_SUM_BITS = ACQ_EXPONENT_BITS + 1;
  localparam integer SHIFT_BITS = 8;
  localparam integer ENTRY_BITS = ACQ_POWER_BITS + ACQ_LAG_BITS + ACQ_BINS_BITS;
  localparam integer PIPE_BITS = FFT_READ_LATENCY + 1;
  localparam integer LENGTH_BITS = ACQ_SNAP_INDEX_BITS;
  localparam integer WINDOW_WORD_COUNT = ACQ_FFT_POINTS / 4;
  localparam integer LAG_WORD_COUNT = ACQ_LAGS / 4;
  localparam integer LENGTH_BASE_COUNT = ACQ_FFT_POINTS - ACQ_SEGMENT_SAMPLES;
  localparam [LOAD_COUNT_BITS-1:0] WINDOW_WORDS = WINDOW_WORD_COUNT[LOAD_COUNT_BITS-1:0];
  localparam [LOAD_COUNT_BITS-1:0] LAG_WORDS = LAG_WORD_COUNT[LOAD_COUNT_BITS-1:0];
  localparam [LENGTH_BITS-1:0] SEGMENT_STEP = ACQ_SEGMENT_SAMPLES[LENGTH_BITS-1:0];
  localparam [LENGTH_BITS-1:0] LENGTH_BASE = LENGTH_BASE_COUNT[LENGTH_BITS-1:0];

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_CHECK = 4'd1;
  localparam [3:0] ST_CAPTURE = 4'd2;
  localparam [3:0] ST_REPLICA = 4'd3;
  localparam [3:0] ST_CODE_FFT = 4'd4;
  localparam [3:0] ST_SCAN = 4'd5;
  localparam [3:0] ST_STORE = 4'd6;
  localparam [3:0] ST_LOAD = 4'd7;
  localparam [3:0] ST_FORWARD = 4'd8;
  localparam [3:0] ST_MULTIPLY = 4'd9;
  localparam [3:0] ST_INVERSE = 4'd10;
  localparam [3:0] ST_LAST_ACC = 4'd11;
  localparam [3:0] ST_FINISH = 4'd12;
  localparam [3:0] ST_RECORD = 4'd13;

  // JOB PACKING
  // Only the defined bits of a job are held, in the order of the words.
  function automatic [ML_ACQ_JOB_BITS-1:0] unpack_job;
    input [PACKED_BITS-1:0] job_bits;
    begin
      unpack_job = {
        1'b0,
        job_bits[148+:31],
        job_bits[116+:32],
        5'd0,
        job_bits[89+:27],
        5'd0,
        job_bits[62+:27],
        job_bits[30+:32],
        2'd0,
        job_bits[0+:30]
      };
    end
  endfunction

  // REGISTER REQUESTS
  reg                 req_valid_s1;
  reg                 req_write_s1;
  reg                 req_page_s1;
  reg [          7:0] req_offset_s1;
  reg [WORD_BITS-1:0] req_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_s1  <= 1'b0;
      req_write_s1  <= 1'b0;
      req_page_s1   <= 1'b0;
      req_offset_s1 <= 8'd0;
      req_data_s1   <= {WORD_BITS{1'b0}};
    end else begin
      req_valid_s1 <= acq_reg_request;
      if (acq_reg_request) begin
        req_write_s1  <= ureg_write;
        req_page_s1   <= ureg_address[15:8] == REG_ACQ_BASE[15:8];
        req_offset_s1 <= ureg_address[7:0];
        req_data_s1   <= ureg_write_data;
      end
    end
  end

  wire                       in_page = req_page_s1;
  wire [                7:0] offset = req_offset_s1;
  wire                       is_job = in_page && offset < ACQ_REG_POST && offset[1:0] == 2'b00;
  wire                       is_post = in_page && offset == ACQ_REG_POST;
  wire                       is_status = in_page && offset == ACQ_REG_STATUS;
  wire                       is_done = in_page && offset == ACQ_REG_DONE;
  wire                       is_rejects = in_page && offset == ACQ_REG_REJECTS;
  wire [                2:0] job_word = offset[4:2];
  wire                       is_cancel = in_page && offset == ACQ_REG_CANCEL;
  wire                       post_now = req_valid_s1 && req_write_s1 && is_post;
  wire                       cancel_now = req_valid_s1 && req_write_s1 && is_cancel;

  // STAGED JOB AND SLOT
  reg  [    PACKED_BITS-1:0] staged_job;
  reg  [    PACKED_BITS-1:0] slot_job;
  reg                        slot_full;
  reg                        slot_source;

  wire [ML_ACQ_JOB_BITS-1:0] staged_words = unpack_job(staged_job);
  reg  [ML_ACQ_JOB_BITS-1:0] staged_written;

  always @(*) begin
    staged_written = staged_words;
    staged_written[job_word*WORD_BITS+:WORD_BITS] = req_data_s1;
  end

  wire [PACKED_BITS-1:0] staged_packed = {
    staged_written[5*WORD_BITS+:31],
    staged_written[4*WORD_BITS+:32],
    staged_written[3*WORD_BITS+:27],
    staged_written[2*WORD_BITS+:27],
    staged_written[1*WORD_BITS+:32],
    staged_written[0*WORD_BITS+:30]
  };
  wire [PACKED_BITS-1:0] loop_packed = {
    loop_job_data[5*WORD_BITS+:31],
    loop_job_data[4*WORD_BITS+:32],
    loop_job_data[3*WORD_BITS+:27],
    loop_job_data[2*WORD_BITS+:27],
    loop_job_data[1*WORD_BITS+:32],
    loop_job_data[0*WORD_BITS+:30]
  };

  // Reserved job bits are dropped at intake.
  wire unused_reserved = &{
    1'b0,
    staged_written[6*WORD_BITS-1],
    staged_written[4*WORD_BITS-1-:5],
    staged_written[3*WORD_BITS-1-:5],
    staged_written[WORD_BITS-1-:2],
    loop_job_data[6*WORD_BITS-1],
    loop_job_data[4*WORD_BITS-1-:5],
    loop_job_data[3*WORD_BITS-1-:5],
    loop_job_data[WORD_BITS-1-:2]
  };

  wire slot_release;
  wire post_taken = post_now && !slot_full;
  wire loop_taken = loop_job_valid && loop_job_ready;

  assign loop_job_ready = !slot_full && !post_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_job  <= {PACKED_BITS{1'b0}};
      slot_job    <= {PACKED_BITS{1'b0}};
      slot_full   <= 1'b0;
      slot_source <= 1'b0;
    end else begin
      if (req_valid_s1 && req_write_s1 && is_job) begin
        staged_job <= staged_packed;
      end
      if (post_taken) begin
        slot_job    <= staged_job;
        slot_full   <= 1'b1;
        slot_source <= 1'b0;
      end else if (loop_taken) begin
        slot_job    <= loop_packed;
        slot_full   <= 1'b1;
        slot_source <= 1'b1;
      end else if (slot_release) begin
        slot_full <= 1'b0;
      end
    end
  end

  // JOB FIELDS
  wire [ML_ACQ_JOB_BITS-1:0] job = unpack_job(slot_job);
  wire [WORD_BITS-1:0] job0 = job[0*WORD_BITS+:WORD_BITS];
  wire [WORD_BITS-1:0] job1 = job[1*WORD_BITS+:WORD_BITS];
  wire [WORD_BITS-1:0] job2 = job[2*WORD_BITS+:WORD_BITS];
  wire [WORD_BITS-1:0] job3 = job[3*WORD_BITS+:WORD_BITS];
  wire [WORD_BITS-1:0] job4 = job[4*WORD_BITS+:WORD_BITS];
  wire [WORD_BITS-1:0] job5 = job[5*WORD_BITS+:WORD_BITS];

  wire [ML_BAND_BITS-1:0] job_band = job0[ACQ_BAND_LSB+:ML_BAND_BITS];
  wire [ACQ_MODE_BITS-1:0] job_mode = job0[ACQ_MODE_LSB+:ACQ_MODE_BITS];
  wire [ML_PROFILE_BITS-1:0] job_profile = job0[ACQ_PROFILE_LSB+:ML_PROFILE_BITS];
  wire job_arm = job0[ACQ_ARM_BIT];
  wire job_now = job0[ACQ_NOW_BIT];
  wire [ACQ_TAG_JOB_BITS-1:0] job_tag = job0[ACQ_TAG_JOB_LSB+:ACQ_TAG_JOB_BITS];
  wire [ML_CHANNEL_BITS-1:0] job_channel = job0[ACQ_TAG_CHANNEL_LSB+:ML_CHANNEL_BITS];
  wire [ML_GENERATION_BITS-1:0] job_generation = job0[ACQ_TAG_GENERATION_LSB+:ML_GENERATION_BITS];
  wire [ACQ_NONCOHERENT_BITS-1:0] job_noncoherent = job0[ACQ_NONCOHERENT_LSB+:ACQ_NONCOHERENT_BITS];
  wire [ACQ_COHERENT_BITS-1:0] job_coherent = job1[ACQ_COHERENT_LSB+:ACQ_COHERENT_BITS];
  wire [ML_LFSR_BITS-1:0] job_init0 = job1[ACQ_INIT_LSB+:ML_LFSR_BITS];
  wire [ML_LFSR_BITS-1:0] job_init1 = job2[ACQ_INIT_LSB+:ML_LFSR_BITS];
  wire [ACQ_INIT2_BITS-1:0] job_init2 = job3[ACQ_INIT_LSB+:ACQ_INIT2_BITS];
  wire [ACQ_PHASE_BITS-1:0] job_phase = job3[ACQ_PHASE_LSB+:ACQ_PHASE_BITS];
  wire [ACQ_FIRST_BIN_BITS-1:0] job_first_bin = job4[ACQ_FIRST_BIN_LSB+:ACQ_FIRST_BIN_BITS];
  wire [ACQ_SPACING_BITS-1:0] job_spacing = job4[ACQ_SPACING_LSB+:ACQ_SPACING_BITS];
  wire [ACQ_START_BITS-1:0] job_start = job5[ACQ_START_LSB+:ACQ_START_BITS];
  wire [ACQ_BINS_BITS-1:0] job_bins = job5[ACQ_BINS_LSB+:ACQ_BINS_BITS];

  wire unused_job = &{
    1'b0,
    job0[WORD_BITS-1:ACQ_NONCOHERENT_LSB+ACQ_NONCOHERENT_BITS],
    job2[WORD_BITS-1:ML_LFSR_BITS],
    job3[WORD_BITS-1:ACQ_PHASE_LSB+ACQ_PHASE_BITS],
    job5[WORD_BITS-1]
  };

  wire [PBUS_BITS-1:0] profile = profile_bus[job_profile*PBUS_BITS+:PBUS_BITS];
  wire [ML_MS_CHIP_BITS-1:0] profile_ms_chips = profile[PBUS_MS_CHIPS_LSB+:ML_MS_CHIP_BITS];
  wire [1:0] profile_arm_slots = job_arm ? profile[PBUS_ARM_SLOTS1_LSB+:2] :
      profile[PBUS_ARM_SLOTS0_LSB+:2];

  // VALIDATION
  reg [ACQ_STATUS_BITS-1:0] check_status;

  always @(*) begin
    if (job_band == 2'd3) begin
      check_status = ACQ_STATUS_BAD_BAND;
    end else if (job_mode == 2'd3) begin
      check_status = ACQ_STATUS_BAD_MODE;
    end else if (job_mode != ACQ_MODE_CA) begin
      check_status = ACQ_STATUS_NOT_BUILT;
    end else if (job_bins == 0 || job_bins > ACQ_BINS_MAX[ACQ_BINS_BITS-1:0]) begin
      check_status = ACQ_STATUS_BAD_BINS;
    end else if (job_coherent != {{(ACQ_COHERENT_BITS - 1) {1'b0}}, 1'b1} || job_noncoherent == 0 ||
                 job_noncoherent > ACQ_NONCOHERENT_MAX[ACQ_NONCOHERENT_BITS-1:0]) begin
      check_status = ACQ_STATUS_BAD_LENGTH;
    end else if (profile_ms_chips != ACQ_CA_MS_CHIPS[ML_MS_CHIP_BITS-1:0] || profile_arm_slots == 2'b00) begin
      check_status = ACQ_STATUS_BAD_PROFILE;
    end else begin
      check_status = ACQ_STATUS_OK;
    end
  end

  // SEQUENCER STATE
  reg [3:0] state;
  reg state_entry;
  reg [3:0] state_next;

  reg [ACQ_STATUS_BITS-1:0] job_status;
  reg [LENGTH_BITS-1:0] snap_length;
  reg [ACQ_BINS_BITS-1:0] bin;
  reg [SEGMENT_BITS-1:0] segment;
  reg [LENGTH_BITS-1:0] segment_start;
  reg [ACQ_RATE_BITS-1:0] bin_rate;
  reg [ACQ_EXPONENT_BITS-1:0] forward_exponent;
  reg [EXP_SUM_BITS-1:0] reference_exponent;
  reg acc_pending;
  reg acc_first;
  reg acc_final;
  reg [SHIFT_BITS-1:0] acc_shift;
  reg job_saturated;
  reg [1:0] record_beat;

  // FFT PORT SIGNALS
  wire fft_busy;
  wire fft_done;
  wire [ACQ_EXPONENT_BITS-1:0] fft_exponent;
  wire [ACQ_FFT_WORD_BITS-1:0] fft_read_data;
  reg fft_start;
  reg fft_inverse;
  reg load_valid_q;
  reg [ACQ_FFT_WORD_BITS-1:0] load_data_q;
  reg [LOAD_COUNT_BITS-1:0] load_count;

  // READ ENGINE
  reg read_active;
  reg read_slow;
  reg read_toggle;
  reg [ACQ_FFT_ADDR_BITS-1:0] read_address;
  reg [PIPE_BITS-1:0] read_pipe;

  // The read data is a register output of the transform unit and is used
  // directly in the cycle it arrives. Code spectrum fetches lead it by two.
  wire read_issue = read_active && !(read_slow && read_toggle);
  wire read_fetch = read_pipe[FFT_READ_LATENCY-3];
  wire read_soon = read_pipe[FFT_READ_LATENCY-2];
  wire read_arrive = read_pipe[FFT_READ_LATENCY-1];
  wire read_quiet = !read_active && read_pipe == {PIPE_BITS{1'b0}};
  wire [ACQ_FFT_ADDR_BITS-1:0] read_last = read_slow ? LAG_WORDS[ACQ_FFT_ADDR_BITS-1:0] - 1'b1 :
      {ACQ_FFT_ADDR_BITS{1'b1}};
  wire start_read_full = state_entry && (state == ST_SCAN || state == ST_STORE ||
      state == ST_MULTIPLY);
  wire start_read_lags = state_entry && ((state == ST_LOAD && acc_pending) || state == ST_LAST_ACC);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active  <= 1'b0;
      read_slow    <= 1'b0;
      read_toggle  <= 1'b0;
      read_address <= {ACQ_FFT_ADDR_BITS{1'b0}};
      read_pipe    <= {PIPE_BITS{1'b0}};
    end else begin
      read_pipe <= {read_pipe[PIPE_BITS-2:0], read_issue};
      if (start_read_full || start_read_lags) begin
        read_active  <= 1'b1;
        read_slow    <= start_read_lags;
        read_toggle  <= 1'b0;
        read_address <= {ACQ_FFT_ADDR_BITS{1'b0}};
      end else if (read_active) begin
        read_toggle <= !read_toggle;
        if (read_issue) begin
          read_address <= read_address + 1'b1;
          if (read_address == read_last) begin
            read_active <= 1'b0;
          end
        end
      end
    end
  end

  // SNAPSHOT
  // A cancel ends only a capture, the one step that waits on the stream.
  wire capture_cancel;
  wire snap_capturing;
  wire snap_done;
  wire snap_late;
  wire [ACQ_START_BITS-1:0] snap_first_index;
  wire snap_quad_valid;
  wire [31:0] snap_quad_data;

  assign capture_cancel = state == ST_CAPTURE && snap_capturing && cancel_now;

  ml_acq_snap u_snap (
      .clk             (clk),
      .rst_n           (rst_n),
      .snap_band       (job_band),
      .snap_now        (job_now),
      .snap_start_index(job_start),
      .snap_length     (snap_length),
      .snap_arm        (state_entry && state == ST_CAPTURE),
      .snap_abort      (state == ST_CHECK || capture_cancel),
      .acq_valid       (acq_valid),
      .acq_sample      (acq_sample),
      .acq_index       (acq_index),
      .snap_capturing  (snap_capturing),
      .snap_done       (snap_done),
      .snap_late       (snap_late),
      .snap_first_index(snap_first_index),
      .snap_read_start (state_entry && state == ST_LOAD),
      .snap_read_sample(segment_start),
      .snap_quad_valid (snap_quad_valid),
      .snap_quad_data  (snap_quad_data)
  );

  // WIPE-OFF
  wire wipe_load_valid;
  wire [ACQ_FFT_WORD_BITS-1:0] wipe_load_data;

  ml_acq_wipe u_wipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .wipe_rate      (bin_rate),
      .wipe_start     (state_entry && state == ST_LOAD),
      .wipe_quad_valid(snap_quad_valid),
      .wipe_quad_data (snap_quad_data),
      .wipe_load_valid(wipe_load_valid),
      .wipe_load_data (wipe_load_data)
  );

  // REPLICA
  wire code_load_valid;
  wire [ACQ_FFT_WORD_BITS-1:0] code_load_data;
  wire code_done;

  ml_acq_code u_code (
      .clk            (clk),
      .rst_n          (rst_n),
      .code_profile   (profile),
      .code_init      ({{(ML_LFSR_BITS - ACQ_INIT2_BITS) {1'b0}}, job_init2, job_init1, job_init0}),
      .code_arm       (job_arm),
      .code_phase     (job_phase),
      .code_start     (state_entry && state == ST_REPLICA),
      .code_load_valid(code_load_valid),
      .code_load_data (code_load_data),
      .code_done      (code_done)
  );

  // CODE SPECTRUM AND PRODUCT
  wire spec_load_valid;
  wire [ACQ_FFT_WORD_BITS-1:0] spec_load_data;
  wire spec_busy;

  ml_acq_spectrum u_spectrum (
      .clk            (clk),
      .rst_n          (rst_n),
      .spec_scan      (state == ST_SCAN),
      .spec_store     (state == ST_STORE),
      .spec_multiply  (state == ST_MULTIPLY),
      .spec_clear     (state_entry && state == ST_SCAN),
      .spec_read_fetch(read_fetch),
      .spec_read_soon (read_soon),
      .spec_data_valid(read_arrive),
      .spec_data      (fft_read_data),
      .spec_load_valid(spec_load_valid),
      .spec_load_data (spec_load_data),
      .spec_busy      (spec_busy)
  );

  // POWER AND ACCUMULATION
  wire power_pair_valid;
  wire [2*ACQ_POWER_BITS-1:0] power_pair_data;
  wire [ACQ_LAG_BITS-1:0] power_pair_lag;
  wire power_saturated;
  wire power_busy;
  wire acc_running = state == ST_LAST_ACC || (state == ST_LOAD && acc_pending);

  ml_acq_power u_power (
      .clk             (clk),
      .rst_n           (rst_n),
      .power_start     (start_read_lags),
      .power_data_valid(read_arrive && acc_running),
      .power_data      (fft_read_data),
      .power_first     (acc_first),
      .power_shift     (acc_shift),
      .power_pair_valid(power_pair_valid),
      .power_pair_data (power_pair_data),
      .power_pair_lag  (power_pair_lag),
      .power_saturated (power_saturated),
      .power_busy      (power_busy)
  );

  // PEAKS AND NOISE
  // Final powers of a bin arrive after the bin count has moved on, so they
  // are labelled with the count less one.
  wire [ACQ_PEAKS*ENTRY_BITS-1:0] peak_entries;
  wire [ACQ_POWER_BITS-1:0] peak_noise;
  wire peak_done;

  ml_acq_peak u_peak (
      .clk            (clk),
      .rst_n          (rst_n),
      .peak_clear     (state == ST_CHECK),
      .peak_pair_valid(power_pair_valid && acc_final),
      .peak_pair_data (power_pair_data),
      .peak_pair_lag  (power_pair_lag),
      .peak_bin       (bin - 1'b1),
      .peak_finish    (state_entry && state == ST_FINISH),
      .peak_bins      (job_bins),
      .peak_entries   (peak_entries),
      .peak_noise     (peak_noise),
      .peak_done      (peak_done)
  );

  // TRANSFORM
  ml_fft u_fft (
      .clk             (clk),
      .rst_n           (rst_n),
      .fft_start       (fft_start),
      .fft_inverse     (fft_inverse),
      .fft_busy        (fft_busy),
      .fft_done        (fft_done),
      .fft_exponent    (fft_exponent),
      .fft_load_valid  (load_valid_q),
      .fft_load_address(load_count[ACQ_FFT_ADDR_BITS-1:0]),
      .fft_load_data   (load_data_q),
      .fft_read_valid  (read_issue),
      .fft_read_address(read_address),
      .fft_read_data   (fft_read_data)
  );

  // LOAD PORT
  reg load_next_valid;
  reg [ACQ_FFT_WORD_BITS-1:0] load_next_data;

  always @(*) begin
    case (state)
      ST_REPLICA: begin
        load_next_valid = code_load_valid;
        load_next_data  = code_load_data;
      end
      ST_MULTIPLY: begin
        load_next_valid = spec_load_valid;
        load_next_data  = spec_load_data;
      end
      default: begin
        load_next_valid = wipe_load_valid && state == ST_LOAD;
        load_next_data  = wipe_load_data;
      end
    endcase
  end

  wire load_reset = state_entry && (state == ST_REPLICA || state == ST_LOAD ||
      state == ST_MULTIPLY);
  wire loads_complete = load_count == WINDOW_WORDS && !load_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
      load_data_q  <= {ACQ_FFT_WORD_BITS{1'b0}};
      load_count   <= {LOAD_COUNT_BITS{1'b0}};
    end else begin
      load_valid_q <= load_next_valid;
      if (load_next_valid) begin
        load_data_q <= load_next_data;
      end
      if (load_reset) begin
        load_count <= {LOAD_COUNT_BITS{1'b0}};
      end else if (load_valid_q) begin
        load_count <= load_count + 1'b1;
      end
    end
  end

  // SEGMENT EXPONENT AND SHIFT
  wire [EXP_SUM_BITS-1:0] segment_exponent = {1'b0, forward_exponent} + {1'b0, fft_exponent};
  wire first_segment = bin == 0 && segment == 0;
  wire [EXP_SUM_BITS-1:0] reference_next = first_segment ? segment_exponent : reference_exponent;
  wire [SHIFT_BITS-1:0] exponent_gap = {1'b0, segment_exponent} - {1'b0, reference_next};
  wire [SHIFT_BITS-1:0] shift_next = {exponent_gap[SHIFT_BITS-2:0], 1'b0} -
      ACQ_POWER_GUARD[SHIFT_BITS-1:0];
  wire last_segment = segment == job_noncoherent - 1'b1;
  wire last_bin = bin == job_bins - 1'b1;

  // SEQUENCER
  always @(*) begin
    state_next = state;
    case (state)
      ST_IDLE: if (slot_full) state_next = ST_CHECK;
      ST_CHECK: state_next = (check_status != ACQ_STATUS_OK) ? ST_RECORD : ST_CAPTURE;
      ST_CAPTURE: begin
        if (snap_late || capture_cancel) state_next = ST_RECORD;
        else if (snap_done) state_next = ST_REPLICA;
      end
      ST_REPLICA: if (loads_complete && !state_entry) state_next = ST_CODE_FFT;
      ST_CODE_FFT: if (fft_done) state_next = ST_SCAN;
      ST_SCAN: if (read_quiet && !state_entry) state_next = ST_STORE;
      ST_STORE: if (read_quiet && !spec_busy && !state_entry) state_next = ST_LOAD;
      ST_LOAD: begin
        if (loads_complete && read_quiet && !power_busy && !state_entry) state_next = ST_FORWARD;
      end
      ST_FORWARD: if (fft_done) state_next = ST_MULTIPLY;
      ST_MULTIPLY: if (loads_complete && read_quiet && !state_entry) state_next = ST_INVERSE;
      ST_INVERSE: begin
        if (fft_done) state_next = (last_segment && last_bin) ? ST_LAST_ACC : ST_LOAD;
      end
      ST_LAST_ACC: if (read_quiet && !power_busy && !state_entry) state_next = ST_FINISH;
      ST_FINISH: if (peak_done) state_next = ST_RECORD;
      ST_RECORD: if (record_beat == 2'd3) state_next = ST_IDLE;
      default: state_next = ST_IDLE;
    endcase
  end

  assign slot_release = state == ST_RECORD && record_beat == 2'd3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state              <= ST_IDLE;
      state_entry        <= 1'b0;
      job_status         <= ACQ_STATUS_OK;
      snap_length        <= {LENGTH_BITS{1'b0}};
      bin                <= {ACQ_BINS_BITS{1'b0}};
      segment            <= {SEGMENT_BITS{1'b0}};
      segment_start      <= {LENGTH_BITS{1'b0}};
      bin_rate           <= {ACQ_RATE_BITS{1'b0}};
      forward_exponent   <= {ACQ_EXPONENT_BITS{1'b0}};
      reference_exponent <= {EXP_SUM_BITS{1'b0}};
      acc_pending        <= 1'b0;
      acc_first          <= 1'b0;
      acc_final          <= 1'b0;
      acc_shift          <= {SHIFT_BITS{1'b0}};
      job_saturated      <= 1'b0;
      record_beat        <= 2'd0;
      fft_start          <= 1'b0;
      fft_inverse        <= 1'b0;
    end else begin
      state       <= state_next;
      state_entry <= state_next != state;
      fft_start   <= 1'b0;
      if (power_saturated) begin
        job_saturated <= 1'b1;
      end

      case (state)
        ST_CHECK: begin
          job_status <= check_status;
          snap_length <= {job_noncoherent, 11'd0} - {10'd0, job_noncoherent, 1'b0} + LENGTH_BASE;
          reference_exponent <= {EXP_SUM_BITS{1'b0}};
          job_saturated <= 1'b0;
          acc_pending <= 1'b0;
          record_beat <= 2'd0;
        end
        ST_CAPTURE: begin
          if (snap_late) job_status <= ACQ_STATUS_LATE;
          if (capture_cancel) job_status <= ACQ_STATUS_CANCELLED;
        end
        ST_STORE: begin
          bin <= {ACQ_BINS_BITS{1'b0}};
          segment <= {SEGMENT_BITS{1'b0}};
          segment_start <= {LENGTH_BITS{1'b0}};
          bin_rate <= {
            {(ACQ_RATE_BITS - ACQ_FIRST_BIN_BITS - ACQ_FIRST_BIN_SHIFT) {job_first_bin[ACQ_FIRST_BIN_BITS-1]}},
            job_first_bin,
            {ACQ_FIRST_BIN_SHIFT{1'b0}}
          };
        end
        ST_INVERSE: begin
          if (fft_done) begin
            reference_exponent <= reference_next;
            acc_pending        <= 1'b1;
            acc_first          <= segment == 0;
            acc_final          <= last_segment;
            acc_shift          <= shift_next;
            if (!last_segment) begin
              segment       <= segment + 1'b1;
              segment_start <= segment_start + SEGMENT_STEP;
            end else begin
              segment <= {SEGMENT_BITS{1'b0}};
              segment_start <= {LENGTH_BITS{1'b0}};
              bin <= bin + 1'b1;
              bin_rate      <= bin_rate + {
                {(ACQ_RATE_BITS - ACQ_SPACING_BITS - ACQ_SPACING_SHIFT) {job_spacing[ACQ_SPACING_BITS-1]}},
                job_spacing,
                {ACQ_SPACING_SHIFT{1'b0}}
              };
            end
          end
        end
        ST_RECORD: begin
          record_beat <= record_beat + 1'b1;
        end
        default: ;
      endcase

      // The start pulse leaves in the second cycle of a transform state, and
      // the states wait only for fft_done, so fft_busy is not needed.
      if ((state == ST_CODE_FFT || state == ST_FORWARD || state == ST_INVERSE) && state_entry) begin
        fft_start   <= 1'b1;
        fft_inverse <= state == ST_INVERSE;
      end
      if (state == ST_FORWARD && fft_done) begin
        forward_exponent <= fft_exponent;
      end
    end
  end

  wire unused_status = &{1'b0, fft_busy, code_done, exponent_gap[SHIFT_BITS-1]};

  // RESULT RECORD
  reg [ML_RECORD_BITS-1:0] record;
  integer peak;

  always @(*) begin
    record = {ML_RECORD_BITS{1'b0}};
    record[REC_TYPE_LSB+:REC_TYPE_BITS] = REC_ACQUISITION;
    record[REC_BAND_LSB+:ML_BAND_BITS] = job_band;
    record[REC_CHANNEL_LSB+:ML_CHANNEL_BITS] = job_channel;
    record[REC_GENERATION_LSB+:ML_GENERATION_BITS] = job_generation;
    record[ACQ_REC_SOURCE_BIT] = slot_source;
    record[ACQ_JOB_LSB+:ACQ_TAG_JOB_BITS] = job_tag;
    record[ACQ_STATUS_LSB+:ACQ_STATUS_BITS] = job_status;
    record[ACQ_EXPONENT_LSB+:ACQ_EXPONENT_BITS] = reference_exponent[EXP_SUM_BITS-1] ?
        {ACQ_EXPONENT_BITS{1'b1}} : reference_exponent[ACQ_EXPONENT_BITS-1:0];
    record[ACQ_REC_SATURATED_BIT] = job_saturated;
    record[ACQ_REC_START_LSB+:ACQ_START_BITS] = snap_first_index;
    record[ACQ_NOISE_LSB+:ACQ_POWER_BITS] = peak_noise;
    for (peak = 0; peak < ACQ_PEAKS; peak = peak + 1) begin
      record[ACQ_PEAK_LSB+peak*ACQ_PEAK_BITS+ACQ_PEAK_POWER_LSB+:ACQ_POWER_BITS] =
          peak_entries[peak*ENTRY_BITS+ACQ_LAG_BITS+ACQ_BINS_BITS+:ACQ_POWER_BITS];
      record[ACQ_PEAK_LSB+peak*ACQ_PEAK_BITS+ACQ_PEAK_LAG_LSB+:ACQ_LAG_BITS] =
          peak_entries[peak*ENTRY_BITS+ACQ_BINS_BITS+:ACQ_LAG_BITS];
      record[ACQ_PEAK_LSB+peak*ACQ_PEAK_BITS+ACQ_PEAK_BIN_LSB+:ACQ_BINS_BITS] =
          peak_entries[peak*ENTRY_BITS+:ACQ_BINS_BITS];
    end
  end

  wire record_first = state == ST_RECORD && record_beat == 2'd0;

  assign acq_record_valid = state == ST_RECORD;
  assign acq_record_beat = record_beat;
  assign acq_record_data = record[record_beat*ML_BEAT_BITS+:ML_BEAT_BITS];
  assign acq_loop_valid = record_first && slot_source;
  assign acq_loop_data = record[ML_ACQ_RESULT_BITS-1:0];
  assign acq_irq_event[ACQ_IRQ_DONE_BIT] = record_first && job_status == ACQ_STATUS_OK;
  assign acq_irq_event[ACQ_IRQ_REJECT_BIT] = record_first && job_status != ACQ_STATUS_OK;

  // The ring counts a dropped record itself.
  wire unused_ready = &{1'b0, acq_record_ready};

  // COUNTERS AND LAST RESULT
  reg [COUNT_BITS-1:0] done_count;
  reg [COUNT_BITS-1:0] reject_count;
  reg [ACQ_STATUS_BITS-1:0] last_status;
  reg [ACQ_TAG_JOB_BITS-1:0] last_job;
  reg last_source;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_count   <= {COUNT_BITS{1'b0}};
      reject_count <= {COUNT_BITS{1'b0}};
      last_status  <= ACQ_STATUS_OK;
      last_job     <= {ACQ_TAG_JOB_BITS{1'b0}};
      last_source  <= 1'b0;
    end else if (record_first) begin
      last_status <= job_status;
      last_job    <= job_tag;
      last_source <= slot_source;
      if (job_status == ACQ_STATUS_OK) begin
        if (done_count != {COUNT_BITS{1'b1}}) done_count <= done_count + 1'b1;
      end else begin
        if (reject_count != {COUNT_BITS{1'b1}}) reject_count <= reject_count + 1'b1;
      end
    end
  end

  // REGISTER RESPONSES
  wire searching = state >= ST_REPLICA && state <= ST_FINISH;
  wire [WORD_BITS-1:0] status_word = {
    15'd0, last_source, last_job, last_status, 1'b0, searching, snap_capturing, slot_full
  };

  assign acq_reg_done = req_valid_s1;

  always @(*) begin
    acq_reg_error     = 1'b0;
    acq_reg_read_data = {WORD_BITS{1'b0}};
    if (req_valid_s1) begin
      if (is_job) begin
        if (!req_write_s1) acq_reg_read_data = staged_words[job_word*WORD_BITS+:WORD_BITS];
      end else if (is_post) begin
        if (req_write_s1 && slot_full) acq_reg_error = 1'b1;
      end else if (is_status) begin
        if (!req_write_s1) acq_reg_read_data = status_word;
      end else if (is_done) begin
        if (!req_write_s1) acq_reg_read_data = done_count;
      end else if (is_rejects) begin
        if (!req_write_s1) acq_reg_read_data = reject_count;
      end else if (is_cancel) begin
        acq_reg_read_data = {WORD_BITS{1'b0}};
      end else begin
        acq_reg_error = 1'b1;
      end
    end
  end

  // Aided L5 searches on the tracking stream are not built.
  wire unused_track = &{1'b0, track_valid, track_sample, track_index};

endmodule
