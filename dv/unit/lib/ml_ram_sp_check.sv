// Random traffic on one ml_ram_sp, compared with a reference array.
module ml_ram_sp_check #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 256,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int AddressWidth = $clog2(DEPTH);

  logic                    ram_enable;
  logic                    ram_write;
  logic [AddressWidth-1:0] ram_address;
  logic [       WIDTH-1:0] ram_write_data;
  logic [       WIDTH-1:0] ram_read_data;

  ml_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk           (clk),
      .ram_enable    (ram_enable),
      .ram_write     (ram_write),
      .ram_address   (ram_address),
      .ram_write_data(ram_write_data),
      .ram_read_data (ram_read_data)
  );

  // REFERENCE
  // A word never written holds its power-up value, which is learned on its
  // first read and must not change afterwards.
  logic [WIDTH-1:0] reference        [DEPTH];
  bit               reference_known  [DEPTH];

  int               compared;
  int               write_cycles;
  int               power_up_reads;
  int               power_up_repeats;
  int               idle_cycles;
  int               idle_holds;

  initial begin : traffic
    bit                      enabled_before;
    bit                      ignore_before;
    bit                      expect_known;
    logic [AddressWidth-1:0] expect_address;
    logic [       WIDTH-1:0] expect_data;
    logic [       WIDTH-1:0] output_before;
    logic [       WIDTH-1:0] last_power_up;
    int                      hot_base;

    done = 0;
    errors = 0;
    ram_enable = 0;
    ram_write = 0;
    ram_address = '0;
    ram_write_data = '0;
    enabled_before = 0;
    ignore_before = 0;
    last_power_up = '0;
    output_before = '0;
    hot_base = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Check the previous cycle
      if (enabled_before && !ignore_before) begin
        if (!expect_known) begin
          power_up_reads++;
          if (ram_read_data == last_power_up) power_up_repeats++;
          last_power_up = ram_read_data;
          reference[expect_address] = ram_read_data;
          reference_known[expect_address] = 1;
        end else if (ram_read_data !== expect_data) begin
          errors++;
          if (errors < 10) begin
            $display("ERROR: %m cycle %0d address %0d read %h expected %h", cycle, expect_address,
                     ram_read_data, expect_data);
          end
        end else begin
          compared++;
        end
      end else if (!enabled_before && cycle > 1) begin
        idle_cycles++;
        if (ram_read_data === output_before) idle_holds++;
      end
      output_before = ram_read_data;

      // Drive the next cycle
      if (cycle % 500 == 0) hot_base = $urandom_range(DEPTH - 1);
      ram_enable = ($urandom_range(3) != 0);
      ram_write  = ($urandom_range(1) != 0);
      if ($urandom_range(1) != 0)
        ram_address = AddressWidth'((hot_base + $urandom_range(3)) % DEPTH);
      else ram_address = AddressWidth'($urandom_range(DEPTH - 1));
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        ram_write_data[bit_index] = $urandom_range(1) != 0;
      end

      // A write cycle returns the old contents
      enabled_before = ram_enable;
      ignore_before  = 0;
      expect_address = ram_address;
      expect_known   = reference_known[ram_address];
      expect_data    = reference[ram_address];
      if (ram_enable && ram_write) begin
        write_cycles++;
        // The old contents of an unwritten word are not learned here
        ignore_before = !expect_known;
        reference[ram_address] = ram_write_data;
        reference_known[ram_address] = 1;
      end
    end

    // COVERAGE OF THE CHECK
    if (compared < CYCLES / 4 || write_cycles < CYCLES / 8 || power_up_reads < 4) begin
      errors++;
      $display("ERROR: %m too little checked: %0d compared, %0d writes, %0d power-up reads",
               compared, write_cycles, power_up_reads);
    end
    if (power_up_repeats * 4 > power_up_reads) begin
      errors++;
      $display("ERROR: %m power-up contents repeat: %0d of %0d reads", power_up_repeats,
               power_up_reads);
    end
    if (idle_holds * 8 > idle_cycles) begin
      errors++;
      $display("ERROR: %m output held over %0d of %0d idle cycles", idle_holds, idle_cycles);
    end
    $display("%m: %0d reads compared, %0d writes, %0d power-up reads, %0d idle cycles", compared,
             write_cycles, power_up_reads, idle_cycles);
    done = 1;
  end

endmodule
