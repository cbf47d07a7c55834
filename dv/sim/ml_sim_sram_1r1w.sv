// Simulation model of a 1R1W ASAP7 register-file macro.
module ml_sim_sram_1r1w #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64
) (
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [        WIDTH-1:0] rdata_out,
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] memory[DEPTH];
  logic [63:0] random_state;

  // Xorshift64 steps on the model's own state.
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 64) begin
      random_state ^= random_state << 13;
      random_state ^= random_state >> 7;
      random_state ^= random_state << 17;
      word = WIDTH'({word, random_state});
    end
    return word;
  endfunction

  // POWER-UP CONTENTS
  // The seed is mixed with the instance path so that equal macros differ.
  initial begin
    int unsigned seed;
    string path;
    if (!$value$plusargs("ml_ram_seed=%d", seed)) seed = 1;
    path = $sformatf("%m");
    random_state = 64'h9e37_79b9_7f4a_7c15 ^ {32'd0, seed};
    for (int index = 0; index < path.len(); index++) begin
      random_state = (random_state ^ 64'(path[index])) * 64'h0000_0100_0000_01b3;
    end
    if (random_state == 0) random_state = 1;
    for (int index = 0; index < DEPTH; index++) memory[index] = random_word();
  end

  // WRITE PORT
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int index = 0; index < DEPTH; index++) memory[index] <= 'x;
    end else if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // A read of the address written on the same edge returns the old contents.
  // A cycle without ren_in leaves the output undefined, so it is filled with
  // random bits.
  always @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= random_word();
    end
  end

endmodule
