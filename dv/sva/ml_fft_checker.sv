// Handshake and buffer rules of ml_fft, bound into every instance.
module ml_fft_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       fft_start,
    input logic       fft_busy,
    input logic       fft_done,
    input logic [5:0] fft_exponent,
    input logic       fft_load_valid,
    input logic       fft_read_valid,
    input logic       fft_read_valid_s1,
    input logic       fft_read_buffer_s1,
    input logic       fft_write_valid_s10,
    input logic       fft_write_buffer_s10
);

  `include "ml_fft.vh"

  // Cycles since the last accepted start, held at its limit when idle
  int unsigned since_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start <= FFT_CYCLES + 1;
    end else if (fft_start && !fft_busy) begin
      since_start <= 1;
    end else if (since_start <= FFT_CYCLES) begin
      since_start <= since_start + 1;
    end
  end

  // START AND BUSY
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fft_start |-> !fft_busy);

  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) fft_start |=> fft_busy);

  a_busy_only_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) !fft_busy && !fft_start |=> !fft_busy);

  a_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) fft_busy && !fft_done |=> fft_busy);

  // DONE
  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) fft_done |-> fft_busy);

  a_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) fft_done |=> !fft_busy && !fft_done);

  a_done_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_done == (fft_busy && since_start == FFT_CYCLES));

  // EXPONENT
  a_exponent_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fft_done || !fft_busy) && !fft_start |=> $stable(
      fft_exponent
  ));

  a_exponent_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_done |-> int'(fft_exponent) <= 3 * FFT_PASSES);

  // PORTS WHILE IDLE
  // The user must leave the ports alone while busy. A unit test that drives
  // them anyway, to check that they are ignored, says so with +busy_traffic.
  bit busy_traffic;

  initial busy_traffic = $test$plusargs("busy_traffic");

  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fft_load_valid && !busy_traffic |-> !fft_busy);

  a_read_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fft_read_valid && !busy_traffic |-> !fft_busy);

  // BUFFERS
  // Each buffer is single-ported, so a read and a write must not meet.
  a_buffers_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_read_valid_s1 && fft_write_valid_s10 |-> fft_read_buffer_s1 != fft_write_buffer_s10);

  // COVER POINTS
  cover_fft_load_with_read :
  cover property (@(posedge clk) disable iff (!rst_n) fft_load_valid && fft_read_valid);

  cover_fft_start_with_load :
  cover property (@(posedge clk) disable iff (!rst_n) fft_start && fft_load_valid);

  cover_fft_done :
  cover property (@(posedge clk) disable iff (!rst_n) fft_done);

endmodule

bind ml_fft ml_fft_checker u_fft_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .fft_start           (fft_start),
    .fft_busy            (fft_busy),
    .fft_done            (fft_done),
    .fft_exponent        (fft_exponent),
    .fft_load_valid      (fft_load_valid),
    .fft_read_valid      (fft_read_valid),
    .fft_read_valid_s1   (fft_read_valid_s1),
    .fft_read_buffer_s1  (fft_read_buffer_s1),
    .fft_write_valid_s10 (fft_write_valid_s10),
    .fft_write_buffer_s10(fft_write_buffer_s10)
);
