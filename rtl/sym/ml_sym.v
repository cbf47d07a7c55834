// Symbol path with its copy of the channel generations.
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

  localparam integer GENERATION_VECTOR_BITS = ML_CHANNELS * ML_GENERATION_BITS;
  localparam [ML_CHANNEL_BITS-1:0] CHANNEL_LIMIT = ML_CHANNELS[ML_CHANNEL_BITS-1:0];

  // GENERATIONS
  // A copy of each scheduler's generations, kept in flops because all three
  // bands can change one in the same cycle and every channel reads 0 after reset.
  reg [GENERATION_VECTOR_BITS-1:0] sym_generations[0:ML_BANDS-1];
  wire [ML_CHANNEL_BITS-1:0] event_channel[0:ML_BANDS-1];
  integer band;

  genvar event_band;
  generate
    for (event_band = 0; event_band < ML_BANDS; event_band = event_band + 1) begin : g_event
      assign event_channel[event_band] =
          chan_event_channel[ML_CHANNEL_BITS*event_band+:ML_CHANNEL_BITS];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (band = 0; band < ML_BANDS; band = band + 1) begin
        sym_generations[band] <= {GENERATION_VECTOR_BITS{1'b0}};
      end
    end else begin
      for (band = 0; band < ML_BANDS; band = band + 1) begin
        if (chan_event_valid[band] && event_channel[band] < CHANNEL_LIMIT) begin
          sym_generations[band][ML_GENERATION_BITS*event_channel[band]+:ML_GENERATION_BITS] <=
              chan_event_generation[ML_GENERATION_BITS*band+:ML_GENERATION_BITS];
        end
      end
    end
  end

  function [ML_GENERATION_BITS-1:0] generation_of;
    input [GENERATION_VECTOR_BITS-1:0] vector;
    input [ML_CHANNEL_BITS-1:0] channel;
    begin
      generation_of = {ML_GENERATION_BITS{1'b0}};
      if (channel < CHANNEL_LIMIT) begin
        generation_of = vector[ML_GENERATION_BITS*channel+:ML_GENERATION_BITS];
      end
    end
  endfunction

  wire [6:0] job_lookup_channel;
  wire [6:0] reg_select;
  wire [3:0] job_lookup_generation = job_lookup_channel[6:5] == 2'd3 ? 4'd0 : generation_of(
      sym_generations[job_lookup_channel[6:5]], job_lookup_channel[4:0]
  );
  wire [3:0] reg_select_generation = reg_select[6:5] == 2'd3 ? 4'd0 : generation_of(
      sym_generations[reg_select[6:5]], reg_select[4:0]
  );

  // REGISTERS
  wire [6:0] reg_g1;
  wire [6:0] reg_g2;
  wire [5:0] reg_sync_threshold;
  wire [9:0] reg_secondary;
  wire [7:0] reg_power_dumps;
  wire [7:0] reg_message_steps;
  wire [2:0] reg_coded_shift;
  wire [7:0] job_count;
  wire job_config_read;
  wire [6:0] job_config_channel;
  wire [7:0] job_config_data;
  wire job_status_write;
  wire [6:0] job_status_channel;
  wire [11:0] job_status_data;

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
      .reg_g1               (reg_g1),
      .reg_g2               (reg_g2),
      .reg_sync_threshold   (reg_sync_threshold),
      .reg_secondary        (reg_secondary),
      .reg_power_dumps      (reg_power_dumps),
      .reg_message_steps    (reg_message_steps),
      .reg_coded_shift      (reg_coded_shift),
      .reg_select           (reg_select),
      .reg_select_generation(reg_select_generation),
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
  wire [5:0] vit_slot;
  wire [4:0] vit_pointer;
  wire vit_first;
  wire [7:0] vit_norm;
  wire vit_trace;
  wire vit_sign1;
  wire [2:0] vit_magnitude1;
  wire vit_sign2;
  wire [2:0] vit_magnitude2;
  wire [6:0] vit_g1;
  wire [6:0] vit_g2;
  wire vit_done;
  wire [7:0] vit_norm_next;
  wire [5:0] vit_best;
  wire vit_bit;

  ml_sym_job u_job (
      .clk                  (clk),
      .rst_n                (rst_n),
      .soft_valid           (soft_valid),
      .soft_ready           (soft_ready),
      .soft_data            (soft_data),
      .job_lookup_channel   (job_lookup_channel),
      .job_lookup_generation(job_lookup_generation),
      .job_config_read      (job_config_read),
      .job_config_channel   (job_config_channel),
      .job_config_data      (job_config_data),
      .job_status_write     (job_status_write),
      .job_status_channel   (job_status_channel),
      .job_status_data      (job_status_data),
      .reg_g1               (reg_g1),
      .reg_g2               (reg_g2),
      .reg_sync_threshold   (reg_sync_threshold),
      .reg_secondary        (reg_secondary),
      .reg_power_dumps      (reg_power_dumps),
      .reg_message_steps    (reg_message_steps),
      .reg_coded_shift      (reg_coded_shift),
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
