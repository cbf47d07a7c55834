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
    input logic         gen_read
);

  `include "ml_sizes.vh"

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
    .gen_read(u_generations.gen_read)
);

bind ml_sym_viterbi ml_sym_viterbi_checker u_ml_sym_viterbi_checker (.*);
