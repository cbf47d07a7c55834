// Simulation model of a single-port ASAP7 SRAM macro.
module ml_sim_sram_sp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory[DEPTH];
  logic [63:0] random_state;

  // RANDOM WORDS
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

  // ACCESS
  // A write cycle returns the old contents of the address. A cycle without
  // ce_in leaves the output undefined, so it is filled with random bits.
  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      rd_out <= 'x;
      if (we_in !== 1'b0) begin
        for (int index = 0; index < DEPTH; index++) memory[index] <= 'x;
      end
    end else if (ce_in) begin
      if (we_in) memory[addr_in] <= wd_in;
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= random_word();
    end
  end

endmodule
