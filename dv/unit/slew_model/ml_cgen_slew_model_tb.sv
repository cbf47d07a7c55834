module ml_cgen_slew_model_tb #(
    parameter int Band = 2
);
  import ml_model_pkg::*;
  import ml_slew_model_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  ml_slew_if slew_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  ml_cgen_slew #(
      .BAND(Band)
  ) u_slew (
      .clk               (clk),
      .rst_n             (rst_n),
      .profile_bus       (slew_if.profile_bus),
      .slew_load_valid   (slew_if.slew_load_valid),
      .slew_load_index   (slew_if.slew_load_index),
      .slew_load_data    (slew_if.slew_load_data),
      .slew_start        (slew_if.slew_start),
      .slew_init         (slew_if.slew_init),
      .slew_channel      (slew_if.slew_channel),
      .slew_count        (slew_if.slew_count),
      .slew_args         (slew_if.slew_args),
      .slew_busy         (slew_if.slew_busy),
      .slew_done         (slew_if.slew_done),
      .slew_store_request(slew_if.slew_store_request),
      .slew_store_index  (slew_if.slew_store_index),
      .slew_store_data   (slew_if.slew_store_data)
  );

  initial begin
    int unsigned seed;
    string name;
    ml_slew_model_test test;
    ml_slew_l1c_test l1c_test;

    seed = 1;
    name = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", name));
    void'($urandom(seed));
    rst_n = 1'b0;
    if (name == "l1c") begin
      l1c_test = new(slew_if, Band, seed);
      test = l1c_test;
    end else begin
      test = new(slew_if, Band, seed);
    end
    test.reset_outputs();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    test.run();
    if (test.passed()) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
