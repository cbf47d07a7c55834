// Sample and cycle time, the 1.5 s frame and the PPS schedule.
module ml_time_base (
    clk,
    rst_n,
    track_valid,
    track_index,
    base_write_data,
    base_write_frame_sample,
    base_write_frame_phase,
    base_write_pps_ctrl,
    base_write_pps_next_sample,
    base_write_pps_next_cycle,
    base_write_pps_period,
    base_write_pps_width,
    time_sample,
    time_cycle,
    time_frame,
    frame_set_sample,
    frame_set_phase,
    frame_armed,
    frame_missed,
    pps_enable,
    pps_next_sample,
    pps_next_cycle,
    pps_period_samples,
    pps_period_cycles,
    pps_width,
    pps_missed,
    pps
);

  `include "ml_sizes.vh"
  `include "ml_time.vh"

  input wire clk;
  input wire rst_n;
  input wire track_valid;
  input wire [ML_INDEX_BITS-1:0] track_index;

  // SETTINGS
  input wire [ML_AXIL_DATA_BITS-1:0] base_write_data;
  input wire base_write_frame_sample;
  input wire base_write_frame_phase;
  input wire base_write_pps_ctrl;
  input wire base_write_pps_next_sample;
  input wire base_write_pps_next_cycle;
  input wire base_write_pps_period;
  input wire base_write_pps_width;

  // TIME
  output reg [ML_INDEX_BITS-1:0] time_sample;
  output reg [TIME_CYCLE_BITS-1:0] time_cycle;
  output reg [FRAME_BITS-1:0] time_frame;

  // FRAME SET
  output reg [ML_INDEX_BITS-1:0] frame_set_sample;
  output reg [FRAME_BITS-1:0] frame_set_phase;
  output reg frame_armed;
  output reg frame_missed;

  // PPS
  output reg pps_enable;
  output reg [ML_INDEX_BITS-1:0] pps_next_sample;
  output reg [TIME_CYCLE_BITS-1:0] pps_next_cycle;
  output reg [PPS_PERIOD_SAMPLE_BITS-1:0] pps_period_samples;
  output reg [TIME_CYCLE_BITS-1:0] pps_period_cycles;
  output reg [PPS_WIDTH_BITS-1:0] pps_width;
  output reg pps_missed;
  output reg pps;

  localparam [ML_INDEX_BITS-1:0] PPS_PERIOD_RESET = 32'd20460000;
  localparam [PPS_WIDTH_BITS-1:0] PPS_WIDTH_RESET = 27'd53196000;
  localparam [TIME_CYCLE_BITS:0] CYCLES_PER_SAMPLE = 6'd26;

  // TIME
  reg time_started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_sample  <= {ML_INDEX_BITS{1'b0}};
      time_cycle   <= {TIME_CYCLE_BITS{1'b0}};
      time_started <= 1'b0;
    end else if (track_valid) begin
      time_sample  <= track_index;
      time_cycle   <= {TIME_CYCLE_BITS{1'b0}};
      time_started <= 1'b1;
    end else if (time_cycle != TIME_CYCLE_SATURATED) begin
      time_cycle <= time_cycle + 1'b1;
    end
  end

  // FRAME
  wire [ML_INDEX_BITS-1:0] frame_distance = track_index - frame_set_sample;
  wire frame_match = track_valid && frame_armed && track_index == frame_set_sample;
  wire frame_past = track_valid && frame_armed && !frame_match && !frame_distance[ML_INDEX_BITS-1];
  wire [FRAME_BITS-1:0] frame_next = time_frame == FRAME_LAST ? {FRAME_BITS{1'b0}} :
      time_frame + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_frame <= {FRAME_BITS{1'b0}};
    end else if (frame_match) begin
      time_frame <= frame_set_phase;
    end else if (track_valid && time_started) begin
      time_frame <= frame_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_set_sample <= {ML_INDEX_BITS{1'b0}};
      frame_set_phase  <= {FRAME_BITS{1'b0}};
      frame_armed      <= 1'b0;
      frame_missed     <= 1'b0;
    end else begin
      if (base_write_frame_sample) begin
        frame_set_sample <= base_write_data;
      end
      if (base_write_frame_phase) begin
        frame_set_phase <= base_write_data[FRAME_BITS-1:0];
        frame_armed     <= 1'b1;
        frame_missed    <= 1'b0;
      end else if (frame_match) begin
        frame_armed <= 1'b0;
      end else if (frame_past) begin
        frame_armed  <= 1'b0;
        frame_missed <= 1'b1;
      end
    end
  end

  // PPS EDGE
  reg pps_advance;
  reg [PPS_WIDTH_BITS-1:0] pps_count;

  wire pps_edge = pps_enable && time_sample == pps_next_sample && time_cycle == pps_next_cycle;
  wire [ML_INDEX_BITS-1:0] pps_distance = track_index - pps_next_sample;
  wire pps_past = track_valid && pps_enable && !pps_edge && !pps_advance &&
      pps_distance != {ML_INDEX_BITS{1'b0}} && !pps_distance[ML_INDEX_BITS-1];

  // NEXT EDGE
  // The edge is advanced one cycle after it, so the compare and the add never
  // share a cycle. Edges are at least two samples apart.
  wire [TIME_CYCLE_BITS:0] cycle_sum = {1'b0, pps_next_cycle} + {1'b0, pps_period_cycles};
  wire cycle_carry = cycle_sum >= CYCLES_PER_SAMPLE;
  wire [TIME_CYCLE_BITS:0] cycle_wrapped = cycle_carry ? cycle_sum - CYCLES_PER_SAMPLE : cycle_sum;
  wire unused_cycle = &{1'b0, cycle_wrapped[TIME_CYCLE_BITS]};
  wire [ML_INDEX_BITS-1:0] sample_sum = pps_next_sample +
      {{(ML_INDEX_BITS - PPS_PERIOD_SAMPLE_BITS) {1'b0}}, pps_period_samples} +
      {{(ML_INDEX_BITS - 1) {1'b0}}, cycle_carry};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_advance <= 1'b0;
      pps_enable <= 1'b0;
      pps_missed <= 1'b0;
      pps_next_sample <= {ML_INDEX_BITS{1'b0}};
      pps_next_cycle <= {TIME_CYCLE_BITS{1'b0}};
      pps_period_samples <= PPS_PERIOD_RESET[PPS_PERIOD_SAMPLE_BITS-1:0];
      pps_period_cycles <= {TIME_CYCLE_BITS{1'b0}};
      pps_width <= PPS_WIDTH_RESET;
    end else begin
      pps_advance <= pps_edge;

      if (base_write_pps_ctrl) begin
        pps_enable <= base_write_data[0];
        if (base_write_data[0]) begin
          pps_missed <= 1'b0;
        end
      end else if (pps_past) begin
        pps_enable <= 1'b0;
        pps_missed <= 1'b1;
      end

      if (base_write_pps_next_sample) begin
        pps_next_sample <= base_write_data;
      end else if (pps_advance) begin
        pps_next_sample <= sample_sum;
      end
      if (base_write_pps_next_cycle) begin
        pps_next_cycle <= base_write_data[TIME_CYCLE_BITS-1:0];
      end else if (pps_advance) begin
        pps_next_cycle <= cycle_wrapped[TIME_CYCLE_BITS-1:0];
      end

      if (base_write_pps_period) begin
        pps_period_samples <= base_write_data[PPS_PERIOD_SAMPLE_BITS-1:0];
        pps_period_cycles  <= base_write_data[PPS_PERIOD_CYCLE_LSB+:TIME_CYCLE_BITS];
      end
      if (base_write_pps_width) begin
        pps_width <= base_write_data[PPS_WIDTH_BITS-1:0];
      end
    end
  end

  // PULSE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_count <= {PPS_WIDTH_BITS{1'b0}};
      pps <= 1'b0;
    end else if (pps_edge) begin
      pps_count <= pps_width;
      pps <= pps_width != {PPS_WIDTH_BITS{1'b0}};
    end else begin
      if (pps_count != {PPS_WIDTH_BITS{1'b0}}) begin
        pps_count <= pps_count - 1'b1;
      end
      pps <= pps_count > {{(PPS_WIDTH_BITS - 1) {1'b0}}, 1'b1};
    end
  end

endmodule
