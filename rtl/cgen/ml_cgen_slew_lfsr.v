// One LFSR of the slew step, taken through up to eight composite chips.
module ml_cgen_slew_lfsr #(
    parameter integer COUNT_BITS = 20
) (
    lfsr_state,
    lfsr_taps,
    lfsr_init,
    lfsr_short,
    lfsr_distance,
    lfsr_slots,
    lfsr_restart,
    lfsr_clocked,
    lfsr_reload,
    lfsr_ms_end,
    lfsr_plan_distance,
    lfsr_plan_parity,
    lfsr_plan_chip_on,
    lfsr_plan_ms_end,
    lfsr_plan_clocked,
    lfsr_plan_reload,
    lfsr_outputs,
    lfsr_state_next,
    lfsr_distance_next
);

  `include "ml_sizes.vh"
  `include "ml_profile.vh"

  input wire [ML_LFSR_BITS-1:0] lfsr_state;
  input wire [ML_LFSR_BITS-1:0] lfsr_taps;
  input wire [ML_LFSR_BITS-1:0] lfsr_init;
  input wire [COUNT_BITS-1:0] lfsr_short;  // short-cycle count, 0 for none
  input wire [COUNT_BITS-1:0] lfsr_distance;  // clocks left before the reload clock
  input wire [PROF_SLOT_BITS-1:0] lfsr_slots;
  input wire lfsr_restart;
  input wire [ML_SLEW_CHIPS_PER_CYCLE-1:0] lfsr_clocked;  // clocks of this cycle
  input wire [ML_SLEW_CHIPS_PER_CYCLE-1:0] lfsr_reload;  // reloads of this cycle
  input wire [ML_SLEW_CHIPS_PER_CYCLE-1:0] lfsr_ms_end;  // sub-step that ends a millisecond
  input wire [COUNT_BITS-1:0] lfsr_plan_distance;  // distance at the start of the next cycle
  input wire lfsr_plan_parity;  // slot parity of the next sub-step 0
  input wire [ML_SLEW_CHIPS_PER_CYCLE-1:0] lfsr_plan_chip_on;
  input wire [ML_SLEW_CHIPS_PER_CYCLE-1:0] lfsr_plan_ms_end;
  output reg [ML_SLEW_CHIPS_PER_CYCLE-1:0] lfsr_plan_clocked;
  output reg [ML_SLEW_CHIPS_PER_CYCLE-1:0] lfsr_plan_reload;
  output reg [ML_SLEW_CHIPS_PER_CYCLE-1:0] lfsr_outputs;  // output bit of each sub-step
  output reg [ML_LFSR_BITS-1:0] lfsr_state_next;
  output wire [COUNT_BITS-1:0] lfsr_distance_next;

  localparam integer STEPS = ML_SLEW_CHIPS_PER_CYCLE;
  localparam integer STEP_COUNT_BITS = 4;  // 0 to 8 clocks
  localparam integer NEAR_BITS = 3;  // a distance below 8 can hit this cycle

  integer                       plan_step;
  integer                       count_step;
  integer                       clock_step;

  // NEXT CYCLE SCHEDULE
  // The clocks and reloads of the next cycle are decided here and registered
  // by the controller, so the state chain below starts from flops. The clocks
  // before each sub-step depend only on the parity and the slot mask.
  reg     [          STEPS-1:0] plan_slotted;
  reg     [STEP_COUNT_BITS-1:0] plan_slot_index;
  reg                           plan_restarted;
  reg                           plan_short_hit;

  wire                          short_on = (lfsr_short != {COUNT_BITS{1'b0}});
  wire                          plan_near = (lfsr_plan_distance[COUNT_BITS-1:NEAR_BITS] == 0);

  always @(*) begin
    plan_restarted = 1'b0;
    for (plan_step = 0; plan_step < STEPS; plan_step = plan_step + 1)
    plan_slotted[plan_step] = lfsr_slots[lfsr_plan_parity^plan_step[0]];
    for (plan_step = 0; plan_step < STEPS; plan_step = plan_step + 1) begin
      lfsr_plan_clocked[plan_step] = lfsr_plan_chip_on[plan_step] && plan_slotted[plan_step];
      plan_slot_index = count_ones(plan_slotted & ~({STEPS{1'b1}} << plan_step));

      // A restart sets the counter to 0, after which the old distance is stale.
      // The next short-cycle reload is then at least eight clocks away.
      plan_short_hit = lfsr_plan_clocked[plan_step] && short_on && plan_near && !plan_restarted &&
          ({1'b0, lfsr_plan_distance[NEAR_BITS-1:0]} == plan_slot_index);
      lfsr_plan_reload[plan_step] = plan_short_hit || (lfsr_plan_ms_end[plan_step] && lfsr_restart);
      plan_restarted = plan_restarted || (lfsr_plan_ms_end[plan_step] && lfsr_restart);
    end
  end

  // CLOCK COUNTS
  // Every sub-step up to the millisecond end is taken, so the clocks after a
  // restart are the clocks of the sub-steps behind it.
  reg [STEPS-1:0] after_end;

  always @(*) begin
    after_end[0] = 1'b0;
    for (clock_step = 1; clock_step < STEPS; clock_step = clock_step + 1)
    after_end[clock_step] = after_end[clock_step-1] || lfsr_ms_end[clock_step-1];
  end

  wire [STEP_COUNT_BITS-1:0] clocks = count_ones(lfsr_clocked);
  wire [STEP_COUNT_BITS-1:0] after_restart = count_ones(lfsr_clocked & after_end);

  // Balanced adder tree, to keep the counts off a serial carry path
  function [STEP_COUNT_BITS-1:0] count_ones;
    input [STEPS-1:0] bits;
    reg [1:0] pair0;
    reg [1:0] pair1;
    reg [1:0] pair2;
    reg [1:0] pair3;
    reg [2:0] half0;
    reg [2:0] half1;
    begin
      pair0 = {1'b0, bits[0]} + {1'b0, bits[1]};
      pair1 = {1'b0, bits[2]} + {1'b0, bits[3]};
      pair2 = {1'b0, bits[4]} + {1'b0, bits[5]};
      pair3 = {1'b0, bits[6]} + {1'b0, bits[7]};
      half0 = {1'b0, pair0} + {1'b0, pair1};
      half1 = {1'b0, pair2} + {1'b0, pair3};
      count_ones = {1'b0, half0} + {1'b0, half1};
    end
  endfunction

  // STATE CHAIN
  reg [ML_LFSR_BITS-1:0] feedback;

  always @(*) begin
    lfsr_state_next = lfsr_state;
    for (count_step = 0; count_step < STEPS; count_step = count_step + 1) begin
      lfsr_outputs[count_step] = lfsr_state_next[0];
      feedback = lfsr_state_next[0] ? lfsr_taps : {ML_LFSR_BITS{1'b0}};
      if (lfsr_reload[count_step]) lfsr_state_next = lfsr_init;
      else if (lfsr_clocked[count_step]) lfsr_state_next = (lfsr_state_next >> 1) ^ feedback;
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
  wire near = (lfsr_distance[COUNT_BITS-1:NEAR_BITS] == 0);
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
