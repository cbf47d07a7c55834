// Bank addresses and lane rotation of one butterfly.
module ml_fft_address (
    address_butterfly,
    address_pass,
    address_bank,
    address_rotation
);

  `include "ml_fft.vh"

  input wire [FFT_ADDRESS_BITS-1:0] address_butterfly;
  input wire [FFT_PASS_BITS-1:0] address_pass;
  output wire [FFT_WORD_POINTS*FFT_ADDRESS_BITS-1:0] address_bank;  // bank b in bits 10b+9:10b
  output wire [FFT_LANE_BITS-1:0] address_rotation;  // bank of lane 0

  localparam integer LANES = FFT_WORD_POINTS;
  localparam integer INDEX_BITS = FFT_POINT_INDEX_BITS;
  localparam integer BANK_ADDRESS_BITS = FFT_ADDRESS_BITS;

  // Point index of a lane, with the lane as the base-4 digit of the pass stride.
  function [INDEX_BITS-1:0] lane_index;
    input [BANK_ADDRESS_BITS-1:0] butterfly;
    input [FFT_PASS_BITS-1:0] pass;
    input [FFT_LANE_BITS-1:0] lane;
    begin
      case (pass)
        3'd0: lane_index = {lane, butterfly};
        3'd1: lane_index = {butterfly[9:8], lane, butterfly[7:0]};
        3'd2: lane_index = {butterfly[9:6], lane, butterfly[5:0]};
        3'd3: lane_index = {butterfly[9:4], lane, butterfly[3:0]};
        3'd4: lane_index = {butterfly[9:2], lane, butterfly[1:0]};
        default: lane_index = {butterfly, lane};
      endcase
    end
  endfunction

  // ROTATION
  // Banks follow the digit sum modulo 4, and the inserted digit is the lane.
  wire [1:0] rotation = address_butterfly[1:0] + address_butterfly[3:2] +
      address_butterfly[5:4] + address_butterfly[7:6] + address_butterfly[9:8];

  assign address_rotation = rotation;

  // BANK ADDRESSES
  genvar bank;
  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_bank
      wire [1:0] lane = bank[1:0] - rotation;
      wire [INDEX_BITS-1:0] index = lane_index(address_butterfly, address_pass, lane);

      assign address_bank[bank*BANK_ADDRESS_BITS+:BANK_ADDRESS_BITS] = index[INDEX_BITS-1:2];

      wire unused_digit = &{1'b0, index[1:0]};
    end
  endgenerate

endmodule
