// Half-band decimator of one band, one shift-add MAC for each of I and Q.
module ml_fe_halfband (
    clk,
    rst_n,
    hb_cycle,
    hb_y_valid,
    hb_y_component,
    hb_y_odd,
    hb_y,
    hb_z_valid,
    hb_z_component,
    hb_z
);

  `include "ml_fe.vh"

  input wire clk;
  input wire rst_n;
  input wire [FE_CYCLE_BITS-1:0] hb_cycle;
  input wire hb_y_valid;
  input wire hb_y_component;
  input wire hb_y_odd;
  input signed [FE_Y_BITS-1:0] hb_y;
  output wire hb_z_valid;
  output wire hb_z_component;
  output signed [FE_Z_BITS-1:0] hb_z;

  localparam integer FE_COMPONENTS = 2;
  localparam [FE_CYCLE_BITS-1:0] FE_MAC_FIRST = FE_CYCLE_MAC_FIRST[FE_CYCLE_BITS-1:0];

  // MICROCODE
  // Step 0 starts when the newest odd input is in place for I. Steps 0 and 1
  // finish tracking sample m, steps 2 to 18 collect every term of m + 1 that
  // does not need its newest odd input.
  wire [FE_HB_STEP_BITS-1:0] hb_step;
  reg [FE_HB_SOURCE_BITS-1:0] hb_source;
  reg [FE_HB_SHIFT_BITS-1:0] hb_shift;
  reg hb_negate;
  reg hb_load;
  reg hb_last;
  reg hb_enable;

  assign hb_step = hb_cycle - FE_MAC_FIRST;

  always @(*) begin
    hb_source = FE_HB_SOURCE_ODD0;
    hb_shift  = 4'd0;
    hb_negate = 1'b0;
    hb_load   = 1'b0;
    hb_last   = 1'b0;
    hb_enable = 1'b1;
    case (hb_step)
      // 3 y[2m+1]
      5'd0: hb_shift = 4'd1;
      5'd1: hb_last = 1'b1;

      // 256 y[2m-2]
      5'd2: begin
        hb_source = FE_HB_SOURCE_EVEN1;
        hb_shift  = 4'd8;
        hb_load   = 1'b1;
      end

      // -25 y[2m+1]
      5'd3: begin
        hb_shift  = 4'd4;
        hb_negate = 1'b1;
      end
      5'd4: begin
        hb_shift  = 4'd3;
        hb_negate = 1'b1;
      end
      5'd5: hb_negate = 1'b1;

      // 150 y[2m-1]
      5'd6: begin
        hb_source = FE_HB_SOURCE_ODD1;
        hb_shift  = 4'd7;
      end
      5'd7: begin
        hb_source = FE_HB_SOURCE_ODD1;
        hb_shift  = 4'd4;
      end
      5'd8: begin
        hb_source = FE_HB_SOURCE_ODD1;
        hb_shift  = 4'd2;
      end
      5'd9: begin
        hb_source = FE_HB_SOURCE_ODD1;
        hb_shift  = 4'd1;
      end

      // 150 y[2m-3]
      5'd10: begin
        hb_source = FE_HB_SOURCE_ODD2;
        hb_shift  = 4'd7;
      end
      5'd11: begin
        hb_source = FE_HB_SOURCE_ODD2;
        hb_shift  = 4'd4;
      end
      5'd12: begin
        hb_source = FE_HB_SOURCE_ODD2;
        hb_shift  = 4'd2;
      end
      5'd13: begin
        hb_source = FE_HB_SOURCE_ODD2;
        hb_shift  = 4'd1;
      end

      // -25 y[2m-5]
      5'd14: begin
        hb_source = FE_HB_SOURCE_ODD3;
        hb_shift  = 4'd4;
        hb_negate = 1'b1;
      end
      5'd15: begin
        hb_source = FE_HB_SOURCE_ODD3;
        hb_shift  = 4'd3;
        hb_negate = 1'b1;
      end
      5'd16: begin
        hb_source = FE_HB_SOURCE_ODD3;
        hb_negate = 1'b1;
      end

      // 3 y[2m-7]
      5'd17: begin
        hb_source = FE_HB_SOURCE_ODD4;
        hb_shift  = 4'd1;
      end
      5'd18: hb_source = FE_HB_SOURCE_ODD4;

      default: hb_enable = 1'b0;
    endcase
  end

  // Q follows the same steps one cycle later
  reg [FE_HB_SOURCE_BITS-1:0] hb_source_q;
  reg [FE_HB_SHIFT_BITS-1:0] hb_shift_q;
  reg hb_negate_q;
  reg hb_load_q;
  reg hb_last_q;
  reg hb_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_load_q   <= 1'b0;
      hb_last_q   <= 1'b0;
      hb_enable_q <= 1'b0;
    end else begin
      hb_load_q   <= hb_load;
      hb_last_q   <= hb_last;
      hb_enable_q <= hb_enable;
    end
  end

  always @(posedge clk) begin
    hb_source_q <= hb_source;
    hb_shift_q  <= hb_shift;
    hb_negate_q <= hb_negate;
  end

  // COMPONENT DATAPATHS
  wire [FE_COMPONENTS-1:0] hb_done;
  wire [FE_Z_BITS*FE_COMPONENTS-1:0] hb_sum;

  genvar component;
  generate
    for (component = 0; component < FE_COMPONENTS; component = component + 1) begin : g_component
      wire [FE_HB_SOURCE_BITS-1:0] mac_source;
      wire [FE_HB_SHIFT_BITS-1:0] mac_shift;
      wire mac_negate;
      wire mac_load;
      wire mac_last;
      wire mac_enable;
      wire history_shift;
      reg [FE_Y_BITS*FE_HB_ODD_TAPS-1:0] history_odd;  // newest in the low bits
      reg [FE_Y_BITS*FE_HB_EVEN_TAPS-1:0] history_even;
      reg signed [FE_Y_BITS-1:0] mac_tap;
      wire signed [FE_Z_BITS-1:0] mac_term;
      reg signed [FE_Z_BITS-1:0] mac_operand_s1;
      reg mac_negate_s1;
      reg mac_load_s1;
      reg mac_last_s1;
      reg mac_enable_s1;
      wire signed [FE_Z_BITS-1:0] mac_base_s1;
      reg signed [FE_Z_BITS-1:0] mac_sum_s2;
      reg mac_done_s2;

      if (component == 0) begin : g_first
        assign mac_source = hb_source;
        assign mac_shift  = hb_shift;
        assign mac_negate = hb_negate;
        assign mac_load   = hb_load;
        assign mac_last   = hb_last;
        assign mac_enable = hb_enable;
      end else begin : g_second
        assign mac_source = hb_source_q;
        assign mac_shift  = hb_shift_q;
        assign mac_negate = hb_negate_q;
        assign mac_load   = hb_load_q;
        assign mac_last   = hb_last_q;
        assign mac_enable = hb_enable_q;
      end

      // History
      // Inputs before the first slot after reset count as zero
      assign history_shift = hb_y_valid && hb_y_component == component;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          history_odd  <= {FE_Y_BITS * FE_HB_ODD_TAPS{1'b0}};
          history_even <= {FE_Y_BITS * FE_HB_EVEN_TAPS{1'b0}};
        end else if (history_shift && hb_y_odd) begin
          history_odd <= {history_odd[FE_Y_BITS*(FE_HB_ODD_TAPS-1)-1:0], hb_y};
        end else if (history_shift) begin
          history_even <= {history_even[FE_Y_BITS*(FE_HB_EVEN_TAPS-1)-1:0], hb_y};
        end
      end

      // Operand
      always @(*) begin
        case (mac_source)
          FE_HB_SOURCE_ODD1:  mac_tap = history_odd[FE_Y_BITS+:FE_Y_BITS];
          FE_HB_SOURCE_ODD2:  mac_tap = history_odd[2*FE_Y_BITS+:FE_Y_BITS];
          FE_HB_SOURCE_ODD3:  mac_tap = history_odd[3*FE_Y_BITS+:FE_Y_BITS];
          FE_HB_SOURCE_ODD4:  mac_tap = history_odd[4*FE_Y_BITS+:FE_Y_BITS];
          FE_HB_SOURCE_EVEN1: mac_tap = history_even[FE_Y_BITS+:FE_Y_BITS];
          default:            mac_tap = history_odd[FE_Y_BITS-1:0];
        endcase
      end

      assign mac_term = {{(FE_Z_BITS - FE_Y_BITS) {mac_tap[FE_Y_BITS-1]}}, mac_tap} <<< mac_shift;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mac_negate_s1 <= 1'b0;
          mac_load_s1   <= 1'b0;
          mac_last_s1   <= 1'b0;
          mac_enable_s1 <= 1'b0;
        end else begin
          mac_negate_s1 <= mac_negate;
          mac_load_s1   <= mac_load;
          mac_last_s1   <= mac_last;
          mac_enable_s1 <= mac_enable;
        end
      end

      // A negative term is inverted here and takes its +1 as the carry in of
      // the accumulator, which keeps the increment out of the operand path.
      always @(posedge clk) begin
        mac_operand_s1 <= mac_term ^ {FE_Z_BITS{mac_negate}};
      end

      // Accumulator
      // It starts from zero after reset because the terms of the first
      // tracking sample that fall before reset are never added.
      assign mac_base_s1 = mac_load_s1 ? {FE_Z_BITS{1'b0}} : mac_sum_s2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mac_sum_s2  <= {FE_Z_BITS{1'b0}};
          mac_done_s2 <= 1'b0;
        end else begin
          mac_done_s2 <= mac_last_s1;
          if (mac_enable_s1) begin
            mac_sum_s2 <= mac_base_s1 + mac_operand_s1 + {{(FE_Z_BITS - 1) {1'b0}}, mac_negate_s1};
          end
        end
      end

      assign hb_done[component] = mac_done_s2;
      assign hb_sum[component*FE_Z_BITS+:FE_Z_BITS] = mac_sum_s2;
    end
  endgenerate

  // OUTPUT
  // I and Q finish in consecutive cycles
  assign hb_z_valid = |hb_done;
  assign hb_z_component = hb_done[1];
  assign hb_z = hb_done[1] ? hb_sum[FE_Z_BITS+:FE_Z_BITS] : hb_sum[FE_Z_BITS-1:0];

endmodule
