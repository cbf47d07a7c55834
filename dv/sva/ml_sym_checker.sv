// Invariants of ml_sym and its decoder, bound into every instance.
module ml_sym_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         sym_reg_request,
    input logic         sym_reg_done,
    input logic         sym_reg_error,
    input logic [ 31:0] sym_reg_read_data,
    input logic         ureg_write,
    input logic         soft_valid,
    input logic         soft_ready,
    input logic [ 47:0] soft_data,
    input logic         sym_record_valid,
    input logic [  1:0] sym_record_beat,
    input logic [127:0] sym_record_data,
    input logic [  1:0] sym_irq_event,
    input logic         sym_stale_event,
    input logic [  2:0] chan_event_valid,
    input logic         gen_clearing,
    input logic         gen_read,
    input logic         vit_done,
    input logic [  6:0] job_channel,
    input logic [  2:0] set_coded_shift,
    input logic [ 11:0] set_message_limit
);

  `include "ml_sizes.vh"
  `include "ml_record.vh"
  `include "ml_sym.vh"

  // UNIT REGISTER BUS
  int outstanding;
  int waited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
      waited <= 0;
    end else begin
      outstanding <= outstanding + int'(sym_reg_request) - int'(sym_reg_done);
      waited <= sym_reg_done ? 0 : outstanding > 0 || sym_reg_request ? waited + 1 : 0;
    end
  end

  reg_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) sym_reg_request |-> outstanding == 0);

  reg_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n) sym_reg_done |-> outstanding == 1);

  reg_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) waited <= ML_UREG_TIMEOUT);

  reg_write_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    sym_reg_done && sym_reg_error |-> sym_reg_read_data == 32'd0);

  // SOFT VALUES
  // No value is taken while the channel state is cleared after reset.
  int since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  soft_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset < 128 |-> !soft_ready);

  soft_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_valid && !soft_ready |=> soft_valid && $stable(
      soft_data
  ));

  // RECORDS
  // Beats of one record are consecutive and in order, and only beat 0 carries data.
  record_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    sym_record_valid && sym_record_beat != 2'd0 |-> $past(
      sym_record_valid
  ) && $past(
      sym_record_beat
  ) == sym_record_beat - 2'd1);

  record_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    sym_record_valid && sym_record_beat != 2'd3 |=> sym_record_valid);

  record_tail_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    sym_record_valid && sym_record_beat != 2'd0 |-> sym_record_data == '0);

  record_known :
  assert property (@(posedge clk) disable iff (!rst_n) sym_record_valid |-> !$isunknown(
      sym_record_data
  ));

  // CONFIRMED BITS
  // Decoder steps of each channel since its last message record. Every decoder bit
  // leaves with a step, so a decoder record has exactly the bits of the steps since
  // the last window end unconfirmed, all 32 once there are that many. A record after
  // a failed window or a reset of the state needs 32 new bits and so 32 steps.
  int steps_since_window[128];
  wire record_head = sym_record_valid && sym_record_beat == 2'd0;
  wire [6:0] record_channel = {
    sym_record_data[REC_BAND_LSB+:ML_BAND_BITS], sym_record_data[REC_CHANNEL_LSB+:ML_CHANNEL_BITS]
  };
  wire record_decoded = record_head && sym_record_data[REC_TYPE_LSB+:REC_TYPE_BITS] == REC_DECODED;
  wire record_message = record_head &&
      sym_record_data[REC_TYPE_LSB+:REC_TYPE_BITS] == REC_DETECTION &&
      sym_record_data[DETECTION_KIND_LSB+:DETECTION_KIND_BITS] == SYM_DETECTION_MESSAGE;
  wire [1:0] record_source = sym_record_data[DECODED_SOURCE_LSB+:SYM_SOURCE_BITS];
  wire [5:0] record_unconfirmed = sym_record_data[DECODED_UNCONFIRMED_LSB+:SYM_UNCONFIRMED_BITS];
  int record_steps;
  assign record_steps = steps_since_window[record_channel];
  wire [SYM_STAT_BITS+7:0] record_growth = {
    8'd0, sym_record_data[DETECTION_FIRST_LSB+:SYM_STAT_BITS]
  } << set_coded_shift;
  wire [SYM_STAT_BITS+7:0] record_magnitude = {
    8'd0, sym_record_data[DETECTION_SECOND_LSB+:SYM_STAT_BITS]
  };
  wire record_level = sym_record_data[DETECTION_SECOND_LSB+:SYM_STAT_BITS] >= set_message_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (steps_since_window[index]) steps_since_window[index] <= 0;
    end else if (vit_done) begin
      if (steps_since_window[job_channel] < SYM_RECORD_BITS)
        steps_since_window[job_channel] <= steps_since_window[job_channel] + 1;
    end else if (record_message) begin
      steps_since_window[record_channel] <= 0;
    end
  end

  unconfirmed_only_decoder :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_decoded && record_source != SYM_SOURCE_VITERBI |-> record_unconfirmed == 6'd0);

  unconfirmed_since_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_decoded && record_source == SYM_SOURCE_VITERBI |-> int'(record_unconfirmed) == record_steps);

  passed_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_message |-> sym_record_data[DETECTION_PASS_BIT] ==
      (record_growth < record_magnitude && record_level));

  cover_sym_partly_confirmed :
  cover property (@(posedge clk) disable iff (!rst_n)
    record_decoded && record_unconfirmed != 6'd0 && record_unconfirmed != 6'd32);

  // GENERATION CLEAR
  // The clear owns the generation write ports. The schedulers send no event
  // in that time, and every read waits for a longer clear.
  no_event_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) gen_clearing |-> chan_event_valid == 3'b000);

  no_read_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) gen_clearing |-> !gen_read);

  clear_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset >= ML_CHANNELS |-> !gen_clearing);

  // EVENTS
  events_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sym_irq_event, sym_stale_event, soft_ready, sym_record_valid, sym_reg_done}
  ));

  // COVER POINTS
  cover_sym_soft_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) soft_valid && !soft_ready);

  cover_sym_stale :
  cover property (@(posedge clk) disable iff (!rst_n) sym_stale_event);

  cover_sym_generation_clear :
  cover property (@(posedge clk) disable iff (!rst_n) gen_clearing);

  cover_sym_record :
  cover property (@(posedge clk) disable iff (!rst_n) sym_record_valid && sym_record_beat == 2'd3);

endmodule

// Decoder invariants.
module ml_sym_viterbi_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        vit_start,
    input logic [ 2:0] vit_state,
    input logic        vit_valid_s3,
    input logic [63:0] vit_result_s3,
    input logic        vit_write_enable,
    input logic        vit_read_issue,
    input logic [ 1:0] vit_read_macro,
    input logic [ 1:0] vit_write_macro,
    input logic        vit_done
);

  // A start is taken only while idle, and every start ends in one done.
  start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) vit_start |-> vit_state == 3'd0);

  done_single :
  assert property (@(posedge clk) disable iff (!rst_n) vit_done |=> !vit_done);

  // Normalized metrics stay within 112, so 8 bits never wrap.
  metric_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    vit_valid_s3 |-> vit_result_s3[7:0] <= 8'd112 && vit_result_s3[15:8] <= 8'd112 &&
      vit_result_s3[23:16] <= 8'd112 && vit_result_s3[31:24] <= 8'd112 &&
      vit_result_s3[39:32] <= 8'd112 && vit_result_s3[47:40] <= 8'd112 &&
      vit_result_s3[55:48] <= 8'd112 && vit_result_s3[63:56] <= 8'd112);

  // Reads and writes of one step use different metric macros.
  banks_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    vit_read_issue && vit_write_enable |-> vit_read_macro != vit_write_macro);

  // COVER POINTS
  cover_sym_viterbi_done :
  cover property (@(posedge clk) disable iff (!rst_n) vit_done);

endmodule

bind ml_sym ml_sym_checker u_ml_sym_checker (
    .*,
    .gen_clearing(u_generations.gen_clearing),
    .gen_read(u_generations.gen_read),
    .job_channel(u_job.job_channel)
);

bind ml_sym_viterbi ml_sym_viterbi_checker u_ml_sym_viterbi_checker (.*);
