// Assertions on the acquisition unit, bound into ml_acq by the testbench.
module ml_acq_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         acq_reg_request,
    input logic         acq_reg_done,
    input logic         acq_reg_error,
    input logic [ 31:0] acq_reg_read_data,
    input logic         ureg_write,
    input logic         loop_job_valid,
    input logic         loop_job_ready,
    input logic         acq_loop_valid,
    input logic [159:0] acq_loop_data,
    input logic         acq_record_valid,
    input logic [  1:0] acq_record_beat,
    input logic [127:0] acq_record_data,
    input logic [  1:0] acq_irq_event,
    input logic         slot_full,
    input logic         post_now,
    input logic         fft_start,
    input logic         fft_busy,
    input logic         fft_done,
    input logic         load_valid_q,
    input logic         read_issue,
    input logic [  3:0] state,
    input logic         power_pair_valid
);

  // Sequencer states that never see a lag power: idle, check and capture.
  localparam logic [3:0] StateIdle = 4'd0;
  localparam logic [3:0] StateCheck = 4'd1;
  localparam logic [3:0] StateCapture = 4'd2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // REGISTER BUS
  a_done_follows_request :
  assert property (acq_reg_request |=> acq_reg_done);

  a_done_has_request :
  assert property (acq_reg_done |-> $past(acq_reg_request));

  a_write_reads_zero :
  assert property (acq_reg_done && $past(ureg_write) |-> acq_reg_read_data == 32'd0);

  // JOB INTAKE
  a_ready_only_with_free_slot :
  assert property (loop_job_ready |-> !slot_full && !post_now);

  a_slot_taken_by_loop :
  assert property (loop_job_valid && loop_job_ready |=> slot_full);

  // RECORD BEATS
  a_record_starts_at_beat0 :
  assert property ($rose(acq_record_valid) |-> acq_record_beat == 2'd0);

  a_record_beats_in_order :
  assert property (acq_record_valid && acq_record_beat != 2'd3 |=>
                   acq_record_valid && acq_record_beat == $past(
      acq_record_beat
  ) + 2'd1);

  a_record_ends_after_beat3 :
  assert property (acq_record_valid && acq_record_beat == 2'd3 |=> !acq_record_valid);

  a_record_type :
  assert property (acq_record_valid && acq_record_beat == 2'd0 |-> acq_record_data[3:0] == 4'd6);

  a_loop_result_with_beat0 :
  assert property (acq_loop_valid |-> acq_record_valid && acq_record_beat == 2'd0 &&
                   acq_loop_data[127:0] == acq_record_data);

  a_slot_held_through_record :
  assert property (acq_record_valid |-> slot_full);

  // INTERRUPTS
  a_one_event :
  assert property (!(acq_irq_event[0] && acq_irq_event[1]));

  a_event_with_beat0 :
  assert property (acq_irq_event != 2'b00 |-> acq_record_valid && acq_record_beat == 2'd0);

  a_event_per_record :
  assert property (acq_record_valid && acq_record_beat == 2'd0 |-> acq_irq_event != 2'b00);

  // TRANSFORM PORT
  a_start_when_idle :
  assert property (fft_start |-> !fft_busy);

  a_load_when_idle :
  assert property (load_valid_q |-> !fft_busy);

  a_read_when_idle :
  assert property (read_issue |-> !fft_busy);

  a_done_while_busy :
  assert property (fft_done |-> fft_busy);

  a_state_legal :
  assert property (state <= 4'd13);

  // The power pipeline runs only inside a search, never before a job starts.
  a_power_in_search :
  assert property (power_pair_valid |->
      state != StateIdle && state != StateCheck && state != StateCapture);

  wire unused_error = acq_reg_error;

endmodule

bind ml_acq ml_acq_checker u_acq_checker (.*);
