// Time base, PPS, event stamps and measurement latch.
module ml_time (
    clk,
    rst_n,
    time_reg_request,
    ureg_write,
    ureg_address,
    ureg_write_data,
    time_reg_done,
    time_reg_error,
    time_reg_read_data,
    event_in,
    pps,
    track_valid,
    track_index,
    sched_pass_start,
    latch_armed,
    latch_block,
    latch_position,
    capture_valid,
    capture_channel,
    capture_generation,
    capture_data,
    meas_record_valid,
    meas_record_beat,
    meas_record_data,
    meas_record_ready,
    time_irq_event
);

  `include "ml_sizes.vh"
  `include "ml_regs.vh"
  `include "ml_time.vh"

  input wire clk;
  input wire rst_n;

  // UNIT REGISTER BUS
  input wire time_reg_request;
  input wire ureg_write;
  input wire [ML_AXIL_ADDR_BITS-1:0] ureg_address;
  input wire [ML_AXIL_DATA_BITS-1:0] ureg_write_data;
  output reg time_reg_done;
  output reg time_reg_error;
  output reg [ML_AXIL_DATA_BITS-1:0] time_reg_read_data;

  // PINS
  input wire event_in;
  output wire pps;

  // TIMING
  input wire track_valid;
  input wire [ML_INDEX_BITS-1:0] track_index;
  input wire sched_pass_start;

  // LATCH BROADCAST
  output wire latch_armed;
  output wire [ML_INDEX_BITS-1:0] latch_block;
  output wire [ML_BLOCK_SAMPLE_BITS-1:0] latch_position;

  // CAPTURES, BAND B AT SLICE B
  input wire [ML_BANDS-1:0] capture_valid;
  input wire [ML_BANDS*ML_CHANNEL_BITS-1:0] capture_channel;
  input wire [ML_BANDS*ML_GENERATION_BITS-1:0] capture_generation;
  input wire [ML_BANDS*CAPTURE_BITS-1:0] capture_data;

  // MEASUREMENT RING
  output wire meas_record_valid;
  output wire [ML_RECORD_BEAT_BITS-1:0] meas_record_beat;
  output wire [ML_BEAT_BITS-1:0] meas_record_data;
  input wire meas_record_ready;

  // INTERRUPTS
  output reg [TIME_IRQ_BITS-1:0] time_irq_event;

  localparam integer EVENT_COUNT_BITS = TIME_EVENT_COUNT_BITS;
  localparam integer LATCH_COUNT_BITS = 16;
  localparam [7:0] TIME_PAGE = REG_TIME_BASE[15:8];
  localparam [TIME_CYCLE_BITS-1:0] CYCLE_LIMIT = TIME_CYCLE_LAST;
  localparam integer IRQ_LATCH = 0;
  localparam integer IRQ_EVENT = 1;

  // REQUEST DECODE
  wire [7:0] offset = ureg_address[7:0];
  wire in_page = ureg_address[15:8] == TIME_PAGE;
  wire write_request = time_reg_request && ureg_write && in_page;
  wire unused_address = &{1'b0, ureg_address[1:0]};

  wire [TIME_CYCLE_BITS-1:0] data_cycle = ureg_write_data[TIME_CYCLE_BITS-1:0];
  wire [PPS_PERIOD_SAMPLE_BITS-1:0] data_period_samples =
      ureg_write_data[PPS_PERIOD_SAMPLE_BITS-1:0];
  wire [TIME_CYCLE_BITS-1:0] data_period_cycles =
      ureg_write_data[PPS_PERIOD_CYCLE_LSB+:TIME_CYCLE_BITS];
  wire data_frame_legal = ureg_write_data < {7'd0, FRAME_SAMPLES};
  wire data_cycle_legal = data_cycle <= CYCLE_LIMIT;
  wire data_period_legal = data_period_cycles <= CYCLE_LIMIT &&
      data_period_samples >= PPS_PERIOD_MIN;
  wire data_block_legal = ureg_write_data[ML_INDEX_BITS-1:TIME_BLOCK_BITS] == 9'd0;
  wire data_arm = ureg_write_data[LATCH_CTRL_ARM_BIT];
  wire data_cancel = ureg_write_data[LATCH_CTRL_CANCEL_BIT];

  // LATCH STATE
  reg [LATCH_STATE_BITS-1:0] latch_state;
  reg [TIME_BLOCK_BITS-1:0] latch_block_q;
  reg [ML_BLOCK_SAMPLE_BITS-1:0] latch_position_q;
  reg latch_missed;
  reg [LATCH_COUNT_BITS-1:0] latch_count;
  wire latch_idle = latch_state == LATCH_IDLE;

  // WRITE CHECKS
  reg write_legal;

  always @(*) begin
    case (offset)
      FRAME_SET_SAMPLE_OFFSET, PPS_CTRL_OFFSET, PPS_NEXT_SAMPLE_OFFSET, PPS_WIDTH_OFFSET,
          EVENT_CTRL_OFFSET:
      write_legal = 1'b1;
      FRAME_SET_PHASE_OFFSET: write_legal = data_frame_legal;
      PPS_NEXT_CYCLE_OFFSET: write_legal = data_cycle_legal;
      PPS_PERIOD_OFFSET: write_legal = data_period_legal;
      LATCH_BLOCK_OFFSET: write_legal = latch_idle && data_block_legal;
      LATCH_POSITION_OFFSET: write_legal = latch_idle;
      LATCH_CTRL_OFFSET: write_legal = !(data_arm && data_cancel) && (!data_arm || latch_idle);
      TIME_SAMPLE_OFFSET, TIME_CYCLE_OFFSET, TIME_FRAME_OFFSET, TIME_STATUS_OFFSET,
          EVENT_COUNT_OFFSET, EVENT_SAMPLE_OFFSET, EVENT_CYCLE_OFFSET, LATCH_STATUS_OFFSET:
      write_legal = 1'b1;
      default: write_legal = 1'b0;
    endcase
  end

  wire write_ok = write_request && write_legal;
  wire write_frame_sample = write_ok && offset == FRAME_SET_SAMPLE_OFFSET;
  wire write_frame_phase = write_ok && offset == FRAME_SET_PHASE_OFFSET;
  wire write_pps_ctrl = write_ok && offset == PPS_CTRL_OFFSET;
  wire write_pps_next_sample = write_ok && offset == PPS_NEXT_SAMPLE_OFFSET;
  wire write_pps_next_cycle = write_ok && offset == PPS_NEXT_CYCLE_OFFSET;
  wire write_pps_period = write_ok && offset == PPS_PERIOD_OFFSET;
  wire write_pps_width = write_ok && offset == PPS_WIDTH_OFFSET;
  wire write_event_ctrl = write_ok && offset == EVENT_CTRL_OFFSET;
  wire write_latch_block = write_ok && offset == LATCH_BLOCK_OFFSET;
  wire write_latch_position = write_ok && offset == LATCH_POSITION_OFFSET;
  wire write_arm = write_ok && offset == LATCH_CTRL_OFFSET && data_arm;
  wire write_cancel = write_ok && offset == LATCH_CTRL_OFFSET && data_cancel;

  // TIME BASE
  wire [ML_INDEX_BITS-1:0] time_sample;
  wire [TIME_CYCLE_BITS-1:0] time_cycle;
  wire [FRAME_BITS-1:0] time_frame;
  wire [ML_INDEX_BITS-1:0] frame_set_sample;
  wire [FRAME_BITS-1:0] frame_set_phase;
  wire frame_armed;
  wire frame_missed;
  wire pps_enable;
  wire [ML_INDEX_BITS-1:0] pps_next_sample;
  wire [TIME_CYCLE_BITS-1:0] pps_next_cycle;
  wire [PPS_PERIOD_SAMPLE_BITS-1:0] pps_period_samples;
  wire [TIME_CYCLE_BITS-1:0] pps_period_cycles;
  wire [PPS_WIDTH_BITS-1:0] pps_width;
  wire pps_missed;

  ml_time_base u_base (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .track_valid               (track_valid),
      .track_index               (track_index),
      .base_write_data           (ureg_write_data),
      .base_write_frame_sample   (write_frame_sample),
      .base_write_frame_phase    (write_frame_phase),
      .base_write_pps_ctrl       (write_pps_ctrl),
      .base_write_pps_next_sample(write_pps_next_sample),
      .base_write_pps_next_cycle (write_pps_next_cycle),
      .base_write_pps_period     (write_pps_period),
      .base_write_pps_width      (write_pps_width),
      .time_sample               (time_sample),
      .time_cycle                (time_cycle),
      .time_frame                (time_frame),
      .frame_set_sample          (frame_set_sample),
      .frame_set_phase           (frame_set_phase),
      .frame_armed               (frame_armed),
      .frame_missed              (frame_missed),
      .pps_enable                (pps_enable),
      .pps_next_sample           (pps_next_sample),
      .pps_next_cycle            (pps_next_cycle),
      .pps_period_samples        (pps_period_samples),
      .pps_period_cycles         (pps_period_cycles),
      .pps_width                 (pps_width),
      .pps_missed                (pps_missed),
      .pps                       (pps)
  );

  // EVENT DETECT
  wire event_level;
  reg  event_level_q;
  reg  event_enable;
  reg  event_falling;

  ml_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_event_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_in (event_in),
      .sync_out(event_level)
  );

  wire event_change = event_level != event_level_q;
  wire event_detect = event_enable && event_change && (event_level != event_falling);

  // EVENT SLOT
  reg [EVENT_COUNT_BITS-1:0] event_count;
  reg [EVENT_COUNT_BITS-1:0] event_drops;
  reg event_full;
  reg [ML_INDEX_BITS-1:0] event_sample;
  reg [TIME_CYCLE_BITS-1:0] event_cycle;
  reg [EVENT_COUNT_BITS-1:0] event_slot_count;
  wire event_sent;
  wire event_take = event_detect && !event_full;
  wire [EVENT_COUNT_BITS-1:0] event_count_next = event_count + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_level_q <= 1'b0;
      event_enable <= 1'b0;
      event_falling <= 1'b0;
      event_count <= {EVENT_COUNT_BITS{1'b0}};
      event_drops <= {EVENT_COUNT_BITS{1'b0}};
      event_full <= 1'b0;
      event_sample <= {ML_INDEX_BITS{1'b0}};
      event_cycle <= {TIME_CYCLE_BITS{1'b0}};
      event_slot_count <= {EVENT_COUNT_BITS{1'b0}};
    end else begin
      event_level_q <= event_level;
      if (write_event_ctrl) begin
        event_enable  <= ureg_write_data[EVENT_CTRL_ENABLE_BIT];
        event_falling <= ureg_write_data[EVENT_CTRL_FALLING_BIT];
      end

      if (event_detect) begin
        event_count <= event_count_next;
      end
      if (event_detect && event_full && !(&event_drops)) begin
        event_drops <= event_drops + 1'b1;
      end

      if (event_take) begin
        event_full <= 1'b1;
        event_sample <= time_sample;
        event_cycle <= time_cycle;
        event_slot_count <= event_count_next;
      end else if (event_sent) begin
        event_full <= 1'b0;
      end
    end
  end

  // LATCH
  // The pass block is the block of the newest tracking sample, because a pass
  // starts a few cycles after the last sample of its block.
  wire [TIME_BLOCK_BITS-1:0] pass_block = time_sample[ML_INDEX_BITS-1:ML_BLOCK_SAMPLE_BITS];
  wire [TIME_BLOCK_BITS-1:0] latch_distance = pass_block - latch_block_q;
  wire latch_due = latch_distance == {TIME_BLOCK_BITS{1'b0}};
  wire latch_past = !latch_due && !latch_distance[TIME_BLOCK_BITS-1];
  wire latch_decide = sched_pass_start && latch_state == LATCH_ARMED && !write_cancel;
  wire latch_miss = latch_decide && latch_past;
  wire latch_write = sched_pass_start && latch_state == LATCH_CAPTURE;
  wire latch_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latch_state <= LATCH_IDLE;
      latch_block_q <= {TIME_BLOCK_BITS{1'b0}};
      latch_position_q <= {ML_BLOCK_SAMPLE_BITS{1'b0}};
      latch_missed <= 1'b0;
      latch_count <= {LATCH_COUNT_BITS{1'b0}};
    end else begin
      if (write_latch_block) begin
        latch_block_q <= ureg_write_data[TIME_BLOCK_BITS-1:0];
      end
      if (write_latch_position) begin
        latch_position_q <= ureg_write_data[ML_BLOCK_SAMPLE_BITS-1:0];
      end

      case (latch_state)
        LATCH_IDLE: begin
          if (write_arm) begin
            latch_state  <= LATCH_ARMED;
            latch_missed <= 1'b0;
          end
        end
        LATCH_ARMED: begin
          if (write_cancel) begin
            latch_state <= LATCH_IDLE;
          end else if (latch_decide && latch_due) begin
            latch_state <= LATCH_CAPTURE;
          end else if (latch_miss) begin
            latch_state  <= LATCH_IDLE;
            latch_missed <= 1'b1;
          end
        end
        LATCH_CAPTURE: begin
          if (latch_write) begin
            latch_state <= LATCH_WRITE;
          end
        end
        default: begin
          if (latch_done) begin
            latch_state <= LATCH_IDLE;
            latch_count <= latch_count + 1'b1;
          end
        end
      endcase
    end
  end

  assign latch_armed = latch_state == LATCH_CAPTURE;
  assign latch_block = {{(ML_INDEX_BITS - TIME_BLOCK_BITS) {1'b0}}, latch_block_q};
  assign latch_position = latch_position_q;

  // RECORDS
  ml_time_record u_record (
      .clk                (clk),
      .rst_n              (rst_n),
      .record_capture     (latch_armed),
      .capture_valid      (capture_valid),
      .capture_channel    (capture_channel),
      .capture_generation (capture_generation),
      .capture_data       (capture_data),
      .record_start       (latch_write),
      .record_block       (latch_block_q),
      .record_position    (latch_position_q),
      .record_latch_done  (latch_done),
      .record_event_full  (event_full),
      .record_event_sample(event_sample),
      .record_event_cycle (event_cycle),
      .record_event_count (event_slot_count),
      .record_event_sent  (event_sent),
      .meas_record_valid  (meas_record_valid),
      .meas_record_beat   (meas_record_beat),
      .meas_record_data   (meas_record_data),
      .meas_record_ready  (meas_record_ready)
  );

  // INTERRUPT EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_irq_event <= 2'b00;
    end else begin
      time_irq_event[IRQ_LATCH] <= latch_miss || latch_done;
      time_irq_event[IRQ_EVENT] <= event_take;
    end
  end

  // READ DATA
  reg [ML_AXIL_DATA_BITS-1:0] read_word;
  reg read_known;

  always @(*) begin
    read_word  = {ML_AXIL_DATA_BITS{1'b0}};
    read_known = 1'b1;
    case (offset)
      TIME_SAMPLE_OFFSET: read_word = time_sample;
      TIME_CYCLE_OFFSET: read_word[TIME_CYCLE_BITS-1:0] = time_cycle;
      TIME_FRAME_OFFSET: read_word[FRAME_BITS-1:0] = time_frame;
      TIME_STATUS_OFFSET: begin
        read_word[TIME_STATUS_FRAME_ARMED_BIT]  = frame_armed;
        read_word[TIME_STATUS_FRAME_MISSED_BIT] = frame_missed;
        read_word[TIME_STATUS_PPS_MISSED_BIT]   = pps_missed;
      end
      FRAME_SET_SAMPLE_OFFSET: read_word = frame_set_sample;
      FRAME_SET_PHASE_OFFSET: read_word[FRAME_BITS-1:0] = frame_set_phase;
      PPS_CTRL_OFFSET: read_word[0] = pps_enable;
      PPS_NEXT_SAMPLE_OFFSET: read_word = pps_next_sample;
      PPS_NEXT_CYCLE_OFFSET: read_word[TIME_CYCLE_BITS-1:0] = pps_next_cycle;
      PPS_PERIOD_OFFSET: begin
        read_word[PPS_PERIOD_SAMPLE_BITS-1:0] = pps_period_samples;
        read_word[PPS_PERIOD_CYCLE_LSB+:TIME_CYCLE_BITS] = pps_period_cycles;
      end
      PPS_WIDTH_OFFSET: read_word[PPS_WIDTH_BITS-1:0] = pps_width;
      EVENT_CTRL_OFFSET: begin
        read_word[EVENT_CTRL_ENABLE_BIT]  = event_enable;
        read_word[EVENT_CTRL_FALLING_BIT] = event_falling;
      end
      EVENT_COUNT_OFFSET: read_word = {event_drops, event_count};
      EVENT_SAMPLE_OFFSET: read_word = event_sample;
      EVENT_CYCLE_OFFSET: begin
        read_word[TIME_CYCLE_BITS-1:0] = event_cycle;
        read_word[EVENT_CYCLE_COUNT_LSB+:EVENT_COUNT_BITS] = event_slot_count;
      end
      LATCH_BLOCK_OFFSET: read_word[TIME_BLOCK_BITS-1:0] = latch_block_q;
      LATCH_POSITION_OFFSET: read_word[ML_BLOCK_SAMPLE_BITS-1:0] = latch_position_q;
      LATCH_CTRL_OFFSET: read_word = {ML_AXIL_DATA_BITS{1'b0}};
      LATCH_STATUS_OFFSET: begin
        read_word[LATCH_STATE_BITS-1:0] = latch_state;
        read_word[LATCH_STATUS_MISSED_BIT] = latch_missed;
        read_word[LATCH_STATUS_COUNT_LSB+:LATCH_COUNT_BITS] = latch_count;
      end
      default: read_known = 1'b0;
    endcase
  end

  // RESPONSE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_reg_done <= 1'b0;
      time_reg_error <= 1'b0;
      time_reg_read_data <= {ML_AXIL_DATA_BITS{1'b0}};
    end else begin
      time_reg_done <= time_reg_request;
      time_reg_error <= time_reg_request && (!in_page || (ureg_write ? !write_legal : !read_known));
      time_reg_read_data <= time_reg_request && !ureg_write && in_page && read_known ?
          read_word : {ML_AXIL_DATA_BITS{1'b0}};
    end
  end

endmodule
