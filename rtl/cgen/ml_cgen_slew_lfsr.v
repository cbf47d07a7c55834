// One LFSR of the slew step, taken through up to eight composite chips.
module ml_cgen_slew_lfsr #(
    parameter integer COUNT_BITS = 20
) (
    input  wire [          26:0] lfsr_state,
    input  wire [          26:0] lfsr_taps,
    input  wire [          26:0] lfsr_init,
    input  wire [COUNT_BITS-1:0] lfsr_short,         // short-cycle count, 0 for none
    input  wire [COUNT_BITS-1:0] lfsr_distance,      // clocks left before the reload clock
    input  wire [           1:0] lfsr_slots,
    input  wire                  lfsr_restart,
    input  wire                  lfsr_parity,        // slot parity of sub-step 0
    input  wire [           7:0] lfsr_chip_on,       // sub-steps taken this cycle
    input  wire [           7:0] lfsr_ms_end,        // sub-step that ends a millisecond
    output reg  [           7:0] lfsr_outputs,       // output bit of each sub-step
    output reg  [          26:0] lfsr_state_next,
    output wire [COUNT_BITS-1:0] lfsr_distance_next
);

  `include "ml_sizes.vh"

  localparam integer STEPS = ML_SLEW_CHIPS_PER_CYCLE;
  localparam integer STEP_COUNT_BITS = 4;  // 0 to 8 clocks
  localparam integer NEAR_BITS = 3;  // a distance below 8 can hit this cycle

  integer                       clock_step;
  integer                       count_step;

  // CLOCK SCHEDULE
  // The clocks before each sub-step depend only on the parity and the slot
  // mask, so the reload compares settle long before the state chain needs them.
  reg     [          STEPS-1:0] slotted;
  reg     [          STEPS-1:0] clocked;
  reg     [          STEPS-1:0] reload;
  reg     [STEP_COUNT_BITS-1:0] slot_index;
  reg     [STEP_COUNT_BITS-1:0] clocks;
  reg     [STEP_COUNT_BITS-1:0] restart_slots;  // clocks up to the restart
  reg     [STEP_COUNT_BITS-1:0] after_restart;
  reg                           restarted;
  reg                           short_hit;

  wire                          short_on = (lfsr_short != {COUNT_BITS{1'b0}});
  wire                          near = (lfsr_distance[COUNT_BITS-1:NEAR_BITS] == 0);

  always @(*) begin
    slot_index    = {STEP_COUNT_BITS{1'b0}};
    clocks        = {STEP_COUNT_BITS{1'b0}};
    restarted     = 1'b0;
    restart_slots = {STEP_COUNT_BITS{1'b0}};
    for (clock_step = 0; clock_step < STEPS; clock_step = clock_step + 1) begin
      slotted[clock_step] = lfsr_slots[lfsr_parity^clock_step[0]];
      clocked[clock_step] = lfsr_chip_on[clock_step] && slotted[clock_step];

      // A restart sets the counter to 0, after which the old distance is stale.
      // The next short-cycle reload is then at least eight clocks away.
      short_hit = clocked[clock_step] && short_on && near && !restarted &&
          (lfsr_distance[NEAR_BITS-1:0] == slot_index[NEAR_BITS-1:0]);
      reload[clock_step] = short_hit || (lfsr_ms_end[clock_step] && lfsr_restart);
      restarted = restarted || (lfsr_ms_end[clock_step] && lfsr_restart);

      slot_index = slot_index + {{(STEP_COUNT_BITS - 1) {1'b0}}, slotted[clock_step]};
      clocks = clocks + {{(STEP_COUNT_BITS - 1) {1'b0}}, clocked[clock_step]};
      if (lfsr_ms_end[clock_step]) restart_slots = slot_index;
    end
    after_restart = clocks - restart_slots;
  end

  // STATE CHAIN
  reg [ML_LFSR_BITS-1:0] feedback;

  always @(*) begin
    lfsr_state_next = lfsr_state;
    for (count_step = 0; count_step < STEPS; count_step = count_step + 1) begin
      lfsr_outputs[count_step] = lfsr_state_next[0];
      feedback = lfsr_state_next[0] ? lfsr_taps : {ML_LFSR_BITS{1'b0}};
      if (reload[count_step]) lfsr_state_next = lfsr_init;
      else if (clocked[count_step]) lfsr_state_next = (lfsr_state_next >> 1) ^ feedback;
    end
  end

  // DISTANCE UPDATE
  // The counter is the short-cycle count minus one minus the distance. After a
  // restart it equals the clocks that follow, and after a short-cycle reload at
  // clock d of this cycle it equals the clocks minus d minus one. Either way
  // the new distance is the short-cycle count less a small value, so each
  // result takes one carry chain.
  wire [STEP_COUNT_BITS-1:0] back_restart = after_restart + 1'b1;
  wire [STEP_COUNT_BITS-1:0] back_short = clocks - {1'b0, lfsr_distance[NEAR_BITS-1:0]};
  wire restart_now = lfsr_restart && (lfsr_ms_end != {STEPS{1'b0}});
  wire short_now = short_on && near && ({1'b0, lfsr_distance[NEAR_BITS-1:0]} < clocks);
  wire [STEP_COUNT_BITS-1:0] back = restart_now ? back_restart : back_short;

  wire [COUNT_BITS-1:0] distance_reload = minus_small(lfsr_short, back);
  wire [COUNT_BITS-1:0] distance_run = minus_small(lfsr_distance, clocks);

  assign lfsr_distance_next = (restart_now || short_now) ? distance_reload : distance_run;

  // Subtracts 0 to 8. The upper bits are decremented in parallel and picked by
  // the borrow out of the low bits, to keep the carry chain short.
  function [COUNT_BITS-1:0] minus_small;
    input [COUNT_BITS-1:0] value;
    input [STEP_COUNT_BITS-1:0] amount;
    reg [STEP_COUNT_BITS:0] low;
    begin
      low = {1'b0, value[STEP_COUNT_BITS-1:0]} - {1'b0, amount};
      minus_small = {
        low[STEP_COUNT_BITS] ? value[COUNT_BITS-1:STEP_COUNT_BITS] - 1'b1 :
            value[COUNT_BITS-1:STEP_COUNT_BITS],
        low[STEP_COUNT_BITS-1:0]
      };
    end
  endfunction

endmodule
