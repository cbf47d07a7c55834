// FFT acquisition unit: job intake, snapshot, per-bin search and result records.
module ml_acq (
    clk,
    rst_n,
    acq_reg_request,
    ureg_write,
    ureg_address,
    ureg_write_data,
    acq_reg_done,
    acq_reg_error,
    acq_reg_read_data,
    profile_bus,
    track_valid,
    track_sample,
    track_index,
    acq_valid,
    acq_sample,
    acq_index,
    loop_job_valid,
    loop_job_ready,
    loop_job_data,
    acq_loop_valid,
    acq_loop_data,
    acq_record_valid,
    acq_record_beat,
    acq_record_data,
    acq_record_ready,
    acq_irq_event
);

  `include "ml_sizes.vh"
  `include "ml_regs.vh"
  `include "ml_profile.vh"
  `include "ml_record.vh"
  `include "ml_fft.vh"
  `include "ml_acq.vh"

  input wire clk;
  input wire rst_n;
  input wire acq_reg_request;
  input wire ureg_write;
  input wire [ML_AXIL_ADDR_BITS-1:0] ureg_address;
  input wire [ML_AXIL_DATA_BITS-1:0] ureg_write_data;
  output wire acq_reg_done;
  output reg acq_reg_error;
  output reg [ML_AXIL_DATA_BITS-1:0] acq_reg_read_data;
  input wire [ML_PROFILES*PBUS_BITS-1:0] profile_bus;
  input wire [ML_BANDS-1:0] track_valid;
  input wire [ML_BANDS*ML_SAMPLE_BITS-1:0] track_sample;
  input wire [ML_BANDS*ML_INDEX_BITS-1:0] track_index;
  input wire [ML_BANDS-1:0] acq_valid;
  input wire [ML_BANDS*ML_SAMPLE_BITS-1:0] acq_sample;
  input wire [ML_BANDS*ML_INDEX_BITS-1:0] acq_index;
  input wire loop_job_valid;
  output wire loop_job_ready;
  input wire [ML_ACQ_JOB_BITS-1:0] loop_job_data;
  output wire acq_loop_valid;
  output wire [ML_ACQ_RESULT_BITS-1:0] acq_loop_data;
  output wire acq_record_valid;
  output wire [ML_RECORD_BEAT_BITS-1:0] acq_record_beat;
  output wire [ML_BEAT_BITS-1:0] acq_record_data;
  input wire acq_record_ready;
  output wire [ACQ_IRQ_BITS-1:0] acq_irq_event;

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
  localparam [LENGTH_BITS-1:0] LENGTH_BASE = LENGTH_BASE_COUNT[LENGTH_BITS-1:0];
  localparam integer STATE_BITS = 5;
  localparam integer SCALE_BITS = ACQ_EXPONENT_BITS;

  localparam [STATE_BITS-1:0] ST_IDLE = 5'd0;
  localparam [STATE_BITS-1:0] ST_CHECK = 5'd1;
  localparam [STATE_BITS-1:0] ST_CAPTURE = 5'd2;
  localparam [STATE_BITS-1:0] ST_REPLICA = 5'd3;
  localparam [STATE_BITS-1:0] ST_CODE_FFT = 5'd4;
  localparam [STATE_BITS-1:0] ST_SCAN = 5'd5;
  localparam [STATE_BITS-1:0] ST_STORE = 5'd6;
  localparam [STATE_BITS-1:0] ST_LOAD = 5'd7;
  localparam [STATE_BITS-1:0] ST_FORWARD = 5'd8;
  localparam [STATE_BITS-1:0] ST_MULTIPLY = 5'd9;
  localparam [STATE_BITS-1:0] ST_INVERSE = 5'd10;
  localparam [STATE_BITS-1:0] ST_LAST_ACC = 5'd11;
  localparam [STATE_BITS-1:0] ST_FINISH = 5'd12;
  localparam [STATE_BITS-1:0] ST_RECORD = 5'd13;
  localparam [STATE_BITS-1:0] ST_PHASE = 5'd14;
  localparam [STATE_BITS-1:0] ST_SUM = 5'd15;
  localparam [STATE_BITS-1:0] ST_SUM_SCAN = 5'd16;
  localparam [STATE_BITS-1:0] ST_SUM_LOAD = 5'd17;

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
  reg       req_valid_s1;
  reg       req_write_s1;
  reg       req_page_s1;
  reg [7:0] req_offset_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_s1  <= 1'b0;
      req_write_s1  <= 1'b0;
      req_page_s1   <= 1'b0;
      req_offset_s1 <= 8'd0;
    end else begin
      req_valid_s1 <= acq_reg_request;
      if (acq_reg_request) begin
        req_write_s1  <= ureg_write;
        req_page_s1   <= ureg_address[15:8] == REG_ACQ_BASE[15:8];
        req_offset_s1 <= ureg_address[7:0];
      end
    end
  end

  wire       in_page = req_page_s1;
  wire [7:0] offset = req_offset_s1;
  wire       is_job = in_page && offset < ACQ_REG_POST && offset[1:0] == 2'b00;
  wire       is_post = in_page && offset == ACQ_REG_POST;
  wire       is_status = in_page && offset == ACQ_REG_STATUS;
  wire       is_done = in_page && offset == ACQ_REG_DONE;
  wire       is_rejects = in_page && offset == ACQ_REG_REJECTS;
  wire [2:0] job_word = offset[4:2];
  wire       is_cancel = in_page && offset == ACQ_REG_CANCEL;
  wire       post_now = req_valid_s1 && req_write_s1 && is_post;
  wire       cancel_now = req_valid_s1 && req_write_s1 && is_cancel;

  // STAGED JOB REGISTER FILE
  // Each job word has two entries. A POST copies the slot's entries into the
  // slot one word at a time, and a write to a word not yet copied goes to its
  // other entry, so the copy always sees the words as they were at the POST.
  // Accesses are decoded in the request cycle so that a read answers in the
  // next one.
  localparam integer STAGE_WORDS = 6;
  localparam integer STAGE_WORD_BITS = 3;
  localparam integer STAGE_ENTRY_BITS = 46;
  localparam integer STAGE_DEPTH = 32;
  localparam integer STAGE_ADDR_BITS = 5;

  wire request_job = acq_reg_request && ureg_address[15:8] == REG_ACQ_BASE[15:8] &&
      ureg_address[7:0] < ACQ_REG_POST && ureg_address[1:0] == 2'b00;
  wire [STAGE_WORD_BITS-1:0] request_word = ureg_address[4:2];
  wire stage_read = request_job && !ureg_write;
  wire stage_write = request_job && ureg_write;

  reg [STAGE_WORDS-1:0] stage_bank;
  reg [STAGE_WORDS-1:0] stage_written;
  reg [STAGE_WORDS-1:0] copy_bank;
  reg [STAGE_WORDS-1:0] copy_written;
  reg copy_active;
  reg copy_pending;
  reg [PACKED_BITS-1:0] slot_job;
  reg slot_full;
  reg slot_source;
  reg [STAGE_WORD_BITS-1:0] copy_word;

  reg [WORD_BITS-1:0] word_mask;

  always @(*) begin
    case (request_word)
      3'd0: word_mask = ACQ_JOB0_MASK;
      3'd1: word_mask = ACQ_JOB1_MASK;
      3'd2: word_mask = ACQ_JOB2_MASK;
      3'd3: word_mask = ACQ_JOB3_MASK;
      3'd4: word_mask = ACQ_JOB4_MASK;
      default: word_mask = ACQ_JOB5_MASK;
    endcase
  end

  wire slot_release;
  wire post_taken = post_now && !slot_full;
  wire loop_taken = loop_job_valid && loop_job_ready;
  wire write_redirect = post_taken || (copy_active && request_word >= copy_word);
  wire write_bank = stage_bank[request_word] ^ write_redirect;
  wire copy_read = copy_active && !copy_pending && !stage_read;
  wire [STAGE_ENTRY_BITS-1:0] stage_read_data;

  wire [STAGE_ADDR_BITS-1:0] stage_write_address = {1'b0, write_bank, request_word};
  wire [STAGE_ADDR_BITS-1:0] stage_read_address = stage_read ?
      {1'b0, stage_bank[request_word], request_word} : {1'b0, copy_bank[copy_word], copy_word};
  wire [STAGE_ENTRY_BITS-1:0] stage_write_data = {
    {(STAGE_ENTRY_BITS - WORD_BITS) {1'b0}}, ureg_write_data & word_mask
  };

  ml_ram_1r1w #(
      .WIDTH(STAGE_ENTRY_BITS),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk              (clk),
      .ram_write_enable (stage_write),
      .ram_write_address(stage_write_address),
      .ram_write_data   (stage_write_data),
      .ram_read_enable  (stage_read || copy_read),
      .ram_read_address (stage_read_address),
      .ram_read_data    (stage_read_data)
  );

  wire [WORD_BITS-1:0] stage_word = stage_read_data[WORD_BITS-1:0];
  wire unused_stage = &{1'b0, stage_read_data[STAGE_ENTRY_BITS-1:WORD_BITS]};

  // SLOT
  wire [ML_ACQ_JOB_BITS-1:0] slot_words = unpack_job(slot_job);
  reg [ML_ACQ_JOB_BITS-1:0] slot_copied;

  always @(*) begin
    slot_copied = slot_words;
    slot_copied[copy_word*WORD_BITS+:WORD_BITS] = copy_written[copy_word] ? stage_word :
        {WORD_BITS{1'b0}};
  end

  wire [PACKED_BITS-1:0] copied_packed = {
    slot_copied[5*WORD_BITS+:31],
    slot_copied[4*WORD_BITS+:32],
    slot_copied[3*WORD_BITS+:27],
    slot_copied[2*WORD_BITS+:27],
    slot_copied[1*WORD_BITS+:32],
    slot_copied[0*WORD_BITS+:30]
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
    loop_job_data[6*WORD_BITS-1],
    loop_job_data[4*WORD_BITS-1-:5],
    loop_job_data[3*WORD_BITS-1-:5],
    loop_job_data[WORD_BITS-1-:2],
    slot_copied[6*WORD_BITS-1],
    slot_copied[4*WORD_BITS-1-:5],
    slot_copied[3*WORD_BITS-1-:5],
    slot_copied[WORD_BITS-1-:2]
  };

  assign loop_job_ready = !slot_full && !post_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_bank    <= {STAGE_WORDS{1'b0}};
      stage_written <= {STAGE_WORDS{1'b0}};
      copy_bank     <= {STAGE_WORDS{1'b0}};
      copy_written  <= {STAGE_WORDS{1'b0}};
      copy_active   <= 1'b0;
      copy_pending  <= 1'b0;
      copy_word     <= {STAGE_WORD_BITS{1'b0}};
      slot_job      <= {PACKED_BITS{1'b0}};
      slot_full     <= 1'b0;
      slot_source   <= 1'b0;
    end else begin
      if (stage_write) begin
        stage_bank[request_word]    <= write_bank;
        stage_written[request_word] <= 1'b1;
      end

      copy_pending <= copy_read;
      if (post_taken) begin
        copy_active  <= 1'b1;
        copy_word    <= {STAGE_WORD_BITS{1'b0}};
        copy_bank    <= stage_bank;
        copy_written <= stage_written;
      end else if (copy_pending) begin
        slot_job  <= copied_packed;
        copy_word <= copy_word + 1'b1;
        if (copy_word == STAGE_WORDS[STAGE_WORD_BITS-1:0] - 1'b1) begin
          copy_active <= 1'b0;
        end
      end

      if (post_taken || loop_taken) begin
        slot_full   <= 1'b1;
        slot_source <= loop_taken;
      end else if (slot_release) begin
        slot_full <= 1'b0;
      end
      if (loop_taken) begin
        slot_job <= loop_packed;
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

  wire job_aided = job_mode == ACQ_MODE_CM || job_mode == ACQ_MODE_L5;
  wire mode_band_bad = (job_mode == ACQ_MODE_CM && job_band != ML_BAND_L2[ML_BAND_BITS-1:0]) ||
      (job_mode == ACQ_MODE_L5 && job_band != ML_BAND_L5[ML_BAND_BITS-1:0]);
  wire [ACQ_BINS_BITS-1:0] bins_max = job_aided ? ACQ_AIDED_BINS_MAX[ACQ_BINS_BITS-1:0] :
      ACQ_BINS_MAX[ACQ_BINS_BITS-1:0];
  wire [ACQ_COHERENT_BITS-1:0] coherent_required = (job_mode == ACQ_MODE_CM) ?
      ACQ_CM_COHERENT[ACQ_COHERENT_BITS-1:0] : {{(ACQ_COHERENT_BITS - 1) {1'b0}}, 1'b1};
  wire noncoherent_bad = job_aided ? job_noncoherent != {{(ACQ_NONCOHERENT_BITS - 1) {1'b0}}, 1'b1} :
      (job_noncoherent == 0 || job_noncoherent > ACQ_NONCOHERENT_MAX[ACQ_NONCOHERENT_BITS-1:0]);
  wire [ML_MS_CHIP_BITS-1:0] ms_chips_required = (job_mode == ACQ_MODE_L5) ?
      ACQ_L5_MS_CHIPS[ML_MS_CHIP_BITS-1:0] : ACQ_CA_MS_CHIPS[ML_MS_CHIP_BITS-1:0];

  always @(*) begin
    if (job_band == 2'd3) begin
      check_status = ACQ_STATUS_BAD_BAND;
    end else if (job_mode == 2'd3 || mode_band_bad) begin
      check_status = ACQ_STATUS_BAD_MODE;
    end else if (job_bins == 0 || job_bins > bins_max) begin
      check_status = ACQ_STATUS_BAD_BINS;
    end else if (job_coherent != coherent_required || noncoherent_bad) begin
      check_status = ACQ_STATUS_BAD_LENGTH;
    end else if (profile_ms_chips != ms_chips_required || profile_arm_slots == 2'b00) begin
      check_status = ACQ_STATUS_BAD_PROFILE;
    end else begin
      check_status = ACQ_STATUS_OK;
    end
  end

  // SEGMENTS
  // Segment m starts at snapshot sample 2,046 m, and the snapshot ends with
  // the last segment's 4,096-sample window.
  reg [SEGMENT_BITS-1:0] segment;
  wire [SEGMENT_BITS-1:0] segment_count = (job_mode == ACQ_MODE_CM) ?
      ACQ_CM_SEGMENTS[SEGMENT_BITS-1:0] : (job_mode == ACQ_MODE_L5) ?
      ACQ_L5_SEGMENTS[SEGMENT_BITS-1:0] : job_noncoherent;
  wire [LENGTH_BITS-1:0] segment_start = {segment, 11'd0} - {10'd0, segment, 1'b0};
  wire [LENGTH_BITS-1:0] snap_length = {segment_count, 11'd0} - {10'd0, segment_count, 1'b0} +
      LENGTH_BASE;

  // SEQUENCER STATE
  reg [STATE_BITS-1:0] state;
  reg state_entry;
  reg [STATE_BITS-1:0] state_next;

  reg [ACQ_STATUS_BITS-1:0] job_status;
  reg [ACQ_BINS_BITS-1:0] bin;
  reg [ACQ_RATE_BITS-1:0] bin_rate;
  reg [ACQ_EXPONENT_BITS-1:0] forward_exponent;
  reg [SCALE_BITS-1:0] code_scale;  // code transform exponent plus quantizer shift
  reg [SCALE_BITS-1:0] sum_reference;
  reg [ACQ_SUM_SHIFT_BITS-1:0] sum_shift;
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
  reg read_pairs;  // each word twice, lag words only
  reg read_sparse;  // one word every two cycles
  reg read_toggle;
  reg [ACQ_FFT_ADDR_BITS-1:0] read_address;
  reg [PIPE_BITS-1:0] read_pipe;

  // The read data is a register output of the transform unit and is used
  // directly in the cycle it arrives. Code spectrum fetches lead it by two.
  wire read_issue = read_active && !(read_sparse && read_toggle);
  wire read_advance = read_issue && (!read_pairs || read_toggle);
  wire read_fetch = read_pipe[FFT_READ_LATENCY-3];
  wire read_soon = read_pipe[FFT_READ_LATENCY-2];
  wire read_arrive = read_pipe[FFT_READ_LATENCY-1];
  wire read_quiet = !read_active && read_pipe == {PIPE_BITS{1'b0}};
  wire [ACQ_FFT_ADDR_BITS-1:0] read_last = read_pairs ? LAG_WORDS[ACQ_FFT_ADDR_BITS-1:0] - 1'b1 :
      {ACQ_FFT_ADDR_BITS{1'b1}};
  wire start_read_full = state_entry && (state == ST_SCAN || state == ST_STORE ||
      state == ST_MULTIPLY || state == ST_SUM);
  wire start_read_lags = state_entry && ((state == ST_LOAD && acc_pending) || state == ST_LAST_ACC);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active  <= 1'b0;
      read_pairs   <= 1'b0;
      read_sparse  <= 1'b0;
      read_toggle  <= 1'b0;
      read_address <= {ACQ_FFT_ADDR_BITS{1'b0}};
      read_pipe    <= {PIPE_BITS{1'b0}};
    end else begin
      read_pipe <= {read_pipe[PIPE_BITS-2:0], read_issue};
      if (start_read_full || start_read_lags) begin
        read_active  <= 1'b1;
        read_pairs   <= start_read_lags;
        read_sparse  <= state == ST_SUM;
        read_toggle  <= 1'b0;
        read_address <= {ACQ_FFT_ADDR_BITS{1'b0}};
      end else if (read_active) begin
        read_toggle <= !read_toggle;
        if (read_advance) begin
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
  wire [ACQ_SNAP_WORD_SAMPLES*ML_SAMPLE_BITS-1:0] snap_quad_data;

  assign capture_cancel = state == ST_CAPTURE && snap_capturing && cancel_now;

  ml_acq_snap u_snap (
      .clk             (clk),
      .rst_n           (rst_n),
      .snap_band       (job_band),
      .snap_track      (job_mode == ACQ_MODE_L5),
      .snap_now        (job_now),
      .snap_start_index(job_start),
      .snap_length     (snap_length),
      .snap_arm        (state_entry && state == ST_CAPTURE),
      .snap_abort      (state == ST_CHECK || capture_cancel),
      .track_valid     (track_valid),
      .track_sample    (track_sample),
      .track_index     (track_index),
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
  wire wipe_ready;
  wire [ACQ_FFT_WORD_BITS-1:0] wipe_load_data;

  ml_acq_wipe u_wipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .wipe_rate      (bin_rate),
      .wipe_offset    (segment_start),
      .wipe_prepare   (state_entry && state == ST_PHASE),
      .wipe_ready     (wipe_ready),
      .wipe_start     (state_entry && state == ST_LOAD),
      .wipe_keep      (job_aided),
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
      .code_continue  (job_aided && segment != 0),
      .code_load_valid(code_load_valid),
      .code_load_data (code_load_data),
      .code_done      (code_done)
  );

  // CODE SPECTRUM AND PRODUCT
  wire spec_load_valid;
  wire [ACQ_FFT_WORD_BITS-1:0] spec_load_data;
  wire spec_busy;
  wire [ACQ_CODE_SHIFT_BITS-1:0] spec_code_shift;

  ml_acq_spectrum u_spectrum (
      .clk            (clk),
      .rst_n          (rst_n),
      .spec_scan      (state == ST_SCAN),
      .spec_store     (state == ST_STORE),
      .spec_multiply  (state == ST_MULTIPLY || state == ST_SUM),
      .spec_clear     (state_entry && state == ST_SCAN),
      .spec_read_fetch(read_fetch),
      .spec_read_soon (read_soon),
      .spec_data_valid(read_arrive),
      .spec_data      (fft_read_data),
      .spec_load_valid(spec_load_valid),
      .spec_load_data (spec_load_data),
      .spec_code_shift(spec_code_shift),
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

  // FREQUENCY-DOMAIN SUMS
  wire sum_load_valid;
  wire [ACQ_FFT_WORD_BITS-1:0] sum_load_data;
  wire [ACQ_SUM_SCALE_BITS-1:0] sum_scale;
  wire sum_saturated;
  wire sum_busy;

  ml_acq_sum u_sum (
      .clk(clk),
      .rst_n(rst_n),
      .sum_bin(bin[ACQ_SUM_BIN_BITS-1:0]),
      .sum_start(state_entry && (state == ST_SUM || state == ST_SUM_SCAN || state == ST_SUM_LOAD)),
      .sum_mac(state == ST_SUM),
      .sum_scan(state == ST_SUM_SCAN),
      .sum_load(state == ST_SUM_LOAD),
      .sum_first(segment == 0),
      .sum_shift(sum_shift),
      .sum_read_request(read_arrive),
      .sum_product_valid(load_valid_q),
      .sum_product(load_data_q),
      .sum_load_valid(sum_load_valid),
      .sum_load_data(sum_load_data),
      .sum_scale(sum_scale),
      .sum_saturated(sum_saturated),
      .sum_busy(sum_busy)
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
      .fft_load_valid  (load_valid_q && state != ST_SUM),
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
      ST_MULTIPLY, ST_SUM: begin
        load_next_valid = spec_load_valid;
        load_next_data  = spec_load_data;
      end
      ST_SUM_LOAD: begin
        load_next_valid = sum_load_valid;
        load_next_data  = sum_load_data;
      end
      default: begin
        load_next_valid = wipe_load_valid && state == ST_LOAD;
        load_next_data  = wipe_load_data;
      end
    endcase
  end

  wire load_reset = state_entry && (state == ST_REPLICA || state == ST_LOAD ||
      state == ST_MULTIPLY || state == ST_SUM_LOAD);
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
  wire last_segment = segment == segment_count - 1'b1;
  wire last_bin = bin == job_bins - 1'b1;
  wire bins_done = bin == job_bins;

  wire [SCALE_BITS-1:0] product_exponent = fft_exponent + code_scale;
  wire [SCALE_BITS-1:0] sum_reference_next = (bin == 0 && segment == 0) ? product_exponent :
      sum_reference;
  wire [ACQ_SUM_SHIFT_BITS-1:0] product_gap = {1'b0, product_exponent} - {1'b0, sum_reference_next};

  // BIN RATES
  wire [ACQ_RATE_BITS-1:0] first_rate = {
    {(ACQ_RATE_BITS - ACQ_FIRST_BIN_BITS - ACQ_FIRST_BIN_SHIFT) {job_first_bin[ACQ_FIRST_BIN_BITS-1]}},
    job_first_bin,
    {ACQ_FIRST_BIN_SHIFT{1'b0}}
  };
  wire [ACQ_RATE_BITS-1:0] spacing_rate = {
    {(ACQ_RATE_BITS - ACQ_SPACING_BITS - ACQ_SPACING_SHIFT) {job_spacing[ACQ_SPACING_BITS-1]}},
    job_spacing,
    {ACQ_SPACING_SHIFT{1'b0}}
  };

  // SEQUENCER
  always @(*) begin
    state_next = state;
    case (state)
      ST_IDLE: if (slot_full && !copy_active) state_next = ST_CHECK;
      ST_CHECK: state_next = (check_status != ACQ_STATUS_OK) ? ST_RECORD : ST_CAPTURE;
      ST_CAPTURE: begin
        if (snap_late || capture_cancel) state_next = ST_RECORD;
        else if (snap_done) state_next = ST_REPLICA;
      end
      ST_REPLICA: if (loads_complete && !state_entry) state_next = ST_CODE_FFT;
      ST_CODE_FFT: if (fft_done) state_next = ST_SCAN;
      ST_SCAN: if (read_quiet && !state_entry) state_next = ST_STORE;
      ST_STORE: begin
        if (read_quiet && !spec_busy && !state_entry) state_next = job_aided ? ST_PHASE : ST_LOAD;
      end
      ST_PHASE: if (wipe_ready && !state_entry) state_next = ST_LOAD;
      ST_LOAD: begin
        if (loads_complete && read_quiet && !power_busy && !state_entry) state_next = ST_FORWARD;
      end
      ST_FORWARD: if (fft_done) state_next = job_aided ? ST_SUM : ST_MULTIPLY;
      ST_MULTIPLY: if (loads_complete && read_quiet && !state_entry) state_next = ST_INVERSE;
      ST_SUM: begin
        if (read_quiet && !spec_busy && !load_valid_q && !sum_busy && !state_entry) begin
          state_next = !last_bin ? ST_PHASE : last_segment ? ST_SUM_SCAN : ST_REPLICA;
        end
      end
      ST_SUM_SCAN: if (!sum_busy && !state_entry) state_next = ST_SUM_LOAD;
      ST_SUM_LOAD: if (loads_complete && !sum_busy && !state_entry) state_next = ST_INVERSE;
      ST_INVERSE: begin
        if (fft_done) begin
          state_next = (job_aided || (last_segment && last_bin)) ? ST_LAST_ACC : ST_LOAD;
        end
      end
      ST_LAST_ACC: begin
        if (read_quiet && !power_busy && !state_entry) begin
          state_next = (job_aided && !bins_done) ? ST_SUM_SCAN : ST_FINISH;
        end
      end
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
      bin                <= {ACQ_BINS_BITS{1'b0}};
      segment            <= {SEGMENT_BITS{1'b0}};
      bin_rate           <= {ACQ_RATE_BITS{1'b0}};
      forward_exponent   <= {ACQ_EXPONENT_BITS{1'b0}};
      code_scale         <= {SCALE_BITS{1'b0}};
      sum_reference      <= {SCALE_BITS{1'b0}};
      sum_shift          <= {ACQ_SUM_SHIFT_BITS{1'b0}};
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
      if (power_saturated || sum_saturated) begin
        job_saturated <= 1'b1;
      end

      case (state)
        ST_CHECK: begin
          job_status <= check_status;
          segment <= {SEGMENT_BITS{1'b0}};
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
          if (!job_aided) begin
            segment <= {SEGMENT_BITS{1'b0}};
          end
          bin_rate <= first_rate;
          code_scale <= fft_exponent + {{(SCALE_BITS - ACQ_CODE_SHIFT_BITS) {1'b0}}, spec_code_shift};
        end
        ST_FORWARD: begin
          if (fft_done) begin
            sum_reference <= sum_reference_next;
            sum_shift     <= product_gap;
          end
        end
        ST_SUM: begin
          if (state_next != ST_SUM) begin
            if (!last_bin) begin
              bin      <= bin + 1'b1;
              bin_rate <= bin_rate + spacing_rate;
            end else if (!last_segment) begin
              segment <= segment + 1'b1;
            end else begin
              segment <= {SEGMENT_BITS{1'b0}};
              bin     <= {ACQ_BINS_BITS{1'b0}};
            end
          end
        end
        ST_SUM_LOAD: begin
          forward_exponent <= sum_reference + {{(SCALE_BITS - ACQ_SUM_SCALE_BITS) {1'b0}}, sum_scale};
        end
        ST_INVERSE: begin
          if (fft_done) begin
            reference_exponent <= reference_next;
            acc_pending        <= !job_aided;
            acc_first          <= segment == 0;
            acc_final          <= last_segment || job_aided;
            acc_shift          <= shift_next;
            if (job_aided) begin
              bin <= bin + 1'b1;
            end else if (!last_segment) begin
              segment <= segment + 1'b1;
            end else begin
              segment  <= {SEGMENT_BITS{1'b0}};
              bin      <= bin + 1'b1;
              bin_rate <= bin_rate + spacing_rate;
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
      if (state == ST_FORWARD && fft_done && !job_aided) begin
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
  wire searching = (state >= ST_REPLICA && state <= ST_FINISH) || state >= ST_PHASE;
  wire [WORD_BITS-1:0] status_word = {
    15'd0, last_source, last_job, last_status, 1'b0, searching, snap_capturing, slot_full
  };

  assign acq_reg_done = req_valid_s1;

  always @(*) begin
    acq_reg_error     = 1'b0;
    acq_reg_read_data = {WORD_BITS{1'b0}};
    if (req_valid_s1) begin
      if (is_job) begin
        if (!req_write_s1 && stage_written[job_word]) acq_reg_read_data = stage_word;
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
