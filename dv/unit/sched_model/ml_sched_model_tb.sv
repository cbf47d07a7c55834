module ml_sched_model_tb;
  import ml_model_pkg::*;
  import ml_sched_model_pkg::*;

  localparam int Band = 1;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  ml_sched_model_if bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  ml_sched #(
      .BAND(Band)
  ) u_sched (
      .clk                (clk),
      .rst_n              (rst_n),
      .track_valid        (bus.track_valid),
      .track_sample       (bus.track_sample),
      .track_index        (bus.track_index),
      .profile_bus        (bus.profile_bus),
      .sched_weil_busy    (),
      .sched_entry_late_event(),
      .host_cmd_valid     (bus.host_cmd_valid),
      .host_cmd_ready     (bus.host_cmd_ready),
      .host_cmd_data      (bus.host_cmd_data),
      .host_result_valid  (bus.host_result_valid),
      .host_result_data   (bus.host_result_data),
      .loop_cmd_valid     (bus.loop_cmd_valid),
      .loop_cmd_ready     (bus.loop_cmd_ready),
      .loop_cmd_data      (bus.loop_cmd_data),
      .loop_result_valid  (bus.loop_result_valid),
      .loop_result_data   (bus.loop_result_data),
      .status_channel     (bus.status_channel),
      .status_word        (bus.status_word),
      .sched_cmd_status   (bus.sched_cmd_status),
      .sched_reject_count (bus.sched_reject_count),
      .sched_overrun_count(bus.sched_overrun_count),
      .sched_stale_count  (bus.sched_stale_count),
      .sched_reject_event (bus.sched_reject_event),
      .sched_overrun_event(bus.sched_overrun_event),
      .sched_pass_start   (bus.sched_pass_start),
      .sched_hold         (bus.sched_hold),
      .eng_slot_start     (bus.eng_slot_start),
      .eng_channel        (bus.eng_channel),
      .eng_block          (bus.eng_block),
      .eng_generation     (bus.eng_generation),
      .eng_activate       (bus.eng_activate),
      .eng_pending        (bus.eng_pending),
      .eng_replaced       (bus.eng_replaced),
      .eng_overrun        (bus.eng_overrun),
      .eng_load_valid     (bus.eng_load_valid),
      .eng_load_index     (bus.eng_load_index),
      .eng_load_data      (bus.eng_load_data),
      .eng_sample_valid   (bus.eng_sample_valid),
      .eng_sample_data    (bus.eng_sample_data),
      .eng_sample_index   (bus.eng_sample_index),
      .eng_sample_last    (bus.eng_sample_last),
      .eng_drained        (bus.eng_drained),
      .eng_store_request  (bus.eng_store_request),
      .eng_store_index    (bus.eng_store_index),
      .eng_store_data     (bus.eng_store_data),
      .eng_promoted       (bus.eng_promoted),
      .slew_load_valid    (bus.slew_load_valid),
      .slew_load_index    (bus.slew_load_index),
      .slew_load_data     (bus.slew_load_data),
      .slew_start         (bus.slew_start),
      .slew_init          (bus.slew_init),
      .slew_channel       (bus.slew_channel),
      .slew_count         (bus.slew_count),
      .slew_args          (bus.slew_args),
      .slew_busy          (bus.slew_busy),
      .slew_done          (bus.slew_done),
      .slew_store_request (bus.slew_store_request),
      .slew_store_index   (bus.slew_store_index),
      .slew_store_data    (bus.slew_store_data),
      .chan_event_valid     (bus.chan_event_valid),
      .chan_event_channel   (bus.chan_event_channel),
      .chan_event_generation(bus.chan_event_generation)
  );

  initial begin
    int unsigned seed;
    string name;
    ml_sched_bench bench;
    ml_sched_test test;

    seed = 1;
    name = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", name));
    void'($urandom(seed));

    rst_n = 1'b0;
    bench = new(bus, Band, seed);
    bench.reset_outputs();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    fork
      bench.run();
    join_none
    test = new(bench, name);
    test.run();
    repeat (40) @(posedge clk);
    bench.finish();
    if (bench.passed()) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
