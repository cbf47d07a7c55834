// Symbol path: soft values to decoded bits and detection records.
module ml_sym (
    clk,
    rst_n,
    sym_reg_request,
    ureg_write,
    ureg_address,
    ureg_write_data,
    sym_reg_done,
    sym_reg_error,
    sym_reg_read_data,
    soft_valid,
    soft_ready,
    soft_data,
    chan_event_valid,
    chan_event_channel,
    chan_event_generation,
    sym_record_valid,
    sym_record_beat,
    sym_record_data,
    sym_record_ready,
    sym_irq_event,
    sym_stale_event
);

  `include "ml_sizes.vh"
  `include "ml_sym.vh"

  input wire clk;
  input wire rst_n;
  input wire sym_reg_request;
  input wire ureg_write;
  input wire [ML_AXIL_ADDR_BITS-1:0] ureg_address;
  input wire [ML_AXIL_DATA_BITS-1:0] ureg_write_data;
  output wire sym_reg_done;
  output wire sym_reg_error;
  output wire [ML_AXIL_DATA_BITS-1:0] sym_reg_read_data;
  input wire soft_valid;
  output wire soft_ready;
  input wire [SOFT_BITS-1:0] soft_data;
  input wire [ML_BANDS-1:0] chan_event_valid;
  input wire [ML_BANDS*ML_CHANNEL_BITS-1:0] chan_event_channel;
  input wire [ML_BANDS*ML_GENERATION_BITS-1:0] chan_event_generation;
  output wire sym_record_valid;
  output wire [ML_RECORD_BEAT_BITS-1:0] sym_record_beat;
  output wire [ML_BEAT_BITS-1:0] sym_record_data;
  input wire sym_record_ready;
  output wire [SYM_IRQ_BITS-1:0] sym_irq_event;
  output wire sym_stale_event;

  // GENERATIONS
  // A value is looked up in the cycle it is taken, so its check sees an event
  // of that cycle. A status read waits while the value has the port.
  wire [SELECT_BITS-1:0] reg_select;
  wire [ML_GENERATION_BITS-1:0] gen_read_generation;
  wire reg_generation_read;
  wire job_generation_read = soft_valid && soft_ready;
  wire [SYM_CHANNEL_INDEX_BITS-1:0] soft_index = {
    soft_data[SOFT_BAND_LSB+:ML_BAND_BITS], soft_data[SOFT_CHANNEL_LSB+:ML_CHANNEL_BITS]
  };

  ml_sym_generations u_generations (
      .clk                  (clk),
      .rst_n                (rst_n),
      .chan_event_valid     (chan_event_valid),
      .chan_event_channel   (chan_event_channel),
      .chan_event_generation(chan_event_generation),
      .gen_read             (job_generation_read || reg_generation_read),
      .gen_read_channel     (job_generation_read ? soft_index : reg_select),
      .gen_read_generation  (gen_read_generation)
  );

  // REGISTERS
  wire [SYM_POLY_BITS-1:0] set_g1;
  wire [SYM_POLY_BITS-1:0] set_g2;
  wire [SYNC_THRESHOLD_BITS-1:0] set_threshold;
  wire [SYM_SECONDARY_CHIPS-1:0] set_secondary;
  wire [DETECT_WINDOW_BITS-1:0] set_power_dumps;
  wire [DETECT_WINDOW_BITS-1:0] set_message_steps;
  wire [DETECT_SHIFT_BITS-1:0] set_coded_shift;
  wire [SYM_STAT_BITS-1:0] set_message_limit;
  wire [SYM_COUNTERS-1:0] job_count;
  wire job_config_read;
  wire [SYM_CHANNEL_INDEX_BITS-1:0] job_config_channel;
  wire [CONFIG_BITS-1:0] job_config_data;
  wire job_status_write;
  wire [SYM_CHANNEL_INDEX_BITS-1:0] job_status_channel;
  wire [STATUS_BITS+ML_GENERATION_BITS-1:0] job_status_data;

  ml_sym_regs u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sym_reg_request      (sym_reg_request),
      .ureg_write           (ureg_write),
      .ureg_address         (ureg_address),
      .ureg_write_data      (ureg_write_data),
      .sym_reg_done         (sym_reg_done),
      .sym_reg_error        (sym_reg_error),
      .sym_reg_read_data    (sym_reg_read_data),
      .set_g1               (set_g1),
      .set_g2               (set_g2),
      .set_threshold        (set_threshold),
      .set_secondary        (set_secondary),
      .set_power_dumps      (set_power_dumps),
      .set_message_steps    (set_message_steps),
      .set_coded_shift      (set_coded_shift),
      .set_message_limit    (set_message_limit),
      .reg_select           (reg_select),
      .reg_select_generation(gen_read_generation),
      .reg_generation_busy  (job_generation_read),
      .reg_generation_read  (reg_generation_read),
      .job_count            (job_count),
      .job_config_read      (job_config_read),
      .job_config_channel   (job_config_channel),
      .job_config_data      (job_config_data),
      .job_status_write     (job_status_write),
      .job_status_channel   (job_status_channel),
      .job_status_data      (job_status_data)
  );

  // SEQUENCER
  wire vit_start;
  wire [SYM_SLOT_BITS-1:0] vit_slot;
  wire [VIT_DEPTH_BITS-1:0] vit_pointer;
  wire vit_first;
  wire [VIT_METRIC_BITS-1:0] vit_norm;
  wire vit_trace;
  wire vit_sign1;
  wire [SYM_MAGNITUDE_BITS-1:0] vit_magnitude1;
  wire vit_sign2;
  wire [SYM_MAGNITUDE_BITS-1:0] vit_magnitude2;
  wire [SYM_POLY_BITS-1:0] vit_g1;
  wire [SYM_POLY_BITS-1:0] vit_g2;
  wire vit_done;
  wire [VIT_METRIC_BITS-1:0] vit_norm_next;
  wire [VIT_STATE_BITS-1:0] vit_best;
  wire vit_bit;

  ml_sym_job u_job (
      .clk                  (clk),
      .rst_n                (rst_n),
      .soft_valid           (soft_valid),
      .soft_ready           (soft_ready),
      .soft_data            (soft_data),
      .job_lookup_generation(gen_read_generation),
      .job_config_read      (job_config_read),
      .job_config_channel   (job_config_channel),
      .job_config_data      (job_config_data),
      .job_status_write     (job_status_write),
      .job_status_channel   (job_status_channel),
      .job_status_data      (job_status_data),
      .set_g1               (set_g1),
      .set_g2               (set_g2),
      .set_threshold        (set_threshold),
      .set_secondary        (set_secondary),
      .set_power_dumps      (set_power_dumps),
      .set_message_steps    (set_message_steps),
      .set_coded_shift      (set_coded_shift),
      .set_message_limit    (set_message_limit),
      .job_count            (job_count),
      .vit_start            (vit_start),
      .vit_slot             (vit_slot),
      .vit_pointer          (vit_pointer),
      .vit_first            (vit_first),
      .vit_norm             (vit_norm),
      .vit_trace            (vit_trace),
      .vit_sign1            (vit_sign1),
      .vit_magnitude1       (vit_magnitude1),
      .vit_sign2            (vit_sign2),
      .vit_magnitude2       (vit_magnitude2),
      .vit_g1               (vit_g1),
      .vit_g2               (vit_g2),
      .vit_done             (vit_done),
      .vit_norm_next        (vit_norm_next),
      .vit_best             (vit_best),
      .vit_bit              (vit_bit),
      .sym_record_valid     (sym_record_valid),
      .sym_record_beat      (sym_record_beat),
      .sym_record_data      (sym_record_data),
      .sym_irq_event        (sym_irq_event),
      .sym_stale_event      (sym_stale_event)
  );

  // DECODER
  ml_sym_viterbi u_viterbi (
      .clk           (clk),
      .rst_n         (rst_n),
      .vit_start     (vit_start),
      .vit_slot      (vit_slot),
      .vit_pointer   (vit_pointer),
      .vit_first     (vit_first),
      .vit_norm      (vit_norm),
      .vit_trace     (vit_trace),
      .vit_sign1     (vit_sign1),
      .vit_magnitude1(vit_magnitude1),
      .vit_sign2     (vit_sign2),
      .vit_magnitude2(vit_magnitude2),
      .vit_g1        (vit_g1),
      .vit_g2        (vit_g2),
      .vit_done      (vit_done),
      .vit_norm_next (vit_norm_next),
      .vit_best      (vit_best),
      .vit_bit       (vit_bit)
  );

  // Records go out whatever the ring says, and the ring counts those it refuses.
  wire sym_unused = sym_record_ready;

endmodule
