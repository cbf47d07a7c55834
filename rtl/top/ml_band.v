// One band: front end, scheduler, engine and slew engine.
module ml_band #(
    parameter integer BAND = 0
) (
    input  wire         clk,
    input  wire         rst_n,
    // SHARED INPUT SLOT
    input  wire [  3:0] fe_slot_phase,
    input  wire         fe_input_valid,
    input  wire [  7:0] fe_input_sample,
    input  wire         fe_input_gap,
    input  wire [ 31:0] fe_input_index,
    // FRONT-END SETTINGS
    input  wire         cfg_dc_enable,
    input  wire [  3:0] cfg_dc_shift,
    input  wire [  7:0] cfg_gain,
    input  wire [863:0] profile_bus,
    // HOST COMMANDS
    input  wire         host_cmd_valid,
    output wire         host_cmd_ready,
    input  wire [115:0] host_cmd_data,
    output wire         host_result_valid,
    output wire [ 44:0] host_result_data,
    // LOOP COMMANDS
    input  wire         loop_cmd_valid,
    output wire         loop_cmd_ready,
    input  wire [115:0] loop_cmd_data,
    output wire         loop_result_valid,
    output wire [ 44:0] loop_result_data,
    // STATUS
    input  wire [  4:0] status_channel,
    output wire [ 31:0] status_word,
    output wire [ 31:0] sched_cmd_status,
    output wire [ 31:0] sched_reject_count,
    output wire [ 31:0] sched_overrun_count,
    output wire [ 31:0] sched_stale_count,
    output wire         sched_reject_event,
    output wire         sched_overrun_event,
    output wire         sched_pass_start,
    // DUMPS
    output wire         dump_valid,
    output wire [  1:0] dump_beat,
    output wire [127:0] dump_data,
    output wire         dump_raw_log
);

  `include "ml_sizes.vh"

  // TRACKING SAMPLES
  wire                            track_valid;
  wire [      ML_SAMPLE_BITS-1:0] track_sample;
  wire [       ML_INDEX_BITS-1:0] track_index;

  // ENGINE PORT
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
      .clk            (clk),
      .rst_n          (rst_n),
      .fe_slot_phase  (fe_slot_phase),
      .fe_input_valid (fe_input_valid),
      .fe_input_sample(fe_input_sample),
      .fe_input_gap   (fe_input_gap),
      .fe_input_index (fe_input_index),
      .cfg_dc_enable  (cfg_dc_enable),
      .cfg_dc_shift   (cfg_dc_shift),
      .cfg_gain       (cfg_gain),
      .track_valid    (track_valid),
      .track_sample   (track_sample),
      .track_index    (track_index)
  );

  // SCHEDULER
  ml_sched #(
      .BAND(BAND)
  ) u_sched (
      .clk                (clk),
      .rst_n              (rst_n),
      .track_valid        (track_valid),
      .track_sample       (track_sample),
      .track_index        (track_index),
      .profile_bus        (profile_bus),
      .host_cmd_valid     (host_cmd_valid),
      .host_cmd_ready     (host_cmd_ready),
      .host_cmd_data      (host_cmd_data),
      .host_result_valid  (host_result_valid),
      .host_result_data   (host_result_data),
      .loop_cmd_valid     (loop_cmd_valid),
      .loop_cmd_ready     (loop_cmd_ready),
      .loop_cmd_data      (loop_cmd_data),
      .loop_result_valid  (loop_result_valid),
      .loop_result_data   (loop_result_data),
      .status_channel     (status_channel),
      .status_word        (status_word),
      .sched_cmd_status   (sched_cmd_status),
      .sched_reject_count (sched_reject_count),
      .sched_overrun_count(sched_overrun_count),
      .sched_stale_count  (sched_stale_count),
      .sched_reject_event (sched_reject_event),
      .sched_overrun_event(sched_overrun_event),
      .sched_pass_start   (sched_pass_start),
      .sched_hold         (1'b0),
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
      .slew_load_valid    (slew_load_valid),
      .slew_load_index    (slew_load_index),
      .slew_load_data     (slew_load_data),
      .slew_start         (slew_start),
      .slew_init          (slew_init),
      .slew_channel       (slew_channel),
      .slew_count         (slew_count),
      .slew_args          (slew_args),
      .slew_busy          (slew_busy),
      .slew_done          (slew_done),
      .slew_store_request (slew_store_request),
      .slew_store_index   (slew_store_index),
      .slew_store_data    (slew_store_data)
  );

  // ENGINE
  ml_corr #(
      .BAND(BAND)
  ) u_corr (
      .clk              (clk),
      .rst_n            (rst_n),
      .profile_bus      (profile_bus),
      .eng_slot_start   (eng_slot_start),
      .eng_channel      (eng_channel),
      .eng_block        (eng_block),
      .eng_generation   (eng_generation),
      .eng_activate     (eng_activate),
      .eng_pending      (eng_pending),
      .eng_replaced     (eng_replaced),
      .eng_overrun      (eng_overrun),
      .eng_load_valid   (eng_load_valid),
      .eng_load_index   (eng_load_index),
      .eng_load_data    (eng_load_data),
      .eng_sample_valid (eng_sample_valid),
      .eng_sample_data  (eng_sample_data),
      .eng_sample_index (eng_sample_index),
      .eng_sample_last  (eng_sample_last),
      .eng_drained      (eng_drained),
      .eng_store_request(eng_store_request),
      .eng_store_index  (eng_store_index),
      .eng_store_data   (eng_store_data),
      .eng_promoted     (eng_promoted),
      .dump_valid       (dump_valid),
      .dump_beat        (dump_beat),
      .dump_data        (dump_data),
      .dump_raw_log     (dump_raw_log)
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
