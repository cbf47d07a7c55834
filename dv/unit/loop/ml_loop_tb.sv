module ml_loop_tb;
  import ml_loop_dv_pkg::*;
  import ml_loop_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  ml_loop_if loop_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  ml_loop u_loop (
      .clk                  (clk),
      .rst_n                (rst_n),
      .loop_reg_request     (loop_if.loop_reg_request),
      .ureg_write           (loop_if.ureg_write),
      .ureg_address         (loop_if.ureg_address),
      .ureg_write_data      (loop_if.ureg_write_data),
      .loop_reg_done        (loop_if.loop_reg_done),
      .loop_reg_error       (loop_if.loop_reg_error),
      .loop_reg_read_data   (loop_if.loop_reg_read_data),
      .dump_valid           (loop_if.dump_valid),
      .dump_beat            (loop_if.dump_beat),
      .dump_data            (loop_if.dump_data),
      .chan_event_valid     (loop_if.chan_event_valid),
      .chan_event_channel   (loop_if.chan_event_channel),
      .chan_event_generation(loop_if.chan_event_generation),
      .loop_cmd_valid       (loop_if.loop_cmd_valid),
      .loop_cmd_ready       (loop_if.loop_cmd_ready),
      .loop_cmd_data        (loop_if.loop_cmd_data),
      .loop_result_valid    (loop_if.loop_result_valid),
      .loop_result_data     (loop_if.loop_result_data),
      .loop_job_valid       (loop_if.loop_job_valid),
      .loop_job_ready       (loop_if.loop_job_ready),
      .loop_job_data        (loop_if.loop_job_data),
      .acq_loop_valid       (loop_if.acq_loop_valid),
      .acq_loop_data        (loop_if.acq_loop_data),
      .soft_valid           (loop_if.soft_valid),
      .soft_ready           (loop_if.soft_ready),
      .soft_data            (loop_if.soft_data),
      .loop_record_valid    (loop_if.loop_record_valid),
      .loop_record_beat     (loop_if.loop_record_beat),
      .loop_record_data     (loop_if.loop_record_data),
      .loop_record_ready    (loop_if.loop_record_ready),
      .loop_irq_event       (loop_if.loop_irq_event),
      .loop_stale_event     (loop_if.loop_stale_event)
  );


  initial begin : main
    ml_loop_rtl_processor proc;
    ml_loop_tests tests;
    string name;
    proc  = new(loop_if);
    tests = new(proc);
    if (!$value$plusargs("test=%s", name)) name = "uc2_short";
    proc.init_ports();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    proc.start_monitors();
    tests.run(name);
    $finish;
  end
endmodule
