// Random input and resets on ml_sync and ml_reset_sync, compared with a cycle model.
module ml_sync_check #(
    parameter int             WIDTH       = 3,
    parameter int             STAGES      = 3,
    parameter bit [WIDTH-1:0] RESET_VALUE = 3'b101,
    parameter int             CYCLES      = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic             rst_n;
  logic [WIDTH-1:0] sync_in;
  logic [WIDTH-1:0] sync_out;
  logic             rst_sync_n;

  ml_sync #(
      .WIDTH      (WIDTH),
      .STAGES     (STAGES),
      .RESET_VALUE(RESET_VALUE)
  ) u_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_in (sync_in),
      .sync_out(sync_out)
  );

  ml_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (rst_sync_n)
  );

  int compared;
  int resets;

  task automatic report(input string what, input logic [WIDTH-1:0] actual,
                        input logic [WIDTH-1:0] expected);
    errors++;
    if (errors < 10)
      $display("ERROR: %m %s is %b, expected %b at %0t", what, actual, expected, $time);
  endtask

  // CYCLE MODEL
  // history[0] is the value sampled at the last edge out of reset.
  initial begin : cycle_model
    logic [WIDTH-1:0] history            [STAGES];
    logic [WIDTH-1:0] driven;
    int               edges_out_of_reset;
    bit               reset_at_edge;
    int               reset_cycles_left;

    done = 0;
    errors = 0;
    rst_n = 0;
    sync_in = '0;
    driven = '0;
    reset_at_edge = 1;
    reset_cycles_left = 3;
    edges_out_of_reset = 0;
    foreach (history[stage]) history[stage] = RESET_VALUE;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Apply the rising edge that just passed
      if (!reset_at_edge) begin
        for (int stage = STAGES - 1; stage > 0; stage--) history[stage] = history[stage-1];
        history[0] = driven;
        edges_out_of_reset++;
      end

      if (sync_out !== history[STAGES-1]) report("sync_out", sync_out, history[STAGES-1]);
      else compared++;
      if (rst_sync_n !== (edges_out_of_reset >= 2)) begin
        report("rst_sync_n", WIDTH'(rst_sync_n), WIDTH'(edges_out_of_reset >= 2));
      end

      // Drive the next cycle
      driven  = WIDTH'($urandom);
      sync_in = driven;

      // Reset changes away from the clock edge
      if (reset_cycles_left > 0) begin
        reset_cycles_left--;
        if (reset_cycles_left == 0) begin
          #2 rst_n = 1;
          reset_at_edge = 0;
        end
      end else if ($urandom_range(199) == 0) begin
        resets++;
        reset_cycles_left = $urandom_range(3, 1);
        #2 rst_n = 0;
        #1;
        if (sync_out !== RESET_VALUE) report("sync_out in reset", sync_out, RESET_VALUE);
        if (rst_sync_n !== 1'b0) report("rst_sync_n in reset", WIDTH'(rst_sync_n), '0);
        foreach (history[stage]) history[stage] = RESET_VALUE;
        edges_out_of_reset = 0;
        reset_at_edge = 1;
      end
    end

    if (compared < CYCLES / 2 || resets < CYCLES / 400) begin
      errors++;
      $display("ERROR: %m too little checked: %0d compared, %0d resets", compared, resets);
    end
    $display("%m: %0d cycles compared, %0d resets", compared, resets);
    done = 1;
  end

endmodule
