module ml_fe_fifo_props #(
    parameter integer CLOCK_RATIO = 0
) (
    input wire clk_sample,
    input wire rst_sample_n,
    input wire clk,
    input wire rst_core_n,
    input wire [23:0] rf_codes
);

  `include "ml_sizes.vh"
  `include "ml_fe.vh"

  localparam integer ENTRY_BITS = FE_FIFO_ENTRY_BITS;
  localparam integer ENTRIES_BITS = FE_FIFO_ENTRY_BITS * ML_INPUT_FIFO_DEPTH;

  // INPUT FIFO WITH ITS RESET BRIDGES
  wire rst_n;
  wire fe_write_rst_n;
  wire fe_flush;
  wire fe_running;
  wire fe_writing;
  wire write_reset_first;
  wire [1:0] flush_stages;
  wire fe_fifo_read;
  wire [ENTRY_BITS-1:0] fe_fifo_data;
  wire [ENTRY_BITS-1:0] fe_input_data;
  wire [ENTRIES_BITS-1:0] fifo_entries;
  wire [FE_FIFO_ADDR_BITS-1:0] fifo_read_addr;
  wire [FE_FIFO_PTR_BITS-1:0] fifo_write_ptr;
  wire [FE_FIFO_PTR_BITS-1:0] fifo_read_ptr;

  ml_reset_sync u_core_reset (
      .clk        (clk),
      .rst_async_n(rst_core_n),
      .rst_sync_n (rst_n)
  );

  ml_fe_input u_input (
      .clk_sample       (clk_sample),
      .rst_sample_n     (rst_sample_n),
      .clk              (clk),
      .rst_n            (rst_n),
      .rst_core_n       (rst_core_n),
      .rf_l1_i          (rf_codes[3:0]),
      .rf_l1_q          (rf_codes[7:4]),
      .rf_l2_i          (rf_codes[11:8]),
      .rf_l2_q          (rf_codes[15:12]),
      .rf_l5_i          (rf_codes[19:16]),
      .rf_l5_q          (rf_codes[23:20]),
      .fe_slot_phase    (),
      .fe_input_valid   (),
      .fe_input_data    (fe_input_data),
      .fe_input_gap     (),
      .fe_input_index   (),
      .fe_block         (),
      .fe_block_boundary(),
      .fe_running       (fe_running),
      .fe_start_index   (),
      .fe_gap_count     (),
      .fe_slip_count    (),
      .fe_restart_count (),
      .fe_stream_event  (),
      .fe_write_rst_n   (fe_write_rst_n),
      .fe_flush         (fe_flush),
      .fe_writing       (fe_writing),
      .write_reset_first(write_reset_first),
      .flush_stages     (flush_stages),
      .fe_fifo_read     (fe_fifo_read),
      .fe_fifo_data     (fe_fifo_data),
      .fifo_entries     (fifo_entries),
      .fifo_read_addr   (fifo_read_addr),
      .fifo_write_ptr   (fifo_write_ptr),
      .fifo_read_ptr    (fifo_read_ptr)
  );

  // START IN RESET
  // Both clocks, both resets and the samples are free from then on.
  reg initialized = 1'b0;

  always @($global_clock) begin
    initialized <= 1'b1;
  end

  always @(*) begin
    if (!initialized) assume (!rst_core_n);
  end

  // PREVIOUS STEP
  reg sample_clock_q = 1'b0;
  reg core_clock_q = 1'b0;
  reg write_rst_q = 1'b0;
  reg read_q = 1'b0;
  reg running_q = 1'b0;
  reg [FE_FIFO_ADDR_BITS-1:0] read_addr_q = {FE_FIFO_ADDR_BITS{1'b0}};
  reg [ENTRIES_BITS-1:0] entries_q;
  reg [FE_FIFO_PTR_BITS-1:0] write_ptr_q = {FE_FIFO_PTR_BITS{1'b0}};
  reg [FE_FIFO_PTR_BITS-1:0] read_ptr_q = {FE_FIFO_PTR_BITS{1'b0}};

  always @($global_clock) begin
    sample_clock_q <= clk_sample;
    core_clock_q <= clk;
    write_rst_q <= fe_write_rst_n;
    read_q <= fe_fifo_read;
    running_q <= fe_running;
    read_addr_q <= fifo_read_addr;
    entries_q <= fifo_entries;
    write_ptr_q <= fifo_write_ptr;
    read_ptr_q <= fifo_read_ptr;
  end

  wire sample_edge = clk_sample && !sample_clock_q;
  wire core_edge = clk && !core_clock_q;
  wire write_fall = write_rst_q && !fe_write_rst_n;
  wire entry_write = sample_edge && write_rst_q;
  wire core_read = core_edge && read_q;

  // ENTRIES AT THE FALL
  // The window opens at the fall of the write-side reset and closes at the
  // first entry write after it, and the unflushed span closes when the flush
  // reaches the reader. A write at an edge that the fall meets belongs to the
  // entries before the reset.
  reg window = 1'b0;
  reg unflushed = 1'b0;
  reg reset_edge_seen = 1'b0;
  reg [ENTRIES_BITS-1:0] entries_at_fall;

  always @($global_clock) begin
    if (write_fall) begin
      window <= 1'b1;
      unflushed <= !fe_flush;
      reset_edge_seen <= 1'b0;
      entries_at_fall <= fifo_entries;
    end else begin
      if (entry_write) window <= 1'b0;
      if (fe_flush) unflushed <= 1'b0;
      if (sample_edge) reset_edge_seen <= 1'b1;
    end
  end

  wire [ENTRY_BITS-1:0] read_at_fall = entries_at_fall[read_addr_q*ENTRY_BITS+:ENTRY_BITS];

  // CLOCK RATIO
  // With CLOCK_RATIO set, every clk_sample period holds a clk edge, far less
  // than the ratio of 13 that the integration guarantees.
  reg core_since_sample = 1'b1;

  always @($global_clock) begin
    if (sample_edge) begin
      core_since_sample <= 1'b0;
    end else if (core_edge) begin
      core_since_sample <= 1'b1;
    end
  end

  always @(*) begin
    if (CLOCK_RATIO) clock_ratio : assume (!sample_edge || core_since_sample || core_edge);
  end

  // PROPERTIES
  // No entry changes while the write side is in reset.
  wire entries_held_ok = write_rst_q || fifo_entries == entries_q;

  // From the fall until the writer resumes, every entry keeps its value, and
  // every entry that the reader takes was written before the fall.
  wire entries_kept_ok = !window || entry_write || fifo_entries == entries_at_fall;
  wire read_before_fall_ok = !(core_read && window) || fe_input_data == read_at_fall;

  // With the clock ratio, the same holds from the fall until the flush.
  wire entries_until_flush_ok = !unflushed || fe_flush || fifo_entries == entries_at_fall;
  wire read_until_flush_ok = !(core_read && unflushed) || fe_input_data == read_at_fall;

  always @(*) begin
    if (initialized && !CLOCK_RATIO) begin
      entries_held : assert (entries_held_ok);
      entries_kept : assert (entries_kept_ok);
      read_before_fall : assert (read_before_fall_ok);
    end
    if (initialized && CLOCK_RATIO) begin
      entries_until_flush : assert (entries_until_flush_ok);
      read_until_flush : assert (read_until_flush_ok);
    end
  end

  // COVER POINTS
  // They show a fall of the write-side reset while the reader runs with
  // unread entries, and a read of entry 0 before the flush after a sample
  // edge of the reset.
  always @(*) begin
    if (initialized) begin
      cover (write_fall && running_q && write_ptr_q != read_ptr_q);
      cover (core_read && window && unflushed && reset_edge_seen && read_addr_q == 0);
    end
  end

  // INDUCTION INVARIANTS
  // Before the flush the writer is at most two sample edges past the fall,
  // and the flush synchronizer is one core edge behind it.
  wire write_first_edge = write_reset_first && !fe_write_rst_n;
  wire write_second_edge = fe_write_rst_n && !fe_writing;
  wire core_since_now = !sample_edge && (core_since_sample || core_edge);

  always @(*) begin
    if (initialized) begin
      assert (!fe_write_rst_n || write_reset_first);
      assert (!fe_writing || fe_write_rst_n);
    end
    if (initialized && CLOCK_RATIO && unflushed && !fe_flush) begin
      assert (!fe_writing);
      assert (!(write_first_edge && core_since_now) || !flush_stages[0]);
      assert (!write_second_edge || (!flush_stages[0] && !core_since_now));
    end
  end

endmodule
