// Front end of one band: DC removal, half-band decimation and requantization.
module ml_fe (
    clk,
    rst_n,
    fe_slot_phase,
    fe_input_valid,
    fe_input_gap,
    fe_input_index,
    fe_input_sample,
    cfg_dc_enable,
    cfg_dc_shift,
    cfg_gain,
    track_valid,
    track_sample,
    track_index
);

  `include "ml_sizes.vh"
  `include "ml_regs.vh"
  `include "ml_fe.vh"

  input wire clk;
  input wire rst_n;
  input wire [ML_SLOT_PHASE_BITS-1:0] fe_slot_phase;
  input wire fe_input_valid;
  input wire fe_input_gap;
  input wire [ML_INDEX_BITS-1:0] fe_input_index;
  input wire [ML_SAMPLE_BITS-1:0] fe_input_sample;
  input wire cfg_dc_enable;
  input wire [FE_DC_SHIFT_BITS-1:0] cfg_dc_shift;
  input wire [FE_GAIN_BITS-1:0] cfg_gain;
  output wire track_valid;
  output wire [ML_SAMPLE_BITS-1:0] track_sample;
  output wire [ML_INDEX_BITS-1:0] track_index;

  localparam [ML_SLOT_PHASE_BITS-1:0] FE_PHASE_LAST = ML_SLOT_CYCLES[ML_SLOT_PHASE_BITS-1:0] - 1'b1;
  localparam [FE_CYCLE_BITS-1:0] FE_CYCLE_EVEN_START = FE_CYCLE_EVEN[FE_CYCLE_BITS-1:0];

  wire fe_input_odd;
  wire dc_y_valid;
  wire dc_y_component;
  wire dc_y_odd;
  wire signed [FE_Y_BITS-1:0] dc_y;
  wire hb_z_valid;
  wire hb_z_component;
  wire signed [FE_Z_BITS-1:0] hb_z;

  // PAIR CYCLE
  // fe_cycle counts 0 to 25 from the fe_input_valid of each odd input. It is
  // rebuilt from the slot phase and index parity every cycle.
  reg [FE_CYCLE_BITS-1:0] fe_cycle;
  wire [FE_CYCLE_BITS-1:0] fe_cycle_base;

  assign fe_input_odd  = fe_input_index[0];
  assign fe_cycle_base = fe_input_odd ? {FE_CYCLE_BITS{1'b0}} : FE_CYCLE_EVEN_START;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_cycle <= FE_CYCLE_EVEN_START;
    end else if (fe_slot_phase == FE_PHASE_LAST) begin
      fe_cycle <= fe_input_odd ? FE_CYCLE_EVEN_START : {FE_CYCLE_BITS{1'b0}};
    end else begin
      fe_cycle <= {1'b0, fe_slot_phase} + 1'b1 + fe_cycle_base;
    end
  end

  // PAIR SETTINGS
  // Gain and marking of tracking sample m are fixed at input 2m+1
  reg fe_gap_even;
  reg fe_mark_pair;
  reg [FE_GAIN_BITS-1:0] fe_gain_pair;
  reg [ML_INDEX_BITS-1:0] fe_index_pair;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_gap_even  <= 1'b1;
      fe_mark_pair <= 1'b1;
    end else if (fe_input_valid && fe_input_odd) begin
      fe_mark_pair <= fe_gap_even || fe_input_gap;
    end else if (fe_input_valid) begin
      fe_gap_even <= fe_input_gap;
    end
  end

  always @(posedge clk) begin
    if (fe_input_valid && fe_input_odd) begin
      fe_gain_pair  <= cfg_gain;
      fe_index_pair <= {1'b0, fe_input_index[ML_INDEX_BITS-1:1]};
    end
  end

  // DC REMOVAL
  ml_fe_dc u_dc (
      .clk            (clk),
      .rst_n          (rst_n),
      .dc_input_valid (fe_input_valid),
      .dc_input_sample(fe_input_sample),
      .dc_input_gap   (fe_input_gap),
      .dc_input_odd   (fe_input_odd),
      .dc_enable      (cfg_dc_enable),
      .dc_shift       (cfg_dc_shift),
      .dc_y_valid     (dc_y_valid),
      .dc_y_component (dc_y_component),
      .dc_y_odd       (dc_y_odd),
      .dc_y           (dc_y)
  );

  // HALF-BAND
  // A stage working at the input rate, such as blanking or a notch, goes
  // between DC removal and the half-band on the same y stream. Its latency
  // moves FE_CYCLE_MAC_FIRST and FE_TRACK_LATENCY by the same amount.
  ml_fe_halfband u_halfband (
      .clk           (clk),
      .rst_n         (rst_n),
      .hb_cycle      (fe_cycle),
      .hb_y_valid    (dc_y_valid),
      .hb_y_component(dc_y_component),
      .hb_y_odd      (dc_y_odd),
      .hb_y          (dc_y),
      .hb_z_valid    (hb_z_valid),
      .hb_z_component(hb_z_component),
      .hb_z          (hb_z)
  );

  // REQUANTIZATION
  ml_fe_requant u_requant (
      .clk           (clk),
      .rst_n         (rst_n),
      .rq_z_valid    (hb_z_valid),
      .rq_z_component(hb_z_component),
      .rq_z          (hb_z),
      .rq_gain       (fe_gain_pair),
      .rq_mark       (fe_mark_pair),
      .rq_index      (fe_index_pair),
      .track_valid   (track_valid),
      .track_sample  (track_sample),
      .track_index   (track_index)
  );

endmodule
