interface ml_sched_model_if (
    input logic clk,
    input logic rst_n
);
  // SAMPLES AND PROFILES
  logic                                                         track_valid;
  logic [                                                  7:0] track_sample;
  logic [                                                 31:0] track_index;
  logic [ml_model_pkg::ML_PROFILES*ml_model_pkg::PBUS_BITS-1:0] profile_bus;

  // COMMANDS AND RESULTS
  logic                                                         host_cmd_valid;
  logic                                                         host_cmd_ready;
  logic [                                                115:0] host_cmd_data;
  logic                                                         host_result_valid;
  logic [                                                 44:0] host_result_data;
  logic                                                         loop_cmd_valid;
  logic                                                         loop_cmd_ready;
  logic [                                                115:0] loop_cmd_data;
  logic                                                         loop_result_valid;
  logic [                                                 44:0] loop_result_data;

  // STATUS AND COUNTERS
  logic [                                                  4:0] status_channel;
  logic [                                                 31:0] status_word;
  logic [                                                 31:0] sched_cmd_status;
  logic [                                                 31:0] sched_reject_count;
  logic [                                                 31:0] sched_overrun_count;
  logic [                                                 31:0] sched_stale_count;
  logic                                                         sched_reject_event;
  logic                                                         sched_overrun_event;
  logic                                                         sched_pass_start;
  logic                                                         sched_hold;
  logic                                                         sched_weil_busy;
  logic                                                         sched_entry_late_event;

  // ENGINE PORT
  logic                                                         eng_slot_start;
  logic [                                                  4:0] eng_channel;
  logic [                                                 31:0] eng_block;
  logic [                                                  3:0] eng_generation;
  logic                                                         eng_activate;
  logic                                                         eng_pending;
  logic                                                         eng_replaced;
  logic                                                         eng_overrun;
  logic                                                         eng_load_valid;
  logic [                                                  3:0] eng_load_index;
  logic [                                                127:0] eng_load_data;
  logic                                                         eng_sample_valid;
  logic [                                                  7:0] eng_sample_data;
  logic [                                                  8:0] eng_sample_index;
  logic                                                         eng_sample_last;
  logic                                                         eng_drained;
  logic                                                         eng_store_request;
  logic [                                                  3:0] eng_store_index;
  logic [                                                127:0] eng_store_data;
  logic                                                         eng_promoted;

  // SLEW PORT
  logic                                                         slew_load_valid;
  logic [                                                  3:0] slew_load_index;
  logic [                                                127:0] slew_load_data;
  logic                                                         slew_start;
  logic                                                         slew_init;
  logic [                                                  4:0] slew_channel;
  logic [                                                 23:0] slew_count;
  logic [                                                 95:0] slew_args;
  logic                                                         slew_busy;
  logic                                                         slew_done;
  logic                                                         slew_store_request;
  logic [                                                  3:0] slew_store_index;
  logic [                                                127:0] slew_store_data;
  logic                                                         chan_event_valid;
  logic [                                                  4:0] chan_event_channel;
  logic [                                                  3:0] chan_event_generation;
endinterface
