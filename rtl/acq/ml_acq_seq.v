// Acquisition job sequencer for C/A, aided CM and aided L5 searches.
module ml_acq_seq (
    clk,
    rst_n,
    slot_full,
    copy_active,
    job_band,
    job_mode,
    job_noncoherent,
    job_coherent,
    job_first_bin,
    job_spacing,
    job_bins,
    job_drift,
    job_start,
    profile_ms_chips,
    profile_arm_slots,
    snap_done,
    snap_late,
    snap_first_index,
    capture_cancel,
    read_quiet,
    load_valid_q,
    loads_complete,
    fft_done,
    fft_exponent,
    spec_busy,
    spec_code_shift,
    wipe_ready,
    power_busy,
    power_saturated,
    sum_busy,
    sum_saturated,
    sum_scale,
    peak_done,
    state,
    state_entry,
    job_aided,
    searching,
    slot_release,
    job_status,
    bin,
    segment,
    millisecond,
    slot_advance,
    slot_start_next,
    segment_start,
    snap_length,
    bin_rate,
    sum_shift,
    reference_exponent,
    acc_pending,
    acc_first,
    acc_final,
    acc_shift,
    job_saturated,
    record_beat,
    fft_start,
    fft_inverse
);

  `include "ml_sizes.vh"
  `include "ml_acq.vh"

  localparam integer SEGMENT_BITS = ACQ_NONCOHERENT_BITS;
  localparam integer EXP_SUM_BITS = ACQ_EXPONENT_BITS + 1;
  localparam integer SHIFT_BITS = 8;
  localparam integer LENGTH_BITS = ACQ_SNAP_INDEX_BITS;
  localparam integer LENGTH_BASE_COUNT = ACQ_FFT_POINTS - ACQ_SEGMENT_SAMPLES;
  localparam [LENGTH_BITS-1:0] LENGTH_BASE = LENGTH_BASE_COUNT[LENGTH_BITS-1:0];
  localparam integer SCALE_BITS = ACQ_EXPONENT_BITS;

  input wire clk;
  input wire rst_n;
  input wire slot_full;
  input wire copy_active;
  input wire [ML_BAND_BITS-1:0] job_band;
  input wire [ACQ_MODE_BITS-1:0] job_mode;
  input wire [ACQ_NONCOHERENT_BITS-1:0] job_noncoherent;
  input wire [ACQ_COHERENT_BITS-1:0] job_coherent;
  input wire [ACQ_FIRST_BIN_BITS-1:0] job_first_bin;
  input wire [ACQ_SPACING_BITS-1:0] job_spacing;
  input wire [ACQ_BINS_BITS-1:0] job_bins;
  input wire [ACQ_DRIFT_BITS-1:0] job_drift;
  input wire [ACQ_START_BITS-1:0] job_start;
  input wire [ML_MS_CHIP_BITS-1:0] profile_ms_chips;
  input wire [1:0] profile_arm_slots;
  input wire snap_done;
  input wire snap_late;
  input wire [ACQ_START_BITS-1:0] snap_first_index;
  input wire capture_cancel;
  input wire read_quiet;
  input wire load_valid_q;
  input wire loads_complete;
  input wire fft_done;
  input wire [ACQ_EXPONENT_BITS-1:0] fft_exponent;
  input wire spec_busy;
  input wire [ACQ_CODE_SHIFT_BITS-1:0] spec_code_shift;
  input wire wipe_ready;
  input wire power_busy;
  input wire power_saturated;
  input wire sum_busy;
  input wire sum_saturated;
  input wire [ACQ_SUM_SCALE_BITS-1:0] sum_scale;
  input wire peak_done;
  output reg [ACQ_STATE_BITS-1:0] state;
  output reg state_entry;
  output wire job_aided;
  output wire searching;
  output wire slot_release;
  output reg [ACQ_STATUS_BITS-1:0] job_status;
  output reg [ACQ_BINS_BITS-1:0] bin;
  output reg [SEGMENT_BITS-1:0] segment;
  output reg [ACQ_MS_BITS-1:0] millisecond;
  output wire slot_advance;
  output wire [ACQ_START_BITS-1:0] slot_start_next;
  output wire [LENGTH_BITS-1:0] segment_start;
  output wire [LENGTH_BITS-1:0] snap_length;
  output reg [ACQ_RATE_BITS-1:0] bin_rate;
  output reg [ACQ_SUM_SHIFT_BITS-1:0] sum_shift;
  output reg [EXP_SUM_BITS-1:0] reference_exponent;
  output reg acc_pending;
  output reg acc_first;
  output reg acc_final;
  output reg [SHIFT_BITS-1:0] acc_shift;
  output reg job_saturated;
  output reg [1:0] record_beat;
  output reg fft_start;
  output reg fft_inverse;

  // VALIDATION
  reg [ACQ_STATUS_BITS-1:0] check_status;

  assign job_aided = job_mode == ACQ_MODE_CM || job_mode == ACQ_MODE_L5;
  wire mode_band_bad = (job_mode == ACQ_MODE_CM && job_band != ML_BAND_L2[ML_BAND_BITS-1:0]) ||
      (job_mode == ACQ_MODE_L5 && job_band != ML_BAND_L5[ML_BAND_BITS-1:0]);
  wire [ACQ_BINS_BITS-1:0] bins_max = job_aided ? ACQ_AIDED_BINS_MAX[ACQ_BINS_BITS-1:0] :
      ACQ_BINS_MAX[ACQ_BINS_BITS-1:0];
  wire [ACQ_COHERENT_BITS-1:0] coherent_required = (job_mode == ACQ_MODE_CM) ?
      ACQ_CM_COHERENT[ACQ_COHERENT_BITS-1:0] : {{(ACQ_COHERENT_BITS - 1) {1'b0}}, 1'b1};
  wire [ACQ_NONCOHERENT_BITS-1:0] noncoherent_max = (job_mode == ACQ_MODE_CM) ?
      {{(ACQ_NONCOHERENT_BITS - 1) {1'b0}}, 1'b1} : (job_mode == ACQ_MODE_L5) ?
      ACQ_L5_NONCOHERENT_MAX[ACQ_NONCOHERENT_BITS-1:0] : ACQ_NONCOHERENT_MAX[ACQ_NONCOHERENT_BITS-1:0];
  wire noncoherent_bad = job_noncoherent == 0 || job_noncoherent > noncoherent_max;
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
  wire [SEGMENT_BITS-1:0] segment_count = (job_mode == ACQ_MODE_CM) ?
      ACQ_CM_SEGMENTS[SEGMENT_BITS-1:0] : (job_mode == ACQ_MODE_L5) ?
      ACQ_L5_SEGMENTS[SEGMENT_BITS-1:0] : job_noncoherent;
  assign segment_start = {segment, 11'd0} - {10'd0, segment, 1'b0};
  assign snap_length   = {segment_count, 11'd0} - {10'd0, segment_count, 1'b0} + LENGTH_BASE;

  // SEQUENCER STATE
  reg [ACQ_STATE_BITS-1:0] state_next;

  reg [ACQ_EXPONENT_BITS-1:0] forward_exponent;
  reg [SCALE_BITS-1:0] code_scale;  // code transform exponent plus quantizer shift
  reg [SCALE_BITS-1:0] sum_reference;


  // SEGMENT EXPONENT AND SHIFT
  wire [EXP_SUM_BITS-1:0] segment_exponent = {1'b0, forward_exponent} + {1'b0, fft_exponent};
  wire first_segment = bin == 0 && segment == 0 && millisecond == 0;
  wire [EXP_SUM_BITS-1:0] reference_next = first_segment ? segment_exponent : reference_exponent;
  wire [SHIFT_BITS-1:0] exponent_gap = {1'b0, segment_exponent} - {1'b0, reference_next};
  wire [SHIFT_BITS-1:0] shift_next = {exponent_gap[SHIFT_BITS-2:0], 1'b0} -
      ACQ_POWER_GUARD[SHIFT_BITS-1:0];
  wire last_segment = segment == segment_count - 1'b1;
  wire last_bin = bin == job_bins - 1'b1;
  wire bins_done = bin == job_bins;
  wire last_millisecond = millisecond == job_noncoherent[ACQ_MS_BITS-1:0] - 1'b1 || !job_aided;

  // NEXT MILLISECOND
  // Start s(n+1) = s(n) + 61,380 + floor((fraction + drift) / 32), the fraction
  // keeping (n x drift + 16) mod 32 so that the drift is rounded. Millisecond 0
  // starts from its captured index, which also covers a job with now set.
  localparam integer FRACTION_BITS = ACQ_DRIFT_BITS;
  localparam [FRACTION_BITS-1:0] FRACTION_HALF = 1 << (FRACTION_BITS - 1);
  reg [FRACTION_BITS-1:0] drift_fraction;
  wire [FRACTION_BITS:0] fraction_sum = {1'b0, drift_fraction} +
      {job_drift[ACQ_DRIFT_BITS-1], job_drift};
  wire fraction_high = fraction_sum[FRACTION_BITS] && !job_drift[ACQ_DRIFT_BITS-1];
  wire fraction_low = fraction_sum[FRACTION_BITS] && job_drift[ACQ_DRIFT_BITS-1];
  wire [ACQ_START_BITS-1:0] start_base = (millisecond == 0) ? snap_first_index : job_start;
  wire [ACQ_START_BITS-1:0] start_step = fraction_high ? ACQ_L5_SPACING[ACQ_START_BITS-1:0] + 1'b1 :
      fraction_low ? ACQ_L5_SPACING[ACQ_START_BITS-1:0] - 1'b1 : ACQ_L5_SPACING[ACQ_START_BITS-1:0];

  assign slot_advance    = state == ACQ_ST_NEXT_MS;
  assign slot_start_next = start_base + start_step;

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
      ACQ_ST_IDLE: if (slot_full && !copy_active) state_next = ACQ_ST_CHECK;
      ACQ_ST_CHECK: state_next = (check_status != ACQ_STATUS_OK) ? ACQ_ST_RECORD : ACQ_ST_CAPTURE;
      ACQ_ST_CAPTURE: begin
        if (snap_late || capture_cancel) state_next = ACQ_ST_RECORD;
        else if (snap_done) state_next = ACQ_ST_REPLICA;
      end
      ACQ_ST_REPLICA: if (loads_complete && !state_entry) state_next = ACQ_ST_CODE_FFT;
      ACQ_ST_CODE_FFT: if (fft_done) state_next = ACQ_ST_SCAN;
      ACQ_ST_SCAN: if (read_quiet && !state_entry) state_next = ACQ_ST_STORE;
      ACQ_ST_STORE: begin
        if (read_quiet && !spec_busy && !state_entry) state_next = job_aided ? ACQ_ST_PHASE : ACQ_ST_LOAD;
      end
      ACQ_ST_PHASE: if (wipe_ready && !state_entry) state_next = ACQ_ST_LOAD;
      ACQ_ST_LOAD: begin
        if (loads_complete && read_quiet && !power_busy && !state_entry) state_next = ACQ_ST_FORWARD;
      end
      ACQ_ST_FORWARD: if (fft_done) state_next = job_aided ? ACQ_ST_SUM : ACQ_ST_MULTIPLY;
      ACQ_ST_MULTIPLY: if (loads_complete && read_quiet && !state_entry) state_next = ACQ_ST_INVERSE;
      ACQ_ST_SUM: begin
        if (read_quiet && !spec_busy && !load_valid_q && !sum_busy && !state_entry) begin
          state_next = !last_bin ? ACQ_ST_PHASE : last_segment ? ACQ_ST_SUM_SCAN : ACQ_ST_REPLICA;
        end
      end
      ACQ_ST_SUM_SCAN: if (!sum_busy && !state_entry) state_next = ACQ_ST_SUM_LOAD;
      ACQ_ST_SUM_LOAD: if (loads_complete && !sum_busy && !state_entry) state_next = ACQ_ST_INVERSE;
      ACQ_ST_INVERSE: begin
        if (fft_done) begin
          state_next = (job_aided || (last_segment && last_bin)) ? ACQ_ST_LAST_ACC : ACQ_ST_LOAD;
        end
      end
      ACQ_ST_LAST_ACC: begin
        if (read_quiet && !power_busy && !state_entry) begin
          state_next = (job_aided && !bins_done) ? ACQ_ST_SUM_SCAN :
              last_millisecond ? ACQ_ST_FINISH : ACQ_ST_NEXT_MS;
        end
      end
      ACQ_ST_NEXT_MS: state_next = ACQ_ST_CAPTURE;
      ACQ_ST_FINISH: if (peak_done) state_next = ACQ_ST_RECORD;
      ACQ_ST_RECORD: if (record_beat == 2'd3) state_next = ACQ_ST_IDLE;
      default: state_next = ACQ_ST_IDLE;
    endcase
  end

  assign slot_release = state == ACQ_ST_RECORD && record_beat == 2'd3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state              <= ACQ_ST_IDLE;
      state_entry        <= 1'b0;
      job_status         <= ACQ_STATUS_OK;
      bin                <= {ACQ_BINS_BITS{1'b0}};
      segment            <= {SEGMENT_BITS{1'b0}};
      millisecond        <= {ACQ_MS_BITS{1'b0}};
      drift_fraction     <= {FRACTION_BITS{1'b0}};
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
        ACQ_ST_CHECK: begin
          job_status <= check_status;
          segment <= {SEGMENT_BITS{1'b0}};
          millisecond <= {ACQ_MS_BITS{1'b0}};
          drift_fraction <= FRACTION_HALF;
          reference_exponent <= {EXP_SUM_BITS{1'b0}};
          job_saturated <= 1'b0;
          acc_pending <= 1'b0;
          record_beat <= 2'd0;
        end
        ACQ_ST_CAPTURE: begin
          if (snap_late) job_status <= ACQ_STATUS_LATE;
          if (capture_cancel) job_status <= ACQ_STATUS_CANCELLED;
        end
        ACQ_ST_STORE: begin
          bin <= {ACQ_BINS_BITS{1'b0}};
          if (!job_aided) begin
            segment <= {SEGMENT_BITS{1'b0}};
          end
          bin_rate <= first_rate;
          code_scale <= fft_exponent + {{(SCALE_BITS - ACQ_CODE_SHIFT_BITS) {1'b0}}, spec_code_shift};
        end
        ACQ_ST_FORWARD: begin
          if (fft_done) begin
            sum_reference <= sum_reference_next;
            sum_shift     <= product_gap;
          end
        end
        ACQ_ST_SUM: begin
          if (state_next != ACQ_ST_SUM) begin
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
        ACQ_ST_SUM_LOAD: begin
          forward_exponent <= sum_reference + {{(SCALE_BITS - ACQ_SUM_SCALE_BITS) {1'b0}}, sum_scale};
        end
        ACQ_ST_INVERSE: begin
          if (fft_done) begin
            reference_exponent <= reference_next;
            acc_pending        <= !job_aided;
            acc_first          <= job_aided ? millisecond == 0 : segment == 0;
            acc_final          <= job_aided ? last_millisecond : last_segment;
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
        ACQ_ST_NEXT_MS: begin
          millisecond    <= millisecond + 1'b1;
          drift_fraction <= fraction_sum[FRACTION_BITS-1:0];
          bin            <= {ACQ_BINS_BITS{1'b0}};
        end
        ACQ_ST_RECORD: begin
          record_beat <= record_beat + 1'b1;
        end
        default: ;
      endcase

      // The start pulse leaves in the second cycle of a transform state, and
      // the states wait only for fft_done, so fft_busy is not needed.
      if ((state == ACQ_ST_CODE_FFT || state == ACQ_ST_FORWARD || state == ACQ_ST_INVERSE) && state_entry) begin
        fft_start   <= 1'b1;
        fft_inverse <= state == ACQ_ST_INVERSE;
      end
      if (state == ACQ_ST_FORWARD && fft_done && !job_aided) begin
        forward_exponent <= fft_exponent;
      end
    end
  end


  assign searching = (state >= ACQ_ST_REPLICA && state <= ACQ_ST_FINISH) || state >= ACQ_ST_PHASE;

  wire unused_gap = &{1'b0, exponent_gap[SHIFT_BITS-1]};



endmodule
