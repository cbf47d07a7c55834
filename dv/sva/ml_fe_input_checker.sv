// Assertions on the shared input FIFO, the slot counter and the pacing.
module ml_fe_input_checker (
    clk_sample,
    clk,
    rst_n,
    fe_write_rst_n,
    fe_flush,
    fe_flush_stages,
    fe_write_ptr,
    fe_write_gray,
    fe_write_addr,
    fe_read_ptr,
    fe_pointer_stages,
    fe_fifo_level,
    fe_fifo_read,
    fe_fifo_skip,
    fe_fifo_entries,
    fe_slot_phase,
    fe_input_valid,
    fe_input_gap,
    fe_input_data,
    fe_input_index,
    fe_block_boundary,
    fe_running,
    fe_stream_event,
    fe_start_index,
    fe_gap_count,
    fe_slip_count,
    fe_restart_count
);

  `include "ml_sizes.vh"
  `include "ml_fe.vh"

  input logic clk_sample;
  input logic clk;
  input logic rst_n;
  input logic fe_write_rst_n;
  input logic fe_flush;
  input logic [FE_SYNC_STAGES-1:0] fe_flush_stages;
  input logic [FE_FIFO_PTR_BITS-1:0] fe_write_ptr;
  input logic [FE_FIFO_PTR_BITS-1:0] fe_write_gray;
  input logic [FE_FIFO_ADDR_BITS-1:0] fe_write_addr;
  input logic [FE_FIFO_PTR_BITS-1:0] fe_read_ptr;
  input logic [FE_FIFO_PTR_BITS*FE_SYNC_STAGES-1:0] fe_pointer_stages;
  input logic [FE_FIFO_PTR_BITS-1:0] fe_fifo_level;
  input logic fe_fifo_read;
  input logic fe_fifo_skip;
  input logic [FE_FIFO_ENTRY_BITS*ML_INPUT_FIFO_DEPTH-1:0] fe_fifo_entries;
  input logic [ML_SLOT_PHASE_BITS-1:0] fe_slot_phase;
  input logic fe_input_valid;
  input logic fe_input_gap;
  input logic [FE_FIFO_ENTRY_BITS-1:0] fe_input_data;
  input logic [ML_INDEX_BITS-1:0] fe_input_index;
  input logic fe_block_boundary;
  input logic fe_running;
  input logic fe_stream_event;
  input logic [ML_INDEX_BITS-1:0] fe_start_index;
  input logic [ML_INDEX_BITS-1:0] fe_gap_count;
  input logic [ML_INDEX_BITS-1:0] fe_slip_count;
  input logic [ML_INDEX_BITS-1:0] fe_restart_count;

  localparam int BandBits = FE_FIFO_ENTRY_BITS / ML_BANDS;
  localparam logic [ML_SLOT_PHASE_BITS-1:0] PhaseLast = ML_SLOT_PHASE_BITS'(ML_SLOT_CYCLES - 1);

  // GRAY POINTERS
  a_write_gray_one_bit :
  assert property (@(posedge clk_sample) disable iff (!fe_write_rst_n) $countones(
      fe_write_gray ^ $past(fe_write_gray)
  ) <= 1);

  a_write_gray_matches :
  assert property (@(posedge clk_sample) disable iff (!fe_write_rst_n)
      fe_write_gray == (fe_write_ptr ^ (fe_write_ptr >> 1)));

  // ENTRY WRITES
  // The reader takes entries written before a sample-domain reset until the
  // flush, so no entry may change at a sample edge that the write-side reset
  // holds low.
  a_no_entry_write_in_reset :
  assert property (@(posedge clk_sample) !fe_write_rst_n |=> $stable(fe_fifo_entries));

  a_write_addr_matches :
  assert property (@(posedge clk_sample) disable iff (!fe_write_rst_n)
      fe_write_addr == fe_write_ptr[FE_FIFO_ADDR_BITS-1:0]);

  // OCCUPANCY
  // The pointers are compared across the clock domains here, which is exact
  // only because the testbench never places edges of the two clocks together.
  a_no_overwrite :
  assert property (@(posedge clk_sample) disable iff (!fe_write_rst_n || !rst_n)
      FE_FIFO_PTR_BITS'(fe_write_ptr - fe_read_ptr) < FE_FIFO_PTR_BITS'(ML_INPUT_FIFO_DEPTH));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !fe_write_rst_n)
      fe_fifo_read |-> FE_FIFO_PTR_BITS'(fe_write_ptr - fe_read_ptr) >= (fe_fifo_skip ? 2 : 1));

  a_level_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fe_fifo_level) <= ML_INPUT_FIFO_DEPTH);

  // SLOT COUNTER
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fe_slot_phase) < ML_SLOT_CYCLES);

  a_phase_steps :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> fe_slot_phase == (($past(
      fe_slot_phase
  ) == PhaseLast) ? '0 : $past(
      fe_slot_phase
  ) + 1'b1));

  a_valid_at_phase_zero :
  assert property (@(posedge clk) disable iff (!rst_n) fe_input_valid == (fe_slot_phase == 0));

  a_index_steps :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && fe_input_valid |-> fe_input_index == $past(
      fe_input_index
  ) + 1);

  a_index_held :
  assert property (@(posedge clk) disable iff (!rst_n) !fe_input_valid |-> fe_input_index == $past(
      fe_input_index
  ));

  a_boundary_before_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_block_boundary |=> fe_input_valid && fe_input_index[FE_BLOCK_INPUT_BITS-1:0] == 0);

  a_block_after_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && fe_input_valid && fe_input_index[FE_BLOCK_INPUT_BITS-1:0] == 0 &&
      fe_input_index != 0 |-> $past(
      fe_block_boundary
  ));

  // COMMON PACING
  // One decision a slot moves the read pointer for all three bands, and each
  // band's byte comes from the same FIFO entry.
  a_read_in_last_phase :
  assert property (@(posedge clk) disable iff (!rst_n) fe_fifo_read |-> fe_slot_phase == PhaseLast);

  a_skip_with_read :
  assert property (@(posedge clk) disable iff (!rst_n) fe_fifo_skip |-> fe_fifo_read && fe_running);

  a_gap_when_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_slot_phase == PhaseLast |=> fe_input_gap == !$past(
      fe_fifo_read
  ));

  logic [ FE_FIFO_ADDR_BITS-1:0] read_addr;
  logic [FE_FIFO_ENTRY_BITS-1:0] read_entry;

  assign read_addr  = fe_read_ptr[FE_FIFO_ADDR_BITS-1:0] + FE_FIFO_ADDR_BITS'(fe_fifo_skip);
  assign read_entry = fe_fifo_entries[read_addr*FE_FIFO_ENTRY_BITS+:FE_FIFO_ENTRY_BITS];

  generate
    for (genvar band = 0; band < ML_BANDS; band++) begin : g_band
      a_band_from_read_entry :
      assert property (@(posedge clk) disable iff (!rst_n)
          fe_fifo_read |=> fe_input_data[band*BandBits+:BandBits] ==
          $past(
          read_entry[band*BandBits+:BandBits]
      ));
    end
  endgenerate

  a_event_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) fe_stream_event |-> fe_input_valid && $past(
      fe_running
  ));

  // SAMPLE-DOMAIN FLUSH
  a_no_decision_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_flush && fe_slot_phase == PhaseLast |=> fe_input_gap && !fe_stream_event);

  logic [3*ML_INDEX_BITS-1:0] stream_counts;

  assign stream_counts = {fe_gap_count, fe_slip_count, fe_restart_count};

  a_no_count_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) fe_flush |=> $stable(stream_counts));

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_flush |=> !fe_running && fe_fifo_level == 0 && fe_read_ptr == 0);

  // CORE-EDGE UPDATES
  // Read-side registers change only at clk edges while rst_n is high. The check
  // runs on the value change itself, because a clocked property samples only at
  // the edges.
  localparam int ReadSideBits = 1 + 2 * FE_FIFO_PTR_BITS + FE_FIFO_PTR_BITS * FE_SYNC_STAGES +
      FE_SYNC_STAGES + ML_SLOT_PHASE_BITS + 4 + FE_FIFO_ENTRY_BITS + 5 * ML_INDEX_BITS;

  logic [ReadSideBits-1:0] read_side;
  realtime last_core_edge = -1.0;

  assign read_side = {
    fe_running,
    fe_fifo_level,
    fe_read_ptr,
    fe_pointer_stages,
    fe_flush_stages,
    fe_slot_phase,
    fe_input_valid,
    fe_input_gap,
    fe_block_boundary,
    fe_stream_event,
    fe_input_data,
    fe_input_index,
    fe_start_index,
    fe_gap_count,
    fe_slip_count,
    fe_restart_count
  };

  always @(posedge clk) last_core_edge = $realtime;

  always @(read_side) begin
    if (rst_n && $realtime > 0) begin
      a_read_side_on_core_edge :
      assert ($realtime == last_core_edge)
      else $error("read side of the input FIFO changed between clk edges");
    end
  end

  // COVER POINTS
  cover_fe_stream_start :
  cover property (@(posedge clk) disable iff (!rst_n) fe_stream_event);

  cover_fe_slip :
  cover property (@(posedge clk) disable iff (!rst_n) fe_fifo_skip);

  cover_fe_flush_while_running :
  cover property (@(posedge clk) disable iff (!rst_n) fe_flush && fe_running);

  cover_fe_gap_while_running :
  cover property (@(posedge clk) disable iff (!rst_n)
      fe_running && fe_slot_phase == PhaseLast && !fe_fifo_read);

endmodule

bind ml_fe_input ml_fe_input_checker u_ml_fe_input_checker (
    .clk_sample       (clk_sample),
    .clk              (clk),
    .rst_n            (rst_n),
    .fe_write_rst_n   (fe_write_rst_n),
    .fe_flush         (fe_flush),
    .fe_flush_stages  (u_flush_sync.sync_stage),
    .fe_write_ptr     (u_fifo.fe_write_ptr),
    .fe_write_gray    (u_fifo.fe_write_gray),
    .fe_write_addr    (u_fifo.fe_write_addr),
    .fe_read_ptr      (u_fifo.fe_read_ptr),
    .fe_pointer_stages(u_fifo.u_write_ptr_sync.sync_stage),
    .fe_fifo_level    (fe_fifo_level),
    .fe_fifo_read     (fe_fifo_read),
    .fe_fifo_skip     (fe_fifo_skip),
    .fe_fifo_entries  (u_fifo.fe_fifo_entries),
    .fe_slot_phase    (fe_slot_phase),
    .fe_input_valid   (fe_input_valid),
    .fe_input_gap     (fe_input_gap),
    .fe_input_data    (fe_input_data),
    .fe_input_index   (fe_input_index),
    .fe_block_boundary(fe_block_boundary),
    .fe_running       (fe_running),
    .fe_stream_event  (fe_stream_event),
    .fe_start_index   (fe_start_index),
    .fe_gap_count     (fe_gap_count),
    .fe_slip_count    (fe_slip_count),
    .fe_restart_count (fe_restart_count)
);
