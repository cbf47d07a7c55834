// Carrier and code NCOs and the dither generator of the engine.
module ml_corr_nco (
    clk,
    rst_n,
    nco_load_valid,
    nco_load_index,
    nco_load_data,
    nco_promote,
    nco_valid_s1,
    nco_quadrant_s2,
    nco_fraction_s2,
    nco_dither_s2,
    nco_advance_s2,
    nco_phase,
    nco_cycles,
    nco_fraction,
    nco_chip_count,
    nco_carrier_rate,
    nco_code_rate,
    nco_step_rate,
    nco_dither_state
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_engine.vh"
  `include "ml_cmd.vh"

  input wire clk;
  input wire rst_n;
  input wire nco_load_valid;
  input wire [ML_CTX_INDEX_BITS-1:0] nco_load_index;
  input wire [ML_CTX_WORD_BITS-1:0] nco_load_data;
  input wire nco_promote;
  input wire nco_valid_s1;
  output reg [QUADRANT_BITS-1:0] nco_quadrant_s2;
  output reg [REPLICA_TOP_BITS-1:0] nco_fraction_s2;
  output reg [REPLICA_TOP_BITS-1:0] nco_dither_s2;
  output reg nco_advance_s2;
  output wire [ML_NCO_BITS-1:0] nco_phase;
  output wire [ML_NCO_BITS-1:0] nco_cycles;
  output wire [ML_NCO_BITS-1:0] nco_fraction;
  output wire [ML_NCO_BITS-1:0] nco_chip_count;
  output wire [ML_NCO_BITS-1:0] nco_carrier_rate;
  output wire [ML_NCO_BITS-1:0] nco_code_rate;  // active rate as stored
  output wire [ML_NCO_BITS-1:0] nco_step_rate;  // rate added to the code fraction
  output wire [ML_NCO_BITS-1:0] nco_dither_state;

  reg  [ML_NCO_BITS-1:0] nco_phase_q;
  reg  [ML_NCO_BITS-1:0] nco_cycles_q;
  reg  [ML_NCO_BITS-1:0] nco_fraction_q;
  reg  [ML_NCO_BITS-1:0] nco_chip_count_q;
  reg  [ML_NCO_BITS-1:0] nco_carrier_rate_q;
  reg  [ML_NCO_BITS-1:0] nco_code_rate_q;
  reg  [ML_NCO_BITS-1:0] nco_dither_q;
  reg                    nco_cycle_up_s2;
  reg                    nco_cycle_down_s2;

  wire                   load_phase = nco_load_valid && nco_load_index == WORD_PHASE;
  wire                   load_pending = nco_load_valid && nco_load_index == WORD_PENDING;
  wire                   load_rate = nco_load_valid && nco_load_index == WORD_RATE;

  // PHASE ACCUMULATORS
  wire [  ML_NCO_BITS:0] carrier_sum = {1'b0, nco_phase_q} + {1'b0, nco_carrier_rate_q};
  wire [  ML_NCO_BITS:0] code_sum = {1'b0, nco_fraction_q} + {1'b0, nco_code_rate_q};
  wire                   carrier_negative = nco_carrier_rate_q[ML_NCO_BITS-1];

  // DITHER XORSHIFT
  wire [ML_NCO_BITS-1:0] xorshift1 = nco_dither_q ^ (nco_dither_q << 13);
  wire [ML_NCO_BITS-1:0] xorshift2 = xorshift1 ^ (xorshift1 >> 17);
  wire [ML_NCO_BITS-1:0] xorshift3 = xorshift2 ^ (xorshift2 << 5);

  // STAGE 1
  always @(posedge clk) begin
    if (load_phase) begin
      nco_phase_q    <= nco_load_data[CTX_CARRIER_PHASE_LSB+:ML_NCO_BITS];
      nco_fraction_q <= nco_load_data[CTX_CODE_FRACTION_LSB+:ML_NCO_BITS];
    end else if (nco_valid_s1) begin
      nco_phase_q    <= carrier_sum[ML_NCO_BITS-1:0];
      nco_fraction_q <= code_sum[ML_NCO_BITS-1:0];
    end
  end

  always @(posedge clk) begin
    if (load_rate) begin
      nco_dither_q <= nco_load_data[CTX_DITHER_STATE_LSB+:ML_NCO_BITS];
    end else if (nco_valid_s1) begin
      nco_dither_q <= xorshift3;
    end
  end

  // CODE MOVE
  // A promoted update with a move adds +/- 2^22 to the code rate for the
  // whole block. It is added at word 4, so the sample adder stays a single
  // add, and taken off again for the store.
  localparam integer MOVE_BITS = 2;
  reg [MOVE_BITS-1:0] nco_move_loaded;
  reg [MOVE_BITS-1:0] nco_move_q;

  function automatic [ML_NCO_BITS-1:0] move_delta;
    input [MOVE_BITS-1:0] move;
    begin
      case (move)
        MOVE_AHEAD: move_delta = {{(ML_NCO_BITS - 1) {1'b0}}, 1'b1} << MOVE_RATE_SHIFT;
        MOVE_BACK: move_delta = {ML_NCO_BITS{1'b1}} << MOVE_RATE_SHIFT;
        default: move_delta = {ML_NCO_BITS{1'b0}};
      endcase
    end
  endfunction

  always @(posedge clk) begin
    if (load_pending) begin
      nco_move_loaded <=
          nco_load_data[(CTX_LANE_PEND_BLOCK%ML_CTX_LANES)*ML_CTX_LANE_BITS+NCO_MOVE_LSB+:MOVE_BITS];
    end
    if (load_rate) begin
      nco_move_q <= nco_promote ? nco_move_loaded : MOVE_NONE;
    end
  end

  // The pending rates are taken at word 2 and kept at word 4 when promoted,
  // so the effective block never has to wait for word 4.
  always @(posedge clk) begin
    if (load_pending) begin
      nco_carrier_rate_q <=
          nco_load_data[(CTX_LANE_PEND_CARRIER%ML_CTX_LANES)*ML_CTX_LANE_BITS+:ML_NCO_BITS];
      nco_code_rate_q <=
          nco_load_data[(CTX_LANE_PEND_CODE%ML_CTX_LANES)*ML_CTX_LANE_BITS+:ML_NCO_BITS];
    end else if (load_rate && !nco_promote) begin
      nco_carrier_rate_q <= nco_load_data[CTX_CARRIER_RATE_LSB+:ML_NCO_BITS];
      nco_code_rate_q    <= nco_load_data[CTX_CODE_RATE_LSB+:ML_NCO_BITS];
    end else if (load_rate) begin
      nco_code_rate_q <= nco_code_rate_q + move_delta(nco_move_loaded);
    end
  end

  always @(posedge clk) begin
    nco_quadrant_s2 <= nco_phase_q[ML_NCO_BITS-1-:QUADRANT_BITS];
    nco_fraction_s2 <= nco_fraction_q[ML_NCO_BITS-1-:REPLICA_TOP_BITS];
    nco_dither_s2   <= xorshift3[ML_NCO_BITS-1-:REPLICA_TOP_BITS];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_advance_s2    <= 1'b0;
      nco_cycle_up_s2   <= 1'b0;
      nco_cycle_down_s2 <= 1'b0;
    end else begin
      nco_advance_s2    <= nco_valid_s1 && code_sum[ML_NCO_BITS];
      nco_cycle_up_s2   <= nco_valid_s1 && !carrier_negative && carrier_sum[ML_NCO_BITS];
      nco_cycle_down_s2 <= nco_valid_s1 && carrier_negative && !carrier_sum[ML_NCO_BITS];
    end
  end

  // STAGE 2
  always @(posedge clk) begin
    if (load_phase) begin
      nco_cycles_q     <= nco_load_data[CTX_CARRIER_CYCLES_LSB+:ML_NCO_BITS];
      nco_chip_count_q <= nco_load_data[CTX_CHIP_COUNT_LSB+:ML_NCO_BITS];
    end else begin
      if (nco_cycle_up_s2) begin
        nco_cycles_q <= nco_cycles_q + 1'b1;
      end else if (nco_cycle_down_s2) begin
        nco_cycles_q <= nco_cycles_q - 1'b1;
      end
      if (nco_advance_s2) begin
        nco_chip_count_q <= nco_chip_count_q + 1'b1;
      end
    end
  end

  assign nco_phase = nco_phase_q;
  assign nco_cycles = nco_cycles_q;
  assign nco_fraction = nco_fraction_q;
  assign nco_chip_count = nco_chip_count_q;
  assign nco_carrier_rate = nco_carrier_rate_q;
  assign nco_code_rate = nco_code_rate_q - move_delta(nco_move_q);
  assign nco_step_rate = nco_code_rate_q;
  assign nco_dither_state = nco_dither_q;

endmodule
