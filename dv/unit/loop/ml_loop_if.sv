interface ml_loop_if (
    input logic clk,
    input logic rst_n
);
  logic         loop_reg_request;
  logic         ureg_write;
  logic [ 15:0] ureg_address;
  logic [ 31:0] ureg_write_data;
  logic         loop_reg_done;
  logic         loop_reg_error;
  logic [ 31:0] loop_reg_read_data;
  logic [  2:0] dump_valid;
  logic [  5:0] dump_beat;
  logic [383:0] dump_data;
  logic [  2:0] chan_event_valid;
  logic [ 14:0] chan_event_channel;
  logic [ 11:0] chan_event_generation;
  logic [  2:0] loop_cmd_valid;
  logic [  2:0] loop_cmd_ready;
  logic [347:0] loop_cmd_data;
  logic [  2:0] loop_result_valid;
  logic [134:0] loop_result_data;
  logic         loop_job_valid;
  logic         loop_job_ready;
  logic [191:0] loop_job_data;
  logic         acq_loop_valid;
  logic [159:0] acq_loop_data;
  logic         soft_valid;
  logic         soft_ready;
  logic [ 47:0] soft_data;
  logic         loop_record_valid;
  logic [  1:0] loop_record_beat;
  logic [127:0] loop_record_data;
  logic         loop_record_ready;
  logic [  2:0] loop_irq_event;
  logic         loop_stale_event;
endinterface
