// Reset synchronizer with asynchronous assertion and release on the clock.
module ml_reset_sync (
    input  wire clk,
    input  wire rst_async_n,
    output wire rst_sync_n
);

  // The first flop samples a constant, so no scan or test-mode bypass is
  // needed to control the output from rst_async_n. The two stages are separate
  // registers because only the second one drives asynchronous resets.
  reg reset_first;
  reg reset_last;

  always @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      reset_first <= 1'b0;
      reset_last  <= 1'b0;
    end else begin
      reset_first <= 1'b1;
      reset_last  <= reset_first;
    end
  end

  assign rst_sync_n = reset_last;

endmodule
