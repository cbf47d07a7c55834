// Front end of one band: blanking, DC removal, notch, half-band, requantization, CIC and histograms.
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
    track_index,
    fe_reg_request,
    ureg_write,
    ureg_address,
    ureg_write_data,
    fe_reg_done,
    fe_reg_error,
    fe_reg_read_data,
    cfg_apply,
    acq_valid,
    acq_sample,
    acq_index,
    fe_irq_event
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
  input wire fe_reg_request;
  input wire ureg_write;
  input wire [ML_AXIL_ADDR_BITS-1:0] ureg_address;
  input wire [ML_AXIL_DATA_BITS-1:0] ureg_write_data;
  output wire fe_reg_done;
  output wire fe_reg_error;
  output wire [ML_AXIL_DATA_BITS-1:0] fe_reg_read_data;
  input wire cfg_apply;
  output wire acq_valid;
  output wire [ML_SAMPLE_BITS-1:0] acq_sample;
  output wire [ML_INDEX_BITS-1:0] acq_index;
  output wire fe_irq_event;

  localparam [ML_SLOT_PHASE_BITS-1:0] FE_PHASE_LAST = ML_SLOT_CYCLES[ML_SLOT_PHASE_BITS-1:0] - 1'b1;
  localparam [FE_CYCLE_BITS-1:0] FE_CYCLE_EVEN_START = FE_CYCLE_EVEN[FE_CYCLE_BITS-1:0];

  wire fe_input_odd;
  wire dc_y_valid;
  wire dc_y_component;
  wire dc_y_odd;
  wire signed [FE_Y_BITS-1:0] dc_y;
  wire notch_out_valid;
  wire notch_out_component;
  wire notch_out_odd;
  wire signed [FE_Y_BITS-1:0] notch_out;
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

  // UNIT REGISTERS
  wire regs_blank_enable;
  wire [FE_MAGNITUDE_BITS-1:0] regs_blank_threshold;
  wire [FE_HOLD_BITS-1:0] regs_blank_hold;
  wire [FE_NOTCH_SECTIONS-1:0] regs_notch_enable;
  wire [FE_NOTCH_SECTIONS*FE_NOTCH_RATE_BITS-1:0] regs_notch_rate;
  wire [FE_NOTCH_SECTIONS*FE_NOTCH_START_BITS-1:0] regs_notch_start;
  wire regs_hist_enable;
  wire [FE_HIST_LENGTH_BITS-1:0] regs_hist_length;
  wire regs_hist_restart;
  wire regs_hist_read_request;
  wire [FE_HIST_INDEX_BITS-1:0] regs_hist_index;
  wire [FE_NOTCH_SECTIONS*FE_NOTCH_THETA_BITS-1:0] notch_theta;
  wire [FE_NOTCH_SECTIONS*FE_NOTCH_DEPTH_BITS-1:0] notch_depth;
  wire [FE_HIST_STATUS_BITS-1:0] hist_windows;
  wire hist_read_done;
  wire [FE_HIST_COUNT_BITS-1:0] hist_read_count;

  ml_fe_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fe_reg_request        (fe_reg_request),
      .ureg_write            (ureg_write),
      .ureg_address          (ureg_address),
      .ureg_write_data       (ureg_write_data),
      .fe_reg_done           (fe_reg_done),
      .fe_reg_error          (fe_reg_error),
      .fe_reg_read_data      (fe_reg_read_data),
      .cfg_apply             (cfg_apply),
      .regs_blank_enable     (regs_blank_enable),
      .regs_blank_threshold  (regs_blank_threshold),
      .regs_blank_hold       (regs_blank_hold),
      .regs_notch_enable     (regs_notch_enable),
      .regs_notch_rate       (regs_notch_rate),
      .regs_notch_start      (regs_notch_start),
      .regs_hist_enable      (regs_hist_enable),
      .regs_hist_length      (regs_hist_length),
      .regs_hist_restart     (regs_hist_restart),
      .regs_hist_read_request(regs_hist_read_request),
      .regs_hist_index       (regs_hist_index),
      .notch_theta           (notch_theta),
      .notch_depth           (notch_depth),
      .hist_windows          (hist_windows),
      .hist_read_done        (hist_read_done),
      .hist_read_count       (hist_read_count)
  );

  // PULSE BLANKING
  wire blank_input;
  wire blank_window;
  wire fe_input_marked;
  reg  fe_marked;  // gap or blanked input of this slot

  ml_fe_blank u_blank (
      .clk               (clk),
      .rst_n             (rst_n),
      .blank_input_valid (fe_input_valid),
      .blank_input_gap   (fe_input_gap),
      .blank_input_sample(fe_input_sample),
      .blank_enable      (regs_blank_enable),
      .blank_threshold   (regs_blank_threshold),
      .blank_hold        (regs_blank_hold),
      .blank_input       (blank_input),
      .blank_window      (blank_window)
  );

  assign fe_input_marked = fe_input_gap || blank_input;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_marked <= 1'b1;
    end else if (fe_input_valid) begin
      fe_marked <= fe_input_marked;
    end
  end

  // PAIR SETTINGS
  // Gain and marking of tracking sample m are fixed at input 2m+1
  reg fe_gap_even;
  reg fe_mark_pair;
  reg fe_blank_pair;
  reg [FE_GAIN_BITS-1:0] fe_gain_pair;
  reg [ML_INDEX_BITS-1:0] fe_index_pair;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_gap_even   <= 1'b1;
      fe_mark_pair  <= 1'b1;
      fe_blank_pair <= 1'b0;
    end else if (fe_input_valid && fe_input_odd) begin
      fe_mark_pair  <= fe_gap_even || fe_input_gap;
      fe_blank_pair <= blank_window;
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
      .dc_input_gap   (fe_input_marked),
      .dc_input_odd   (fe_input_odd),
      .dc_enable      (cfg_dc_enable),
      .dc_shift       (cfg_dc_shift),
      .dc_y_valid     (dc_y_valid),
      .dc_y_component (dc_y_component),
      .dc_y_odd       (dc_y_odd),
      .dc_y           (dc_y)
  );

  // NOTCH
  // Its two cycles of latency are in FE_CYCLE_MAC_FIRST and FE_TRACK_LATENCY
  ml_fe_notch u_notch (
      .clk                (clk),
      .rst_n              (rst_n),
      .notch_phase        (fe_slot_phase),
      .notch_y_valid      (dc_y_valid),
      .notch_y_component  (dc_y_component),
      .notch_y_odd        (dc_y_odd),
      .notch_y            (dc_y),
      .notch_marked       (fe_marked),
      .notch_enable       (regs_notch_enable),
      .notch_rate         (regs_notch_rate),
      .notch_start        (regs_notch_start),
      .notch_out_valid    (notch_out_valid),
      .notch_out_component(notch_out_component),
      .notch_out_odd      (notch_out_odd),
      .notch_out          (notch_out),
      .notch_theta        (notch_theta),
      .notch_depth        (notch_depth)
  );

  // HALF-BAND
  ml_fe_halfband u_halfband (
      .clk           (clk),
      .rst_n         (rst_n),
      .hb_cycle      (fe_cycle),
      .hb_y_valid    (notch_out_valid),
      .hb_y_component(notch_out_component),
      .hb_y_odd      (notch_out_odd),
      .hb_y          (notch_out),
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
      .rq_blank      (fe_blank_pair),
      .rq_index      (fe_index_pair),
      .track_valid   (track_valid),
      .track_sample  (track_sample),
      .track_index   (track_index)
  );

  // CIC
  ml_fe_cic u_cic (
      .clk         (clk),
      .rst_n       (rst_n),
      .track_valid (track_valid),
      .track_sample(track_sample),
      .acq_valid   (acq_valid),
      .acq_sample  (acq_sample),
      .acq_index   (acq_index)
  );

  // HISTOGRAMS
  ml_fe_hist u_hist (
      .clk              (clk),
      .rst_n            (rst_n),
      .hist_phase       (fe_slot_phase),
      .hist_input_valid (fe_input_valid),
      .hist_input_gap   (fe_input_gap),
      .hist_input_sample(fe_input_sample),
      .hist_enable      (regs_hist_enable),
      .hist_length      (regs_hist_length),
      .hist_restart     (regs_hist_restart),
      .hist_read_request(regs_hist_read_request),
      .hist_read_index  (regs_hist_index),
      .hist_read_done   (hist_read_done),
      .hist_read_count  (hist_read_count),
      .hist_windows     (hist_windows),
      .hist_event       (fe_irq_event)
  );

endmodule
