// One band: front end, scheduler, engine and slew engine.
module ml_band #(
    parameter integer BAND = 0
) (
    clk,
    rst_n,
    fe_slot_phase,
    fe_input_valid,
    fe_input_sample,
    fe_input_gap,
    fe_input_index,
    cfg_dc_enable,
    cfg_dc_shift,
    cfg_gain,
    profile_bus,
    cfg_apply,
    fe_reg_request,
    ureg_write,
    ureg_address,
    ureg_write_data,
    fe_reg_done,
    fe_reg_error,
    fe_reg_read_data,
    fe_irq_event,
    table_reg_request,
    table_reg_done,
    table_reg_error,
    table_reg_read_data,
    track_valid,
    track_sample,
    track_index,
    acq_valid,
    acq_sample,
    acq_index,
    host_cmd_valid,
    host_cmd_ready,
    host_cmd_data,
    host_result_valid,
    host_result_data,
    loop_cmd_valid,
    loop_cmd_ready,
    loop_cmd_data,
    loop_result_valid,
    loop_result_data,
    status_channel,
    status_word,
    sched_cmd_status,
    sched_reject_count,
    sched_overrun_count,
    sched_stale_count,
    sched_reject_event,
    sched_overrun_event,
    sched_pass_start,
    sched_entry_late_event,
    chan_event_valid,
    chan_event_channel,
    chan_event_generation,
    dump_valid,
    dump_beat,
    dump_data,
    dump_raw_log,
    latch_armed,
    latch_block,
    latch_position,
    capture_valid,
    capture_channel,
    capture_generation,
    capture_data
);

  `include "ml_sizes.vh"
  `include "ml_regs.vh"
  `include "ml_cmd.vh"
  `include "ml_profile.vh"
  `include "ml_fe.vh"

  input wire clk;
  input wire rst_n;

  // SHARED INPUT SLOT
  input wire [ML_SLOT_PHASE_BITS-1:0] fe_slot_phase;
  input wire fe_input_valid;
  input wire [ML_SAMPLE_BITS-1:0] fe_input_sample;
  input wire fe_input_gap;
  input wire [ML_INDEX_BITS-1:0] fe_input_index;

  // FRONT-END SETTINGS
  input wire cfg_dc_enable;
  input wire [FE_DC_SHIFT_BITS-1:0] cfg_dc_shift;
  input wire [FE_GAIN_BITS-1:0] cfg_gain;
  input wire [ML_PROFILES*PBUS_BITS-1:0] profile_bus;
  input wire cfg_apply;

  // FRONT-END UNIT PAGE
  input wire fe_reg_request;
  input wire ureg_write;
  input wire [ML_AXIL_ADDR_BITS-1:0] ureg_address;
  input wire [ML_AXIL_DATA_BITS-1:0] ureg_write_data;
  output wire fe_reg_done;
  output wire fe_reg_error;
  output wire [ML_AXIL_DATA_BITS-1:0] fe_reg_read_data;
  output wire fe_irq_event;

  // TABLE PAGE, SERVED BY THE L1 BAND
  input wire table_reg_request;
  output wire table_reg_done;
  output wire table_reg_error;
  output wire [ML_AXIL_DATA_BITS-1:0] table_reg_read_data;

  // ACQUISITION STREAMS
  output wire track_valid;
  output wire [ML_SAMPLE_BITS-1:0] track_sample;
  output wire [ML_INDEX_BITS-1:0] track_index;
  output wire acq_valid;
  output wire [ML_SAMPLE_BITS-1:0] acq_sample;
  output wire [ML_INDEX_BITS-1:0] acq_index;

  // HOST COMMANDS
  input wire host_cmd_valid;
  output wire host_cmd_ready;
  input wire [CMD_BITS-1:0] host_cmd_data;
  output wire host_result_valid;
  output wire [RESULT_BITS-1:0] host_result_data;

  // LOOP COMMANDS
  input wire loop_cmd_valid;
  output wire loop_cmd_ready;
  input wire [CMD_BITS-1:0] loop_cmd_data;
  output wire loop_result_valid;
  output wire [RESULT_BITS-1:0] loop_result_data;

  // STATUS
  input wire [ML_CHANNEL_BITS-1:0] status_channel;
  output wire [ML_AXIL_DATA_BITS-1:0] status_word;
  output wire [ML_AXIL_DATA_BITS-1:0] sched_cmd_status;
  output wire [ML_AXIL_DATA_BITS-1:0] sched_reject_count;
  output wire [ML_AXIL_DATA_BITS-1:0] sched_overrun_count;
  output wire [ML_AXIL_DATA_BITS-1:0] sched_stale_count;
  output wire sched_reject_event;
  output wire sched_overrun_event;
  output wire sched_pass_start;
  output wire sched_entry_late_event;
  output wire chan_event_valid;
  output wire [ML_CHANNEL_BITS-1:0] chan_event_channel;
  output wire [ML_GENERATION_BITS-1:0] chan_event_generation;

  // DUMPS
  output wire dump_valid;
  output wire [ML_RECORD_BEAT_BITS-1:0] dump_beat;
  output wire [ML_BEAT_BITS-1:0] dump_data;
  output wire dump_raw_log;

  // MEASUREMENT LATCH
  input wire latch_armed;
  input wire [ML_INDEX_BITS-1:0] latch_block;
  input wire [ML_BLOCK_SAMPLE_BITS-1:0] latch_position;
  output wire capture_valid;
  output wire [ML_CHANNEL_BITS-1:0] capture_channel;
  output wire [ML_GENERATION_BITS-1:0] capture_generation;
  output wire [CAPTURE_BITS-1:0] capture_data;

  localparam integer TABLE = BAND == ML_BAND_L1 ? 1 : 0;

  // ENGINE PORT
  wire                            sched_weil_busy;
  wire                            eng_slot_start;
  wire [     ML_CHANNEL_BITS-1:0] eng_channel;
  wire [       ML_INDEX_BITS-1:0] eng_block;
  wire [  ML_GENERATION_BITS-1:0] eng_generation;
  wire                            eng_activate;
  wire                            eng_pending;
  wire                            eng_replaced;
  wire                            eng_overrun;
  wire                            eng_load_valid;
  wire [   ML_CTX_INDEX_BITS-1:0] eng_load_index;
  wire [    ML_CTX_WORD_BITS-1:0] eng_load_data;
  wire                            eng_sample_valid;
  wire [      ML_SAMPLE_BITS-1:0] eng_sample_data;
  wire [ML_BLOCK_SAMPLE_BITS-1:0] eng_sample_index;
  wire                            eng_sample_last;
  wire                            eng_drained;
  wire                            eng_store_request;
  wire [   ML_CTX_INDEX_BITS-1:0] eng_store_index;
  wire [    ML_CTX_WORD_BITS-1:0] eng_store_data;
  wire                            eng_promoted;

  // SLEW PORT
  wire                            slew_load_valid;
  wire [   ML_CTX_INDEX_BITS-1:0] slew_load_index;
  wire [    ML_CTX_WORD_BITS-1:0] slew_load_data;
  wire                            slew_start;
  wire                            slew_init;
  wire [     ML_CHANNEL_BITS-1:0] slew_channel;
  wire [        ML_SLEW_BITS-1:0] slew_count;
  wire [                    95:0] slew_args;
  wire                            slew_busy;
  wire                            slew_done;
  wire                            slew_store_request;
  wire [   ML_CTX_INDEX_BITS-1:0] slew_store_index;
  wire [    ML_CTX_WORD_BITS-1:0] slew_store_data;

  // FRONT END
  ml_fe u_fe (
      .clk             (clk),
      .rst_n           (rst_n),
      .fe_slot_phase   (fe_slot_phase),
      .fe_input_valid  (fe_input_valid),
      .fe_input_sample (fe_input_sample),
      .fe_input_gap    (fe_input_gap),
      .fe_input_index  (fe_input_index),
      .cfg_dc_enable   (cfg_dc_enable),
      .cfg_dc_shift    (cfg_dc_shift),
      .cfg_gain        (cfg_gain),
      .track_valid     (track_valid),
      .track_sample    (track_sample),
      .track_index     (track_index),
      .fe_reg_request  (fe_reg_request),
      .ureg_write      (ureg_write),
      .ureg_address    (ureg_address),
      .ureg_write_data (ureg_write_data),
      .fe_reg_done     (fe_reg_done),
      .fe_reg_error    (fe_reg_error),
      .fe_reg_read_data(fe_reg_read_data),
      .cfg_apply       (cfg_apply),
      .acq_valid       (acq_valid),
      .acq_sample      (acq_sample),
      .acq_index       (acq_index),
      .fe_irq_event    (fe_irq_event)
  );

  // SCHEDULER
  ml_sched #(
      .BAND(BAND)
  ) u_sched (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .track_valid           (track_valid),
      .track_sample          (track_sample),
      .track_index           (track_index),
      .profile_bus           (profile_bus),
      .host_cmd_valid        (host_cmd_valid),
      .host_cmd_ready        (host_cmd_ready),
      .host_cmd_data         (host_cmd_data),
      .host_result_valid     (host_result_valid),
      .host_result_data      (host_result_data),
      .loop_cmd_valid        (loop_cmd_valid),
      .loop_cmd_ready        (loop_cmd_ready),
      .loop_cmd_data         (loop_cmd_data),
      .loop_result_valid     (loop_result_valid),
      .loop_result_data      (loop_result_data),
      .status_channel        (status_channel),
      .status_word           (status_word),
      .sched_cmd_status      (sched_cmd_status),
      .sched_reject_count    (sched_reject_count),
      .sched_overrun_count   (sched_overrun_count),
      .sched_stale_count     (sched_stale_count),
      .sched_reject_event    (sched_reject_event),
      .sched_overrun_event   (sched_overrun_event),
      .sched_pass_start      (sched_pass_start),
      .sched_weil_busy       (sched_weil_busy),
      .sched_entry_late_event(sched_entry_late_event),
      .sched_hold            (1'b0),
      .eng_slot_start        (eng_slot_start),
      .eng_channel           (eng_channel),
      .eng_block             (eng_block),
      .eng_generation        (eng_generation),
      .eng_activate          (eng_activate),
      .eng_pending           (eng_pending),
      .eng_replaced          (eng_replaced),
      .eng_overrun           (eng_overrun),
      .eng_load_valid        (eng_load_valid),
      .eng_load_index        (eng_load_index),
      .eng_load_data         (eng_load_data),
      .eng_sample_valid      (eng_sample_valid),
      .eng_sample_data       (eng_sample_data),
      .eng_sample_index      (eng_sample_index),
      .eng_sample_last       (eng_sample_last),
      .eng_drained           (eng_drained),
      .eng_store_request     (eng_store_request),
      .eng_store_index       (eng_store_index),
      .eng_store_data        (eng_store_data),
      .eng_promoted          (eng_promoted),
      .slew_load_valid       (slew_load_valid),
      .slew_load_index       (slew_load_index),
      .slew_load_data        (slew_load_data),
      .slew_start            (slew_start),
      .slew_init             (slew_init),
      .slew_channel          (slew_channel),
      .slew_count            (slew_count),
      .slew_args             (slew_args),
      .slew_busy             (slew_busy),
      .slew_done             (slew_done),
      .slew_store_request    (slew_store_request),
      .slew_store_index      (slew_store_index),
      .slew_store_data       (slew_store_data),
      .chan_event_valid      (chan_event_valid),
      .chan_event_channel    (chan_event_channel),
      .chan_event_generation (chan_event_generation)
  );

  // ENGINE
  ml_corr #(
      .BAND (BAND),
      .TABLE(TABLE)
  ) u_corr (
      .clk                (clk),
      .rst_n              (rst_n),
      .profile_bus        (profile_bus),
      .eng_slot_start     (eng_slot_start),
      .eng_channel        (eng_channel),
      .eng_block          (eng_block),
      .eng_generation     (eng_generation),
      .eng_activate       (eng_activate),
      .eng_pending        (eng_pending),
      .eng_replaced       (eng_replaced),
      .eng_overrun        (eng_overrun),
      .eng_load_valid     (eng_load_valid),
      .eng_load_index     (eng_load_index),
      .eng_load_data      (eng_load_data),
      .eng_sample_valid   (eng_sample_valid),
      .eng_sample_data    (eng_sample_data),
      .eng_sample_index   (eng_sample_index),
      .eng_sample_last    (eng_sample_last),
      .eng_drained        (eng_drained),
      .eng_store_request  (eng_store_request),
      .eng_store_index    (eng_store_index),
      .eng_store_data     (eng_store_data),
      .eng_promoted       (eng_promoted),
      .dump_valid         (dump_valid),
      .dump_beat          (dump_beat),
      .dump_data          (dump_data),
      .dump_raw_log       (dump_raw_log),
      .latch_armed        (latch_armed),
      .latch_block        (latch_block),
      .latch_position     (latch_position),
      .capture_valid      (capture_valid),
      .capture_channel    (capture_channel),
      .capture_generation (capture_generation),
      .capture_data       (capture_data),
      .table_reg_request  (table_reg_request),
      .ureg_write         (ureg_write),
      .ureg_address       (ureg_address),
      .ureg_write_data    (ureg_write_data),
      .table_reg_done     (table_reg_done),
      .table_reg_error    (table_reg_error),
      .table_reg_read_data(table_reg_read_data),
      .table_busy         (sched_weil_busy)
  );

  // SLEW ENGINE
  ml_cgen_slew #(
      .BAND(BAND)
  ) u_slew (
      .clk               (clk),
      .rst_n             (rst_n),
      .profile_bus       (profile_bus),
      .slew_load_valid   (slew_load_valid),
      .slew_load_index   (slew_load_index),
      .slew_load_data    (slew_load_data),
      .slew_start        (slew_start),
      .slew_init         (slew_init),
      .slew_channel      (slew_channel),
      .slew_count        (slew_count),
      .slew_args         (slew_args),
      .slew_busy         (slew_busy),
      .slew_done         (slew_done),
      .slew_store_request(slew_store_request),
      .slew_store_index  (slew_store_index),
      .slew_store_data   (slew_store_data)
  );

endmodule
