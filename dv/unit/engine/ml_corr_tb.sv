module ml_corr_tb;
  import ml_model_pkg::*;
  import ml_corr_tb_pkg::*;

  localparam int Band = 1;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  ml_eng_if eng_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  ml_corr #(
      .BAND(Band)
  ) u_corr (
      .clk                (clk),
      .rst_n              (rst_n),
      .profile_bus        (eng_if.profile_bus),
      .eng_slot_start     (eng_if.eng_slot_start),
      .eng_channel        (eng_if.eng_channel),
      .eng_block          (eng_if.eng_block),
      .eng_activate       (eng_if.eng_activate),
      .eng_pending        (eng_if.eng_pending),
      .eng_replaced       (eng_if.eng_replaced),
      .eng_overrun        (eng_if.eng_overrun),
      .eng_generation     (eng_if.eng_generation),
      .eng_load_valid     (eng_if.eng_load_valid),
      .eng_load_index     (eng_if.eng_load_index),
      .eng_load_data      (eng_if.eng_load_data),
      .eng_sample_valid   (eng_if.eng_sample_valid),
      .eng_sample_data    (eng_if.eng_sample_data),
      .eng_sample_index   (eng_if.eng_sample_index),
      .eng_sample_last    (eng_if.eng_sample_last),
      .eng_drained        (eng_if.eng_drained),
      .eng_store_request  (eng_if.eng_store_request),
      .eng_store_index    (eng_if.eng_store_index),
      .eng_store_data     (eng_if.eng_store_data),
      .eng_promoted       (eng_if.eng_promoted),
      .dump_valid         (eng_if.dump_valid),
      .dump_beat          (eng_if.dump_beat),
      .dump_data          (eng_if.dump_data),
      .dump_raw_log       (eng_if.dump_raw_log),
      .latch_armed        (eng_if.latch_armed),
      .latch_block        (eng_if.latch_block),
      .latch_position     (eng_if.latch_position),
      .capture_valid      (eng_if.capture_valid),
      .capture_channel    (eng_if.capture_channel),
      .capture_generation (eng_if.capture_generation),
      .capture_data       (eng_if.capture_data),
      .table_reg_request  (1'b0),
      .ureg_write         (1'b0),
      .ureg_address       ('0),
      .ureg_write_data    ('0),
      .table_reg_done     (),
      .table_reg_error    (),
      .table_reg_read_data(),
      .table_busy         (1'b0)
  );

  initial begin
    int unsigned seed;
    int idle_percent;
    string test_name;
    ml_corr_test test;
    bit ok;

    seed = 1;
    test_name = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));

    rst_n = 1'b0;
    case (test_name)
      "random": begin
        ml_corr_random_test random_test;
        random_test = new(eng_if, Band, seed);
        test = random_test;
      end
      "directed": begin
        ml_corr_directed_test directed_test;
        directed_test = new(eng_if, Band, seed);
        test = directed_test;
      end
      "long": begin
        ml_corr_long_test long_test;
        long_test = new(eng_if, Band, seed);
        test = long_test;
      end
      "latch": begin
        ml_corr_latch_test latch_test;
        latch_test = new(eng_if, Band, seed);
        test = latch_test;
      end
      "cl": begin
        ml_corr_cl_test cl_test;
        cl_test = new(eng_if, Band, seed);
        test = cl_test;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    if ($value$plusargs("idle=%d", idle_percent)) test.driver.idle_percent = idle_percent;
    test.driver.reset_outputs();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    test.run();
    ok = test.passed();
    if (ok) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
