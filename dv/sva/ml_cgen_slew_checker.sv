// Slew port protocol and chip count checks, bound to every ml_cgen_slew.
module ml_cgen_slew_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         slew_load_valid,
    input logic [  3:0] slew_load_index,
    input logic [127:0] slew_load_data,
    input logic         slew_start,
    input logic         slew_init,
    input logic [ 23:0] slew_count,
    input logic [ 95:0] slew_args,
    input logic         slew_busy,
    input logic         slew_done,
    input logic         slew_store_request,
    input logic [  3:0] slew_store_index,
    input logic [127:0] slew_store_data,
    // internal
    input logic [  1:0] slew_state_s1,
    input logic [  3:0] slew_chips_s1
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"

  localparam int CountLsb = CTX_CHIP_COUNT_LSB;
  localparam int CountBits = 32;
  localparam int ArgCountLsb = 64;
  localparam int FillChips = 5;
  localparam int SetupCycles = 3;
  localparam int ClFlagBit = 23;  // INIT of a CL phase state, count in the low bits
  localparam int OverlayFlagBit = 22;  // with bit 23: overlay state for bit k in bits 10:0
  localparam int OverlayBits = 11;

  // BUSY AND DONE
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) slew_start |-> !slew_busy)
  else $error("slew_start while the slew engine is busy");

  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) slew_start |=> slew_busy)
  else $error("slew_busy did not rise after slew_start");

  a_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) slew_busy && !slew_done |=> slew_busy)
  else $error("slew_busy fell without slew_done");

  a_done_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) slew_done |-> slew_busy)
  else $error("slew_done outside a busy period");

  a_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) slew_done |=> !slew_busy && !slew_done)
  else $error("slew_done is not a single pulse ending the busy period");

  // LOADS AND STORES
  a_no_load_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      slew_load_valid |-> !slew_busy && !slew_start)
  else $error("context load while the slew engine is busy or starting");

  a_no_store_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) slew_store_request |-> !slew_busy)
  else $error("store request while the slew engine is busy");

  a_store_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      slew_store_request |-> int'(slew_store_index) >= CTX_FIRST_DYNAMIC &&
      int'(slew_store_index) < ML_CTX_WORDS)
  else $error("store request for word %0d", slew_store_index);

  // The store data is read from the words one cycle late, so nothing may
  // write them in a request cycle.
  a_store_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      slew_store_request |-> !slew_load_valid && !slew_start)
  else $error("store request together with a load or a start");

  // The step takes the chip count ungated, so it must be 0 outside the step state.
  localparam logic [1:0] StateStep = 2'd2;

  a_chips_only_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      slew_state_s1 != StateStep |-> slew_chips_s1 == '0)
  else $error("chip count %0d outside the step state", slew_chips_s1);

  a_chips_at_most_eight :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(slew_chips_s1) <= ML_SLEW_CHIPS_PER_CYCLE)
  else $error("chip count %0d in one cycle", slew_chips_s1);

  // CHIP COUNT
  logic [CountBits-1:0] loaded_count;
  logic [CountBits-1:0] expected_count;
  logic                 count_known;
  logic                 store_count_q;
  logic [         31:0] busy_cycles;
  logic [         31:0] busy_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_known   <= 1'b0;
      store_count_q <= 1'b0;
      busy_cycles   <= '0;
      busy_limit    <= '0;
    end else begin
      if (slew_load_valid && int'(slew_load_index) == CTX_W_PHASE) begin
        loaded_count <= slew_load_data[CountLsb+:CountBits];
        count_known  <= 1'b0;
      end
      if (slew_start) begin
        expected_count <= slew_init ? slew_args[ArgCountLsb+:CountBits] :
            loaded_count + CountBits'(slew_count);
        count_known <= 1'b1;
        busy_limit <= SetupCycles + (!slew_init ? int'(slew_count) :
            slew_count[ClFlagBit] && slew_count[OverlayFlagBit] ?
            int'(slew_count[OverlayBits-1:0]) :
            slew_count[ClFlagBit] ? int'(slew_count[ClFlagBit-1:0]) : FillChips);
      end
      store_count_q <= slew_store_request && int'(slew_store_index) == CTX_W_PHASE && count_known;
      busy_cycles   <= slew_busy ? busy_cycles + 1 : '0;
    end
  end

  a_chip_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_count_q |-> slew_store_data[CountLsb+:CountBits] == expected_count)
  else
    $error(
        "chip count 0x%08h stored, expected 0x%08h",
        slew_store_data[CountLsb+:CountBits],
        expected_count
    );

  // Even a profile run one chip a cycle finishes within this bound.
  a_busy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) slew_busy |-> busy_cycles < busy_limit)
  else $error("slew engine busy for more than %0d cycles", busy_limit);

  // COVER POINTS
  cover_slew_init :
  cover property (@(posedge clk) disable iff (!rst_n)
      slew_start && slew_init && !slew_count[ClFlagBit]);

  cover_slew_overlay :
  cover property (@(posedge clk) disable iff (!rst_n)
      slew_start && slew_init && slew_count[ClFlagBit] && slew_count[OverlayFlagBit]);

  cover_slew_cl_init :
  cover property (@(posedge clk) disable iff (!rst_n)
      slew_start && slew_init && slew_count[ClFlagBit]);

  cover_slew_zero :
  cover property (@(posedge clk) disable iff (!rst_n) slew_start && !slew_init && slew_count == '0);

  cover_slew_long :
  cover property (@(posedge clk) disable iff (!rst_n)
      slew_start && !slew_init && slew_count > 24'd200000);

endmodule

bind ml_cgen_slew ml_cgen_slew_checker u_ml_cgen_slew_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .slew_load_valid   (slew_load_valid),
    .slew_load_index   (slew_load_index),
    .slew_load_data    (slew_load_data),
    .slew_start        (slew_start),
    .slew_init         (slew_init),
    .slew_count        (slew_count),
    .slew_args         (slew_args),
    .slew_busy         (slew_busy),
    .slew_done         (slew_done),
    .slew_store_request(slew_store_request),
    .slew_store_index  (slew_store_index),
    .slew_store_data   (slew_store_data),
    .slew_state_s1     (slew_state_s1),
    .slew_chips_s1     (slew_chips_s1)
);
