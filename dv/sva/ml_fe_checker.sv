// Assertions on the schedule and marking of one band's front end.
module ml_fe_checker (
    clk,
    rst_n,
    fe_slot_phase,
    fe_input_valid,
    fe_input_gap,
    fe_input_index,
    fe_cycle,
    dc_y_valid,
    track_valid,
    track_sample,
    track_index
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
  input logic track_valid;
  input logic [ML_SAMPLE_BITS-1:0] track_sample;
  input logic [ML_INDEX_BITS-1:0] track_index;

  localparam logic [ML_SAMPLE_PART_BITS-1:0] MarkI = ML_SAMPLE_MARK_I[ML_SAMPLE_PART_BITS-1:0];
  localparam logic [ML_SAMPLE_BITS-1:0] GapCode = {
    MarkI, ML_SAMPLE_MARK_Q_GAP[ML_SAMPLE_PART_BITS-1:0]
  };

  // PAIR HISTORY
  // Gap flags of the last two inputs, kept here so that the marking is
  // checked against the slot stream shared by every band
  logic gap_even;
  logic gap_odd;
  logic seen_odd;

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

  a_y_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      dc_y_valid |-> int'(fe_slot_phase) inside {FE_CYCLE_MAC_FIRST - 1, FE_CYCLE_MAC_FIRST});

  // Every band sees the same fe_cycle, so this fixes one cycle for all bands
  a_track_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_valid == (seen_odd && int'(fe_cycle) == FE_TRACK_LATENCY));

  a_track_latency :
  assert property (@(posedge clk) disable iff (!rst_n) track_valid |-> $past(
      fe_input_valid && fe_input_index[0], FE_TRACK_LATENCY
  ));

  a_track_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_valid |-> track_index == fe_input_index >> 1);

  // MARKING
  a_gap_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_valid |-> (track_sample == GapCode) == (gap_even || gap_odd));

  a_levels_limited :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_valid && !(gap_even || gap_odd) |->
      track_sample[ML_SAMPLE_BITS-1-:ML_SAMPLE_PART_BITS] != MarkI &&
      track_sample[ML_SAMPLE_PART_BITS-1:0] != MarkI);

endmodule

bind ml_fe ml_fe_checker u_ml_fe_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .fe_slot_phase (fe_slot_phase),
    .fe_input_valid(fe_input_valid),
    .fe_input_gap  (fe_input_gap),
    .fe_input_index(fe_input_index),
    .fe_cycle      (fe_cycle),
    .dc_y_valid    (dc_y_valid),
    .track_valid   (track_valid),
    .track_sample  (track_sample),
    .track_index   (track_index)
);
