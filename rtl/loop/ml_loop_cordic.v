// Iterative CORDIC and divider of the loop processor, one step a cycle.
module ml_loop_cordic (
    clk,
    rst_n,
    loop_cordic_start,
    loop_cordic_kind,
    loop_cordic_x,
    loop_cordic_y,
    loop_cordic_z_write,
    loop_cordic_z_data,
    loop_cordic_busy,
    loop_cordic_cx,
    loop_cordic_cy,
    loop_cordic_cz
);

  `include "ml_loop.vh"

  input wire clk;
  input wire rst_n;
  input wire loop_cordic_start;
  input wire [CORDIC_KIND_BITS-1:0] loop_cordic_kind;
  input wire [LOOP_WORD_BITS-1:0] loop_cordic_x;
  input wire [LOOP_WORD_BITS-1:0] loop_cordic_y;
  input wire loop_cordic_z_write;
  input wire [LOOP_WORD_BITS-1:0] loop_cordic_z_data;
  output wire loop_cordic_busy;
  output wire [LOOP_WORD_BITS-1:0] loop_cordic_cx;
  output wire [LOOP_WORD_BITS-1:0] loop_cordic_cy;
  output wire [LOOP_WORD_BITS-1:0] loop_cordic_cz;

  localparam integer WORD_BITS = LOOP_WORD_BITS;
  localparam integer WIDE_BITS = LOOP_CORDIC_BITS;
  localparam integer GUARD_BITS = 2;
  localparam integer QUOTIENT_BITS = LOOP_DIVIDE_STEPS;
  localparam integer FRACTION_BITS = 16;
  localparam integer STEP_BITS = 6;
  localparam [STEP_BITS-1:0] LAST_ROTATION = LOOP_CORDIC_STEPS[STEP_BITS-1:0] - 1'b1;
  localparam [STEP_BITS-1:0] LAST_DIVISION = LOOP_DIVIDE_STEPS[STEP_BITS-1:0] - 1'b1;
  localparam [WORD_BITS-1:0] HALF_TURN = {1'b1, {(WORD_BITS - 1) {1'b0}}};
  localparam [WORD_BITS-1:0] MOST_POSITIVE = {1'b0, {(WORD_BITS - 1) {1'b1}}};
  localparam [WORD_BITS-1:0] MOST_NEGATIVE = {1'b1, {(WORD_BITS - 1) {1'b0}}};

  reg signed [WIDE_BITS-1:0] loop_cordic_x_reg;
  reg signed [WIDE_BITS-1:0] loop_cordic_y_reg;
  reg [WORD_BITS-1:0] loop_cordic_z_reg;
  reg [QUOTIENT_BITS-1:0] loop_cordic_quotient;
  reg loop_cordic_negate;
  reg [STEP_BITS-1:0] loop_cordic_step;
  reg [CORDIC_KIND_BITS-1:0] loop_cordic_mode;
  reg loop_cordic_active;

  // START VALUES
  wire signed [WIDE_BITS-1:0] loop_cordic_x_start = {
    {(WIDE_BITS - WORD_BITS - GUARD_BITS) {loop_cordic_x[WORD_BITS-1]}},
    loop_cordic_x,
    {GUARD_BITS{1'b0}}
  };
  wire signed [WIDE_BITS-1:0] loop_cordic_y_start = {
    {(WIDE_BITS - WORD_BITS - GUARD_BITS) {loop_cordic_y[WORD_BITS-1]}},
    loop_cordic_y,
    {GUARD_BITS{1'b0}}
  };
  wire        [    WORD_BITS-1:0] loop_cordic_x_magnitude = loop_cordic_x[WORD_BITS-1] ?
      {WORD_BITS{1'b0}} - loop_cordic_x : loop_cordic_x;
  wire        [    WORD_BITS-1:0] loop_cordic_y_magnitude = loop_cordic_y[WORD_BITS-1] ?
      {WORD_BITS{1'b0}} - loop_cordic_y : loop_cordic_y;

  // A vector in the left half-plane, or an angle beyond a quarter turn, is
  // first turned by half a cycle so that the iterations converge.
  wire                            loop_cordic_flip = loop_cordic_kind == CORDIC_VECTOR ?
      loop_cordic_x[WORD_BITS-1] : loop_cordic_cz[WORD_BITS-1] ^ loop_cordic_cz[WORD_BITS-2];
  wire        [    WORD_BITS-1:0] loop_cordic_z_start = loop_cordic_kind == CORDIC_VECTOR ?
      (loop_cordic_flip ? HALF_TURN : {WORD_BITS{1'b0}}) :
      (loop_cordic_flip ? loop_cordic_cz ^ HALF_TURN : loop_cordic_cz);

  // ITERATION
  wire [LOOP_SHIFT_BITS-1:0] loop_cordic_index = loop_cordic_step[4:0];
  wire [WORD_BITS-1:0] loop_cordic_angle = LOOP_ATAN_TABLE[WORD_BITS*loop_cordic_index+:WORD_BITS];
  wire signed [WIDE_BITS-1:0] loop_cordic_x_shifted = loop_cordic_x_reg >>> loop_cordic_index;
  wire signed [WIDE_BITS-1:0] loop_cordic_y_shifted = loop_cordic_y_reg >>> loop_cordic_index;
  wire                            loop_cordic_up = loop_cordic_mode == CORDIC_VECTOR ?
      !loop_cordic_y_reg[WIDE_BITS-1] : loop_cordic_z_reg[WORD_BITS-1];

  // Restoring division step on the remainder held in y and the divisor in x.
  wire [WORD_BITS:0] loop_divide_partial = {
    loop_cordic_y_reg[WORD_BITS-1:0], loop_cordic_quotient[QUOTIENT_BITS-1]
  };
  wire        [    WORD_BITS+1:0] loop_divide_trial = {1'b0, loop_divide_partial} -
      {2'b00, loop_cordic_x_reg[WORD_BITS-1:0]};
  wire loop_divide_bit = !loop_divide_trial[WORD_BITS+1];
  wire        [      WORD_BITS:0] loop_divide_remainder = loop_divide_bit ?
      loop_divide_trial[WORD_BITS:0] : loop_divide_partial;
  wire loop_divide_saturate = |loop_cordic_quotient[QUOTIENT_BITS-2:WORD_BITS-2];

  wire                            loop_cordic_last = loop_cordic_mode == CORDIC_DIVIDE ?
      loop_cordic_step == LAST_DIVISION : loop_cordic_step == LAST_ROTATION;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_cordic_x_reg <= {WIDE_BITS{1'b0}};
      loop_cordic_y_reg <= {WIDE_BITS{1'b0}};
      loop_cordic_z_reg <= {WORD_BITS{1'b0}};
      loop_cordic_quotient <= {QUOTIENT_BITS{1'b0}};
      loop_cordic_negate <= 1'b0;
      loop_cordic_step <= {STEP_BITS{1'b0}};
      loop_cordic_mode <= CORDIC_VECTOR;
      loop_cordic_active <= 1'b0;
    end else if (loop_cordic_start) begin
      loop_cordic_step   <= {STEP_BITS{1'b0}};
      loop_cordic_mode   <= loop_cordic_kind;
      loop_cordic_active <= 1'b1;
      if (loop_cordic_kind == CORDIC_DIVIDE) begin
        loop_cordic_x_reg <= {{(WIDE_BITS - WORD_BITS) {1'b0}}, loop_cordic_y_magnitude};
        loop_cordic_y_reg <= {WIDE_BITS{1'b0}};
        loop_cordic_quotient <= {loop_cordic_x_magnitude, {FRACTION_BITS{1'b0}}};
        loop_cordic_negate <= loop_cordic_x[WORD_BITS-1] ^ loop_cordic_y[WORD_BITS-1];
      end else begin
        loop_cordic_x_reg  <= loop_cordic_flip ? -loop_cordic_x_start : loop_cordic_x_start;
        loop_cordic_y_reg  <= loop_cordic_flip ? -loop_cordic_y_start : loop_cordic_y_start;
        loop_cordic_z_reg  <= loop_cordic_z_start;
        loop_cordic_negate <= 1'b0;
      end
    end else if (loop_cordic_z_write) begin
      loop_cordic_z_reg  <= loop_cordic_z_data;
      loop_cordic_negate <= 1'b0;
    end else if (loop_cordic_active) begin
      loop_cordic_step   <= loop_cordic_step + 1'b1;
      loop_cordic_active <= !loop_cordic_last;
      if (loop_cordic_mode == CORDIC_DIVIDE) begin
        loop_cordic_y_reg <= {{(WIDE_BITS - WORD_BITS - 1) {1'b0}}, loop_divide_remainder};
        loop_cordic_quotient <= {loop_cordic_quotient[QUOTIENT_BITS-2:0], loop_divide_bit};
        if (loop_cordic_last) begin
          loop_cordic_z_reg <= loop_divide_saturate ? MOST_POSITIVE :
              {1'b0, loop_cordic_quotient[WORD_BITS-3:0], loop_divide_bit};
        end
      end else if (loop_cordic_up) begin
        loop_cordic_x_reg <= loop_cordic_x_reg + loop_cordic_y_shifted;
        loop_cordic_y_reg <= loop_cordic_y_reg - loop_cordic_x_shifted;
        loop_cordic_z_reg <= loop_cordic_z_reg + loop_cordic_angle;
      end else begin
        loop_cordic_x_reg <= loop_cordic_x_reg - loop_cordic_y_shifted;
        loop_cordic_y_reg <= loop_cordic_y_reg + loop_cordic_x_shifted;
        loop_cordic_z_reg <= loop_cordic_z_reg - loop_cordic_angle;
      end
    end
  end

  // RESULTS
  function automatic [WORD_BITS-1:0] saturate;
    input [WIDE_BITS-GUARD_BITS-1:0] scaled;
    begin
      if (!scaled[WIDE_BITS-GUARD_BITS-1] && |scaled[WIDE_BITS-GUARD_BITS-2:WORD_BITS-1]) begin
        saturate = MOST_POSITIVE;
      end else if (scaled[WIDE_BITS-GUARD_BITS-1] &&
                   !(&scaled[WIDE_BITS-GUARD_BITS-2:WORD_BITS-1])) begin
        saturate = MOST_NEGATIVE;
      end else begin
        saturate = scaled[WORD_BITS-1:0];
      end
    end
  endfunction

  assign loop_cordic_busy = loop_cordic_active;
  assign loop_cordic_cx = saturate(loop_cordic_x_reg[WIDE_BITS-1:GUARD_BITS]);
  assign loop_cordic_cy = saturate(loop_cordic_y_reg[WIDE_BITS-1:GUARD_BITS]);
  assign loop_cordic_cz = loop_cordic_negate ? {WORD_BITS{1'b0}} - loop_cordic_z_reg :
      loop_cordic_z_reg;

endmodule
