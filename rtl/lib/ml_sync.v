// Flop-chain synchronizer for single bits and Gray-coded buses.
module ml_sync #(
    parameter integer             WIDTH       = 1,
    parameter integer             STAGES      = 2,
    parameter         [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] sync_in,
    output wire [WIDTH-1:0] sync_out
);

  // Only the first stage may go metastable. Every bit is sampled on its own,
  // so a bus is safe only when at most one bit changes between samples.
  reg [WIDTH*STAGES-1:0] sync_stage;

  generate
    if (STAGES < 2) begin : g_too_few_stages
      ml_sync_needs_two_stages u_needs_two_stages ();
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_stage <= {STAGES{RESET_VALUE}};
    end else begin
      sync_stage <= {sync_stage[WIDTH*(STAGES-1)-1:0], sync_in};
    end
  end

  assign sync_out = sync_stage[WIDTH*STAGES-1-:WIDTH];

endmodule
