// Command queue of one band with entries reserved for the loop processor.
module ml_sched_queue (
    clk,
    rst_n,
    host_cmd_valid,
    host_cmd_ready,
    host_cmd_data,
    loop_cmd_valid,
    loop_cmd_ready,
    loop_cmd_data,
    sched_cmd_pop,
    sched_queue_valid,
    sched_queue_head
);

  `include "ml_cmd.vh"

  input wire clk;
  input wire rst_n;
  input wire host_cmd_valid;
  output wire host_cmd_ready;
  input wire [CMD_BITS-1:0] host_cmd_data;
  input wire loop_cmd_valid;
  output wire loop_cmd_ready;
  input wire [CMD_BITS-1:0] loop_cmd_data;
  input wire sched_cmd_pop;
  output wire sched_queue_valid;
  output wire [CMD_BITS-1:0] sched_queue_head;

  localparam integer ENTRIES = CMD_QUEUE_HOST + CMD_QUEUE_LOOP;
  localparam integer COUNT_BITS = $clog2(ENTRIES + 1);
  localparam integer HOST_COUNT_BITS = $clog2(CMD_QUEUE_HOST + 1);
  localparam integer LOOP_COUNT_BITS = $clog2(CMD_QUEUE_LOOP + 1);
  localparam integer POINTER_BITS = $clog2(ENTRIES);
  localparam integer RAM_WIDTH = 64;
  localparam integer RAM_DEPTH = 64;
  localparam integer RAM_ADDRESS_BITS = $clog2(RAM_DEPTH);
  localparam integer HIGH_BITS = CMD_BITS - RAM_WIDTH;
  localparam [POINTER_BITS-1:0] POINTER_LAST = ENTRIES[POINTER_BITS-1:0] - 1'b1;

  reg  [     COUNT_BITS-1:0] sched_queue_count;
  reg  [HOST_COUNT_BITS-1:0] sched_queue_host_count;
  reg  [LOOP_COUNT_BITS-1:0] sched_queue_loop_count;
  reg  [   POINTER_BITS-1:0] sched_queue_write_pointer;
  reg  [   POINTER_BITS-1:0] sched_queue_read_pointer;
  reg                        sched_queue_push_s1;
  reg                        sched_queue_pop_s1;

  // PORTS
  // The array takes one entry a cycle, so a host command waits while the
  // loop pushes. Commands presented together are thus queued loop first.
  wire                       sched_queue_loop_push = loop_cmd_valid && loop_cmd_ready;
  wire                       sched_queue_host_push = host_cmd_valid && host_cmd_ready;
  wire                       sched_queue_push = sched_queue_loop_push || sched_queue_host_push;
  wire                       sched_queue_pop_loop = sched_queue_head[CMD_SOURCE_BIT];

  assign loop_cmd_ready = sched_queue_loop_count < CMD_QUEUE_LOOP[LOOP_COUNT_BITS-1:0];
  assign host_cmd_ready = sched_queue_host_count < CMD_QUEUE_HOST[HOST_COUNT_BITS-1:0] &&
      !sched_queue_loop_push;

  // The source bit is set by the port, whatever the sender put there.
  wire [CMD_BITS-1:0] sched_queue_entry = sched_queue_loop_push ?
      {1'b1, loop_cmd_data[CMD_BITS-2:0]} : {1'b0, host_cmd_data[CMD_BITS-2:0]};
  wire sched_queue_unused = host_cmd_data[CMD_SOURCE_BIT] ^ loop_cmd_data[CMD_SOURCE_BIT];

  // POINTERS AND COUNTS
  wire [POINTER_BITS-1:0] sched_queue_write_next = sched_queue_write_pointer == POINTER_LAST ?
      {POINTER_BITS{1'b0}} : sched_queue_write_pointer + 1'b1;
  wire [POINTER_BITS-1:0] sched_queue_read_next = sched_queue_read_pointer == POINTER_LAST ?
      {POINTER_BITS{1'b0}} : sched_queue_read_pointer + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_queue_count <= {COUNT_BITS{1'b0}};
      sched_queue_host_count <= {HOST_COUNT_BITS{1'b0}};
      sched_queue_loop_count <= {LOOP_COUNT_BITS{1'b0}};
      sched_queue_write_pointer <= {POINTER_BITS{1'b0}};
      sched_queue_read_pointer <= {POINTER_BITS{1'b0}};
      sched_queue_push_s1 <= 1'b0;
      sched_queue_pop_s1 <= 1'b0;
    end else begin
      sched_queue_push_s1 <= sched_queue_push;
      sched_queue_pop_s1  <= sched_cmd_pop;
      if (sched_queue_push) begin
        sched_queue_write_pointer <= sched_queue_write_next;
      end
      if (sched_cmd_pop) begin
        sched_queue_read_pointer <= sched_queue_read_next;
      end
      sched_queue_count <= sched_queue_count + {{(COUNT_BITS - 1) {1'b0}}, sched_queue_push} -
          {{(COUNT_BITS - 1) {1'b0}}, sched_cmd_pop};
      sched_queue_host_count <= sched_queue_host_count +
          {{(HOST_COUNT_BITS - 1) {1'b0}}, sched_queue_host_push} -
          {{(HOST_COUNT_BITS - 1) {1'b0}}, sched_cmd_pop && !sched_queue_pop_loop};
      sched_queue_loop_count <= sched_queue_loop_count +
          {{(LOOP_COUNT_BITS - 1) {1'b0}}, sched_queue_loop_push} -
          {{(LOOP_COUNT_BITS - 1) {1'b0}}, sched_cmd_pop && sched_queue_pop_loop};
    end
  end

  // ENTRY ARRAY
  // The head row is read in every cycle. An entry is readable two cycles
  // after its push and the next head two cycles after a pop.
  wire [RAM_ADDRESS_BITS-1:0] sched_queue_write_address = {
    {(RAM_ADDRESS_BITS - POINTER_BITS) {1'b0}}, sched_queue_write_pointer
  };
  wire [RAM_ADDRESS_BITS-1:0] sched_queue_read_address = {
    {(RAM_ADDRESS_BITS - POINTER_BITS) {1'b0}}, sched_queue_read_pointer
  };
  wire [RAM_WIDTH-1:0] sched_queue_head_high;
  wire sched_queue_pad_unused = |sched_queue_head_high[RAM_WIDTH-1:HIGH_BITS];

  ml_ram_1r1w #(
      .WIDTH(RAM_WIDTH),
      .DEPTH(RAM_DEPTH)
  ) u_entries_low (
      .clk              (clk),
      .ram_write_enable (sched_queue_push),
      .ram_write_address(sched_queue_write_address),
      .ram_write_data   (sched_queue_entry[RAM_WIDTH-1:0]),
      .ram_read_enable  (1'b1),
      .ram_read_address (sched_queue_read_address),
      .ram_read_data    (sched_queue_head[RAM_WIDTH-1:0])
  );

  ml_ram_1r1w #(
      .WIDTH(RAM_WIDTH),
      .DEPTH(RAM_DEPTH)
  ) u_entries_high (
      .clk(clk),
      .ram_write_enable(sched_queue_push),
      .ram_write_address(sched_queue_write_address),
      .ram_write_data({
        {(2 * RAM_WIDTH - CMD_BITS) {1'b0}}, sched_queue_entry[CMD_BITS-1:RAM_WIDTH]
      }),
      .ram_read_enable(1'b1),
      .ram_read_address(sched_queue_read_address),
      .ram_read_data(sched_queue_head_high)
  );

  assign sched_queue_head[CMD_BITS-1:RAM_WIDTH] = sched_queue_head_high[HIGH_BITS-1:0];
  assign sched_queue_valid = sched_queue_count > {{(COUNT_BITS - 1) {1'b0}}, sched_queue_push_s1} &&
      !sched_queue_pop_s1;

endmodule
