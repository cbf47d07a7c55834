// Unit test of the RAM wrappers and synchronizers.
module ml_lib_tb;

  localparam int Cycles = 20000;
  localparam int SpShapes = 11;
  localparam int RegisterFileShapes = 4;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic [          SpShapes-1:0] sp_done;
  int                            sp_errors           [          SpShapes];
  logic [RegisterFileShapes-1:0] register_file_done;
  int                            register_file_errors[RegisterFileShapes];
  logic                          sync_done;
  int                            sync_errors;

  // SINGLE-PORT SHAPES
  // Every macro shape, plus two shapes built from flops
  ml_ram_sp_check #(
      .WIDTH (32),
      .DEPTH (256),
      .CYCLES(Cycles)
  ) u_sp_256x32 (
      .clk(clk),
      .done(sp_done[0]),
      .errors(sp_errors[0])
  );
  ml_ram_sp_check #(
      .WIDTH (34),
      .DEPTH (256),
      .CYCLES(Cycles)
  ) u_sp_256x34 (
      .clk(clk),
      .done(sp_done[1]),
      .errors(sp_errors[1])
  );
  ml_ram_sp_check #(
      .WIDTH (256),
      .DEPTH (256),
      .CYCLES(Cycles)
  ) u_sp_256x256 (
      .clk(clk),
      .done(sp_done[2]),
      .errors(sp_errors[2])
  );
  ml_ram_sp_check #(
      .WIDTH (64),
      .DEPTH (128),
      .CYCLES(Cycles)
  ) u_sp_128x64 (
      .clk(clk),
      .done(sp_done[3]),
      .errors(sp_errors[3])
  );
  ml_ram_sp_check #(
      .WIDTH (256),
      .DEPTH (64),
      .CYCLES(Cycles)
  ) u_sp_64x256 (
      .clk(clk),
      .done(sp_done[4]),
      .errors(sp_errors[4])
  );
  ml_ram_sp_check #(
      .WIDTH (39),
      .DEPTH (2048),
      .CYCLES(Cycles)
  ) u_sp_2048x39 (
      .clk(clk),
      .done(sp_done[5]),
      .errors(sp_errors[5])
  );
  ml_ram_sp_check #(
      .WIDTH (128),
      .DEPTH (256),
      .CYCLES(Cycles)
  ) u_sp_256x128 (
      .clk(clk),
      .done(sp_done[6]),
      .errors(sp_errors[6])
  );
  ml_ram_sp_check #(
      .WIDTH (64),
      .DEPTH (256),
      .CYCLES(Cycles)
  ) u_sp_256x64 (
      .clk(clk),
      .done(sp_done[7]),
      .errors(sp_errors[7])
  );
  ml_ram_sp_check #(
      .WIDTH (8),
      .DEPTH (512),
      .CYCLES(Cycles)
  ) u_sp_512x8 (
      .clk(clk),
      .done(sp_done[8]),
      .errors(sp_errors[8])
  );
  ml_ram_sp_check #(
      .WIDTH (24),
      .DEPTH (16),
      .CYCLES(Cycles)
  ) u_sp_flops_16x24 (
      .clk(clk),
      .done(sp_done[9]),
      .errors(sp_errors[9])
  );
  ml_ram_sp_check #(
      .WIDTH (40),
      .DEPTH (100),
      .CYCLES(Cycles)
  ) u_sp_flops_100x40 (
      .clk(clk),
      .done(sp_done[10]),
      .errors(sp_errors[10])
  );

  // TWO-PORT SHAPES
  ml_ram_1r1w_check #(
      .WIDTH (64),
      .DEPTH (128),
      .CYCLES(Cycles)
  ) u_rf_128x64 (
      .clk(clk),
      .done(register_file_done[0]),
      .errors(register_file_errors[0])
  );
  ml_ram_1r1w_check #(
      .WIDTH (64),
      .DEPTH (64),
      .CYCLES(Cycles)
  ) u_rf_64x64 (
      .clk(clk),
      .done(register_file_done[1]),
      .errors(register_file_errors[1])
  );
  ml_ram_1r1w_check #(
      .WIDTH (46),
      .DEPTH (32),
      .CYCLES(Cycles)
  ) u_rf_32x46 (
      .clk(clk),
      .done(register_file_done[2]),
      .errors(register_file_errors[2])
  );
  ml_ram_1r1w_check #(
      .WIDTH (20),
      .DEPTH (12),
      .CYCLES(Cycles)
  ) u_rf_flops_12x20 (
      .clk(clk),
      .done(register_file_done[3]),
      .errors(register_file_errors[3])
  );

  // SYNCHRONIZERS
  ml_sync_check #(
      .WIDTH(3),
      .STAGES(3),
      .RESET_VALUE(3'b101),
      .CYCLES(Cycles)
  ) u_sync (
      .clk(clk),
      .done(sync_done),
      .errors(sync_errors)
  );

  // RESULT
  initial begin
    int total_errors;
    fork
      wait (&sp_done && &register_file_done && sync_done);
      begin
        #(Cycles * 20);
        $display("ERROR: time-out waiting for the checks");
      end
    join_any
    disable fork;

    total_errors = sync_errors;
    foreach (sp_errors[index]) total_errors += sp_errors[index];
    foreach (register_file_errors[index]) total_errors += register_file_errors[index];
    if (!(&sp_done && &register_file_done && sync_done)) total_errors++;

    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", total_errors);
    $finish;
  end

endmodule
