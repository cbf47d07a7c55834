// Assertions on the schedule, marking, CIC stream and register bus of one band's front end.
module ml_fe_checker (
    clk,
    rst_n,
    fe_slot_phase,
    fe_input_valid,
    fe_input_gap,
    fe_input_index,
    fe_cycle,
    dc_y_valid,
    notch_out_valid,
    track_valid,
    track_sample,
    track_index,
    fe_marked,
    blank_window,
    fe_reg_request,
    fe_reg_done,
    fe_reg_error,
    fe_reg_read_data,
    acq_valid,
    acq_sample,
    acq_index,
    cfg_apply,
    regs_notch_enable,
    regs_notch_start,
    notch_theta,
    notch_depth
);

  `include "ml_sizes.vh"
  `include "ml_fe.vh"

  input logic clk;
  input logic rst_n;
  input logic [ML_SLOT_PHASE_BITS-1:0] fe_slot_phase;
  input logic fe_input_valid;
  input logic fe_input_gap;
  input logic [ML_INDEX_BITS-1:0] fe_input_index;
  input logic [FE_CYCLE_BITS-1:0] fe_cycle;
  input logic dc_y_valid;
  input logic notch_out_valid;
  input logic track_valid;
  input logic [ML_SAMPLE_BITS-1:0] track_sample;
  input logic [ML_INDEX_BITS-1:0] track_index;
  input logic fe_marked;
  input logic blank_window;
  input logic fe_reg_request;
  input logic fe_reg_done;
  input logic fe_reg_error;
  input logic [31:0] fe_reg_read_data;
  input logic acq_valid;
  input logic [ML_SAMPLE_BITS-1:0] acq_sample;
  input logic [ML_INDEX_BITS-1:0] acq_index;
  input logic cfg_apply;
  input logic [FE_NOTCH_SECTIONS-1:0] regs_notch_enable;
  input logic [FE_NOTCH_SECTIONS*FE_NOTCH_START_BITS-1:0] regs_notch_start;
  input logic [FE_NOTCH_SECTIONS*FE_NOTCH_THETA_BITS-1:0] notch_theta;
  input logic [FE_NOTCH_SECTIONS*FE_NOTCH_DEPTH_BITS-1:0] notch_depth;

  localparam logic [ML_SAMPLE_PART_BITS-1:0] MarkI = ML_SAMPLE_MARK_I[ML_SAMPLE_PART_BITS-1:0];
  localparam logic [ML_SAMPLE_BITS-1:0] GapCode = {
    MarkI, ML_SAMPLE_MARK_Q_GAP[ML_SAMPLE_PART_BITS-1:0]
  };
  localparam logic [ML_SAMPLE_BITS-1:0] BlankCode = {
    MarkI, ML_SAMPLE_MARK_Q_BLANK[ML_SAMPLE_PART_BITS-1:0]
  };

  // PAIR HISTORY
  // Gap flags of the last two inputs, kept here so that the marking is
  // checked against the slot stream shared by every band
  logic gap_even;
  logic gap_odd;
  logic seen_odd;
  logic blank_pair;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) blank_pair <= 1'b0;
    else if (fe_input_valid && fe_input_index[0]) blank_pair <= blank_window;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_even <= 1'b1;
      gap_odd  <= 1'b1;
      seen_odd <= 1'b0;
    end else if (fe_input_valid && fe_input_index[0]) begin
      gap_odd  <= fe_input_gap;
      seen_odd <= 1'b1;
    end else if (fe_input_valid) begin
      gap_even <= fe_input_gap;
    end
  end

  // SCHEDULE
  a_cycle_from_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(fe_cycle) == (fe_input_index[0] ? 0 : FE_CYCLE_EVEN) + int'(fe_slot_phase));

  // The half-band takes I and Q from the notch just before its first step
  a_y_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      notch_out_valid |-> int'(fe_slot_phase) inside {FE_CYCLE_MAC_FIRST - 1, FE_CYCLE_MAC_FIRST});

  // Every band sees the same fe_cycle, so this fixes one cycle for all bands
  a_track_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_valid == (seen_odd && int'(fe_cycle) == FE_TRACK_LATENCY));

  // Odd inputs of the last FE_TRACK_LATENCY cycles, newest in bit 0
  logic [FE_TRACK_LATENCY-1:0] odd_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) odd_history <= '0;
    else odd_history <= {odd_history[FE_TRACK_LATENCY-2:0], fe_input_valid && fe_input_index[0]};
  end

  a_track_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_valid |-> odd_history[FE_TRACK_LATENCY-1]);

  a_track_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_valid |-> track_index == fe_input_index >> 1);

  // MARKING
  a_gap_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_valid |-> (track_sample == GapCode) == (gap_even || gap_odd));

  a_blank_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_valid && !(gap_even || gap_odd) |-> (track_sample == BlankCode) == blank_pair);

  a_levels_limited :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_valid && !(gap_even || gap_odd) && !blank_pair |->
      track_sample[ML_SAMPLE_BITS-1-:ML_SAMPLE_PART_BITS] != MarkI &&
      track_sample[ML_SAMPLE_PART_BITS-1:0] != MarkI);

  // The notch hands I and Q to the half-band two cycles after DC removal
  a_notch_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) notch_out_valid == $past(dc_y_valid, 2));

  a_marked_from_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_input_valid && fe_input_gap |=> fe_marked);

  // NOTCH START
  // A section disabled in the last cycle holds its start and D = 0, which
  // includes the first cycle of a section enabled by a commit. The start
  // port shows the shadow in the cfg_apply cycle, so that cycle is left out.
  for (genvar section = 0; section < FE_NOTCH_SECTIONS; section++) begin : g_notch
    logic [FE_NOTCH_START_BITS-1:0] start;
    logic [FE_NOTCH_THETA_BITS-1:0] theta;
    logic [FE_NOTCH_DEPTH_BITS-1:0] depth;

    assign start = regs_notch_start[section*FE_NOTCH_START_BITS+:FE_NOTCH_START_BITS];
    assign theta = notch_theta[section*FE_NOTCH_THETA_BITS+:FE_NOTCH_THETA_BITS];
    assign depth = notch_depth[section*FE_NOTCH_DEPTH_BITS+:FE_NOTCH_DEPTH_BITS];

    a_notch_start :
    assert property (@(posedge clk) disable iff (!rst_n) !cfg_apply && !$past(
        regs_notch_enable[section]
    ) |-> theta == {start, {(FE_NOTCH_THETA_BITS - FE_NOTCH_START_BITS) {1'b0}}} && depth == '0);

    cover_fe_notch_enabled_at_start :
    cover property (@(posedge clk) disable iff (!rst_n) $rose(
        regs_notch_enable[section]
    ) && start != '0);
  end

  // CIC STREAM
  a_acq_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) acq_valid == $past(
      track_valid && track_index % FE_CIC_RATIO == FE_CIC_RATIO - 1, FE_ACQ_LATENCY
  ));

  a_acq_index :
  assert property (@(posedge clk) disable iff (!rst_n) acq_valid |-> acq_index == $past(
      track_index, FE_ACQ_LATENCY
  ) / FE_CIC_RATIO);

  a_acq_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_valid && acq_sample[ML_SAMPLE_BITS-1-:ML_SAMPLE_PART_BITS] != MarkI |->
      acq_sample[ML_SAMPLE_PART_BITS-1:0] != MarkI);

  // UNIT REGISTER BUS
  // One access at a time, answered by exactly one done within the timeout
  int   outstanding_cycles;
  logic outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      outstanding_cycles <= 0;
    end else if (fe_reg_request) begin
      outstanding <= 1'b1;
      outstanding_cycles <= 0;
    end else if (fe_reg_done) begin
      outstanding <= 1'b0;
    end else if (outstanding) begin
      outstanding_cycles <= outstanding_cycles + 1;
    end
  end

  a_request_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_reg_request |-> !outstanding || fe_reg_done);

  a_done_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) fe_reg_done |-> outstanding);

  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding |-> outstanding_cycles < ML_UREG_TIMEOUT);

  a_error_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) fe_reg_error |-> fe_reg_done);

  // COVER POINTS
  cover_fe_gap_marked :
  cover property (@(posedge clk) disable iff (!rst_n) track_valid && track_sample == GapCode);

  cover_fe_blank_marked :
  cover property (@(posedge clk) disable iff (!rst_n) track_valid && track_sample == BlankCode);

  cover_fe_acq_sample :
  cover property (@(posedge clk) disable iff (!rst_n) acq_valid);

  cover_fe_reg_error :
  cover property (@(posedge clk) disable iff (!rst_n) fe_reg_done && fe_reg_error);

endmodule

bind ml_fe ml_fe_checker u_ml_fe_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .fe_slot_phase    (fe_slot_phase),
    .fe_input_valid   (fe_input_valid),
    .fe_input_gap     (fe_input_gap),
    .fe_input_index   (fe_input_index),
    .fe_cycle         (fe_cycle),
    .dc_y_valid       (dc_y_valid),
    .notch_out_valid  (notch_out_valid),
    .track_valid      (track_valid),
    .track_sample     (track_sample),
    .track_index      (track_index),
    .fe_marked        (fe_marked),
    .blank_window     (blank_window),
    .fe_reg_request   (fe_reg_request),
    .fe_reg_done      (fe_reg_done),
    .fe_reg_error     (fe_reg_error),
    .fe_reg_read_data (fe_reg_read_data),
    .acq_valid        (acq_valid),
    .acq_sample       (acq_sample),
    .acq_index        (acq_index),
    .cfg_apply        (cfg_apply),
    .regs_notch_enable(regs_notch_enable),
    .regs_notch_start (regs_notch_start),
    .notch_theta      (notch_theta),
    .notch_depth      (notch_depth)
);
