// Microcoded loop processor serving the dumps of all 72 channels.
module ml_loop (
    clk,
    rst_n,
    loop_reg_request,
    ureg_write,
    ureg_address,
    ureg_write_data,
    loop_reg_done,
    loop_reg_error,
    loop_reg_read_data,
    dump_valid,
    dump_beat,
    dump_data,
    chan_event_valid,
    chan_event_channel,
    chan_event_generation,
    loop_cmd_valid,
    loop_cmd_ready,
    loop_cmd_data,
    loop_result_valid,
    loop_result_data,
    loop_job_valid,
    loop_job_ready,
    loop_job_data,
    acq_loop_valid,
    acq_loop_data,
    soft_valid,
    soft_ready,
    soft_data,
    loop_record_valid,
    loop_record_beat,
    loop_record_data,
    loop_record_ready,
    loop_irq_event,
    loop_stale_event
);

  `include "ml_sizes.vh"
  `include "ml_cmd.vh"
  `include "ml_loop.vh"

  input wire clk;
  input wire rst_n;
  input wire loop_reg_request;
  input wire ureg_write;
  input wire [ML_AXIL_ADDR_BITS-1:0] ureg_address;
  input wire [ML_AXIL_DATA_BITS-1:0] ureg_write_data;
  output wire loop_reg_done;
  output wire loop_reg_error;
  output wire [ML_AXIL_DATA_BITS-1:0] loop_reg_read_data;
  input wire [ML_BANDS-1:0] dump_valid;
  input wire [ML_BANDS*ML_RECORD_BEAT_BITS-1:0] dump_beat;
  input wire [ML_BANDS*ML_BEAT_BITS-1:0] dump_data;
  input wire [ML_BANDS-1:0] chan_event_valid;
  input wire [ML_BANDS*ML_CHANNEL_BITS-1:0] chan_event_channel;
  input wire [ML_BANDS*ML_GENERATION_BITS-1:0] chan_event_generation;
  output wire [ML_BANDS-1:0] loop_cmd_valid;
  input wire [ML_BANDS-1:0] loop_cmd_ready;
  output wire [ML_BANDS*CMD_BITS-1:0] loop_cmd_data;
  input wire [ML_BANDS-1:0] loop_result_valid;
  input wire [ML_BANDS*RESULT_BITS-1:0] loop_result_data;
  output wire loop_job_valid;
  input wire loop_job_ready;
  output wire [ML_ACQ_JOB_BITS-1:0] loop_job_data;
  input wire acq_loop_valid;
  input wire [ML_ACQ_RESULT_BITS-1:0] acq_loop_data;
  output wire soft_valid;
  input wire soft_ready;
  output wire [SOFT_BITS-1:0] soft_data;
  output wire loop_record_valid;
  output wire [ML_RECORD_BEAT_BITS-1:0] loop_record_beat;
  output wire [ML_BEAT_BITS-1:0] loop_record_data;
  input wire loop_record_ready;
  output wire [LOOP_IRQ_BITS-1:0] loop_irq_event;
  output wire loop_stale_event;

  // REGISTER PAGE
  wire                           loop_run;
  wire [    LOOP_CYCLE_BITS-1:0] loop_limit;
  wire [         LOOP_PC_BITS:0] loop_prog_size;
  wire                           loop_busy;
  wire                           loop_halt_event;
  wire [                    1:0] loop_halt_cause;
  wire [       LOOP_PC_BITS-1:0] loop_halt_pc;
  wire                           loop_host_cs_enable;
  wire                           loop_host_cs_write;
  wire [       LOOP_PC_BITS-1:0] loop_host_cs_address;
  wire [     LOOP_WORD_BITS-1:0] loop_host_cs_write_data;
  wire [     LOOP_WORD_BITS-1:0] loop_cs_read_data;
  wire                           loop_host_request;
  wire                           loop_host_write;
  wire [LOOP_DATA_ADDR_BITS-1:0] loop_host_address;
  wire [     LOOP_WORD_BITS-1:0] loop_host_write_data;
  wire                           loop_host_grant;
  wire [     LOOP_WORD_BITS-1:0] loop_dram_read_data;
  wire                           loop_dispatch_event;
  wire                           loop_abort_event;
  wire [                    1:0] loop_drop_count;
  wire                           loop_refusal_event;
  wire                           loop_finish_event;
  wire [    LOOP_CYCLE_BITS-1:0] loop_finish_cycles;
  wire [                    7:0] loop_queue_level;
  wire                           loop_serve_valid;
  wire [                    1:0] loop_serve_band;
  wire [                    4:0] loop_serve_channel;
  wire [                    1:0] loop_result_error_count;

  // Results other than OK are only counted.
  wire [                    2:0] loop_result_error;

  genvar band;
  generate
    for (band = 0; band < ML_BANDS; band = band + 1) begin : g_result
      wire [RESULT_BITS-1:0] result = loop_result_data[RESULT_BITS*band+:RESULT_BITS];
      assign loop_result_error[band] = loop_result_valid[band] &&
          result[RESULT_STATUS_LSB+:CMD_STATUS_BITS] != CMD_OK;
      wire unused_result_bits = ^{result[RESULT_BITS-1:RESULT_STATUS_LSB+CMD_STATUS_BITS],
                                  result[RESULT_STATUS_LSB-1:0]};
    end
  endgenerate

  assign loop_result_error_count = {1'b0, loop_result_error[0]} + {1'b0, loop_result_error[1]} +
      {1'b0, loop_result_error[2]};

  ml_loop_regs u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .loop_reg_request       (loop_reg_request),
      .ureg_write             (ureg_write),
      .ureg_address           (ureg_address),
      .ureg_write_data        (ureg_write_data),
      .loop_reg_done          (loop_reg_done),
      .loop_reg_error         (loop_reg_error),
      .loop_reg_read_data     (loop_reg_read_data),
      .loop_run               (loop_run),
      .loop_limit             (loop_limit),
      .loop_prog_size         (loop_prog_size),
      .loop_busy              (loop_busy),
      .loop_halt_event        (loop_halt_event),
      .loop_halt_cause        (loop_halt_cause),
      .loop_halt_pc           (loop_halt_pc),
      .loop_host_cs_enable    (loop_host_cs_enable),
      .loop_host_cs_write     (loop_host_cs_write),
      .loop_host_cs_address   (loop_host_cs_address),
      .loop_host_cs_write_data(loop_host_cs_write_data),
      .loop_cs_read_data      (loop_cs_read_data),
      .loop_host_request      (loop_host_request),
      .loop_host_write        (loop_host_write),
      .loop_host_address      (loop_host_address),
      .loop_host_write_data   (loop_host_write_data),
      .loop_host_grant        (loop_host_grant),
      .loop_dram_read_data    (loop_dram_read_data),
      .loop_dispatch_event    (loop_dispatch_event),
      .loop_abort_event       (loop_abort_event),
      .loop_abort_band        (loop_serve_band),
      .loop_abort_channel     (loop_serve_channel),
      .loop_drop_count        (loop_drop_count),
      .loop_stale_event       (loop_stale_event),
      .loop_refusal_event     (loop_refusal_event),
      .loop_result_error_count(loop_result_error_count),
      .loop_finish_event      (loop_finish_event),
      .loop_finish_cycles     (loop_finish_cycles),
      .loop_queue_level       (loop_queue_level)
  );

  // MAILBOX
  wire                    loop_release;
  wire                    loop_stale_found;
  wire                    loop_queue_pop;
  wire                    loop_queue_ready;
  wire                    loop_pop_valid;
  wire [             1:0] loop_pop_band;
  wire [             4:0] loop_pop_channel;
  wire                    loop_pop_full;
  wire                    loop_generation_read;
  wire [             3:0] loop_present_generation;
  wire                    loop_header_read;
  wire [             6:0] loop_header_row;
  wire                    loop_core_mb_read;
  wire [             6:0] loop_core_mb_row;
  wire [             1:0] loop_core_mb_lane;
  wire                    loop_mb_grant;
  wire [ML_BEAT_BITS-1:0] loop_mb_row_data;
  wire [            31:0] loop_mb_word;
  wire                    loop_drop_event;

  ml_loop_mailbox u_mailbox (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dump_valid           (dump_valid),
      .dump_beat            (dump_beat),
      .dump_data            (dump_data),
      .chan_event_valid     (chan_event_valid),
      .chan_event_channel   (chan_event_channel),
      .chan_event_generation(chan_event_generation),
      .loop_serve_valid     (loop_serve_valid),
      .loop_serve_band      (loop_serve_band),
      .loop_serve_channel   (loop_serve_channel),
      .loop_release         (loop_release),
      .loop_stale_found     (loop_stale_found),
      .loop_queue_pop       (loop_queue_pop),
      .loop_queue_ready     (loop_queue_ready),
      .loop_pop_valid       (loop_pop_valid),
      .loop_pop_band        (loop_pop_band),
      .loop_pop_channel     (loop_pop_channel),
      .loop_pop_full        (loop_pop_full),
      .loop_generation_read (loop_generation_read),
      .loop_serve_generation(loop_present_generation),
      .loop_read            (loop_header_read || loop_core_mb_read),
      .loop_read_band       (loop_serve_band),
      .loop_read_row        (loop_header_read ? loop_header_row : loop_core_mb_row),
      .loop_read_lane       (loop_core_mb_lane),
      .loop_read_grant      (loop_mb_grant),
      .loop_read_row_data   (loop_mb_row_data),
      .loop_read_word       (loop_mb_word),
      .loop_queue_level     (loop_queue_level),
      .loop_drop_count      (loop_drop_count),
      .loop_drop_event      (loop_drop_event),
      .loop_stale_event     (loop_stale_event)
  );

  // DISPATCH
  wire                           loop_mode_request;
  wire                           loop_mode_write;
  wire [LOOP_DATA_ADDR_BITS-1:0] loop_mode_address;
  wire [     LOOP_WORD_BITS-1:0] loop_mode_write_data;
  wire                           loop_user_grant;
  wire [                    3:0] loop_serve_generation;
  wire [  ML_BLOCK_TAG_BITS-1:0] loop_effblock;
  wire [      ML_EPOCH_BITS-1:0] loop_epoch;
  wire [     LOOP_WORD_BITS-1:0] loop_mode_word;
  wire [    LOOP_CYCLE_BITS-1:0] loop_cycles;
  wire                           loop_start;
  wire [                    3:0] loop_entry;
  wire                           loop_abort;
  wire                           loop_end_event;

  ml_loop_dispatch u_dispatch (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .loop_run               (loop_run),
      .loop_limit             (loop_limit),
      .loop_queue_ready       (loop_queue_ready),
      .loop_queue_pop         (loop_queue_pop),
      .loop_pop_valid         (loop_pop_valid),
      .loop_pop_band          (loop_pop_band),
      .loop_pop_channel       (loop_pop_channel),
      .loop_pop_full          (loop_pop_full),
      .loop_generation_read   (loop_generation_read),
      .loop_present_generation(loop_present_generation),
      .loop_header_read       (loop_header_read),
      .loop_header_row        (loop_header_row),
      .loop_header_grant      (loop_mb_grant),
      .loop_header_data       (loop_mb_row_data),
      .loop_mode_request      (loop_mode_request),
      .loop_mode_write        (loop_mode_write),
      .loop_mode_address      (loop_mode_address),
      .loop_mode_write_data   (loop_mode_write_data),
      .loop_mode_grant        (loop_user_grant),
      .loop_dram_read_data    (loop_dram_read_data),
      .loop_serve_valid       (loop_serve_valid),
      .loop_serve_band        (loop_serve_band),
      .loop_serve_channel     (loop_serve_channel),
      .loop_serve_generation  (loop_serve_generation),
      .loop_effblock          (loop_effblock),
      .loop_epoch             (loop_epoch),
      .loop_mode_word         (loop_mode_word),
      .loop_cycles            (loop_cycles),
      .loop_start             (loop_start),
      .loop_entry             (loop_entry),
      .loop_abort             (loop_abort),
      .loop_end_event         (loop_end_event),
      .loop_halt_event        (loop_halt_event),
      .loop_release           (loop_release),
      .loop_stale_found       (loop_stale_found),
      .loop_busy              (loop_busy),
      .loop_dispatch_event    (loop_dispatch_event),
      .loop_abort_event       (loop_abort_event),
      .loop_finish_event      (loop_finish_event),
      .loop_finish_cycles     (loop_finish_cycles)
  );

  // DATA RAM
  // The dispatcher uses the data RAM only while no routine runs, so it
  // shares the user port with the pipeline.
  wire                           loop_core_dram_request;
  wire                           loop_core_dram_write;
  wire [LOOP_DATA_ADDR_BITS-1:0] loop_core_dram_address;
  wire [     LOOP_WORD_BITS-1:0] loop_core_dram_write_data;

  ml_loop_dram u_dram (
      .clk                 (clk),
      .rst_n               (rst_n),
      .acq_loop_valid      (acq_loop_valid),
      .acq_loop_data       (acq_loop_data),
      .loop_host_request   (loop_host_request),
      .loop_host_write     (loop_host_write),
      .loop_host_address   (loop_host_address),
      .loop_host_write_data(loop_host_write_data),
      .loop_host_grant     (loop_host_grant),
      .loop_user_request   (loop_mode_request || loop_core_dram_request),
      .loop_user_write     (loop_mode_request ? loop_mode_write : loop_core_dram_write),
      .loop_user_address   (loop_mode_request ? loop_mode_address : loop_core_dram_address),
      .loop_user_write_data(loop_mode_request ? loop_mode_write_data : loop_core_dram_write_data),
      .loop_user_grant     (loop_user_grant),
      .loop_dram_read_data (loop_dram_read_data)
  );

  // MULTIPLIER AND CORDIC
  wire                         loop_mul_issue;
  wire [                  1:0] loop_mul_kind;
  wire [    LOOP_MUL_BITS-1:0] loop_mul_a;
  wire [    LOOP_MUL_BITS-1:0] loop_mul_b;
  wire                         loop_mul_busy;
  wire [LOOP_PRODUCT_BITS-1:0] loop_mul_product;
  wire                         loop_cordic_start;
  wire [                  1:0] loop_cordic_kind;
  wire [   LOOP_WORD_BITS-1:0] loop_cordic_x;
  wire [   LOOP_WORD_BITS-1:0] loop_cordic_y;
  wire                         loop_cordic_z_write;
  wire                         loop_cordic_busy;
  wire [   LOOP_WORD_BITS-1:0] loop_cordic_cx;
  wire [   LOOP_WORD_BITS-1:0] loop_cordic_cy;
  wire [   LOOP_WORD_BITS-1:0] loop_cordic_cz;

  ml_loop_mul u_mul (
      .clk             (clk),
      .rst_n           (rst_n),
      .loop_mul_issue  (loop_mul_issue),
      .loop_mul_kind   (loop_mul_kind),
      .loop_mul_a      (loop_mul_a),
      .loop_mul_b      (loop_mul_b),
      .loop_mul_busy   (loop_mul_busy),
      .loop_mul_product(loop_mul_product)
  );

  ml_loop_cordic u_cordic (
      .clk                (clk),
      .rst_n              (rst_n),
      .loop_cordic_start  (loop_cordic_start),
      .loop_cordic_kind   (loop_cordic_kind),
      .loop_cordic_x      (loop_cordic_x),
      .loop_cordic_y      (loop_cordic_y),
      .loop_cordic_z_write(loop_cordic_z_write),
      .loop_cordic_z_data (loop_cordic_x),
      .loop_cordic_busy   (loop_cordic_busy),
      .loop_cordic_cx     (loop_cordic_cx),
      .loop_cordic_cy     (loop_cordic_cy),
      .loop_cordic_cz     (loop_cordic_cz)
  );

  // PIPELINE
  ml_loop_core u_core (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .loop_start             (loop_start),
      .loop_entry             (loop_entry),
      .loop_abort             (loop_abort),
      .loop_prog_size         (loop_prog_size),
      .loop_serve_band        (loop_serve_band),
      .loop_serve_channel     (loop_serve_channel),
      .loop_serve_generation  (loop_serve_generation),
      .loop_effblock          (loop_effblock),
      .loop_epoch             (loop_epoch),
      .loop_mode_word         (loop_mode_word),
      .loop_cycles            (loop_cycles),
      .loop_end_event         (loop_end_event),
      .loop_halt_event        (loop_halt_event),
      .loop_halt_cause        (loop_halt_cause),
      .loop_halt_pc           (loop_halt_pc),
      .loop_refusal_event     (loop_refusal_event),
      .loop_host_cs_enable    (loop_host_cs_enable),
      .loop_host_cs_write     (loop_host_cs_write),
      .loop_host_cs_address   (loop_host_cs_address),
      .loop_host_cs_write_data(loop_host_cs_write_data),
      .loop_cs_read_data      (loop_cs_read_data),
      .loop_dram_request      (loop_core_dram_request),
      .loop_dram_write        (loop_core_dram_write),
      .loop_dram_address      (loop_core_dram_address),
      .loop_dram_write_data   (loop_core_dram_write_data),
      .loop_dram_grant        (loop_user_grant),
      .loop_dram_read_data    (loop_dram_read_data),
      .loop_mb_read           (loop_core_mb_read),
      .loop_mb_row            (loop_core_mb_row),
      .loop_mb_lane           (loop_core_mb_lane),
      .loop_mb_grant          (loop_mb_grant),
      .loop_mb_word           (loop_mb_word),
      .loop_mul_issue         (loop_mul_issue),
      .loop_mul_kind          (loop_mul_kind),
      .loop_mul_a             (loop_mul_a),
      .loop_mul_b             (loop_mul_b),
      .loop_mul_busy          (loop_mul_busy),
      .loop_mul_product       (loop_mul_product),
      .loop_cordic_start      (loop_cordic_start),
      .loop_cordic_kind       (loop_cordic_kind),
      .loop_cordic_x          (loop_cordic_x),
      .loop_cordic_y          (loop_cordic_y),
      .loop_cordic_z_write    (loop_cordic_z_write),
      .loop_cordic_busy       (loop_cordic_busy),
      .loop_cordic_cx         (loop_cordic_cx),
      .loop_cordic_cy         (loop_cordic_cy),
      .loop_cordic_cz         (loop_cordic_cz),
      .loop_cmd_valid         (loop_cmd_valid),
      .loop_cmd_ready         (loop_cmd_ready),
      .loop_cmd_data          (loop_cmd_data),
      .loop_job_valid         (loop_job_valid),
      .loop_job_ready         (loop_job_ready),
      .loop_job_data          (loop_job_data),
      .soft_valid             (soft_valid),
      .soft_ready             (soft_ready),
      .soft_data              (soft_data),
      .loop_record_valid      (loop_record_valid),
      .loop_record_beat       (loop_record_beat),
      .loop_record_data       (loop_record_data),
      .loop_record_ready      (loop_record_ready)
  );

  // INTERRUPT EVENTS
  assign loop_irq_event[LOOP_IRQ_ABORT] = loop_abort_event;
  assign loop_irq_event[LOOP_IRQ_HALT]  = loop_halt_event;
  assign loop_irq_event[LOOP_IRQ_DROP]  = loop_drop_event;

endmodule
