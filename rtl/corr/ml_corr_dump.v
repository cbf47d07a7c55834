// Two dump-record holding registers, each drained as four 128-bit beats.
module ml_corr_dump (
    clk,
    rst_n,
    dump_capture,
    dump_record,
    dump_record_raw_log,
    dump_valid,
    dump_beat,
    dump_data,
    dump_raw_log
);

  `include "ml_sizes.vh"

  input wire clk;
  input wire rst_n;
  input wire dump_capture;
  input wire [ML_RECORD_BITS-1:0] dump_record;
  input wire dump_record_raw_log;
  output wire dump_valid;
  output wire [ML_RECORD_BEAT_BITS-1:0] dump_beat;
  output wire [ML_BEAT_BITS-1:0] dump_data;
  output wire dump_raw_log;

  localparam integer HOLDERS = 2;
  localparam integer BEAT_BITS = 2;

  // HOLDING REGISTERS
  reg  [ML_RECORD_BITS-1:0] dump_holder0;
  reg  [ML_RECORD_BITS-1:0] dump_holder1;
  reg                       dump_holder0_log;
  reg                       dump_holder1_log;
  reg  [       HOLDERS-1:0] dump_full;
  reg                       dump_write_select;
  reg                       dump_read_select;
  reg  [     BEAT_BITS-1:0] dump_beat_q;

  wire                      draining = dump_full[dump_read_select];
  wire                      last_beat = &dump_beat_q;

  always @(posedge clk) begin
    if (dump_capture && !dump_write_select) begin
      dump_holder0     <= dump_record;
      dump_holder0_log <= dump_record_raw_log;
    end
    if (dump_capture && dump_write_select) begin
      dump_holder1     <= dump_record;
      dump_holder1_log <= dump_record_raw_log;
    end
  end

  // FILL AND DRAIN
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_full         <= {HOLDERS{1'b0}};
      dump_write_select <= 1'b0;
      dump_read_select  <= 1'b0;
      dump_beat_q       <= {BEAT_BITS{1'b0}};
    end else begin
      if (dump_capture) begin
        dump_full[dump_write_select] <= 1'b1;
        dump_write_select            <= ~dump_write_select;
      end
      if (draining) begin
        dump_beat_q <= dump_beat_q + 1'b1;
        if (last_beat) begin
          dump_full[dump_read_select] <= 1'b0;
          dump_read_select            <= ~dump_read_select;
        end
      end
    end
  end

  assign dump_valid = draining;
  assign dump_beat  = dump_beat_q;
  wire [ML_RECORD_BITS-1:0] draining_record = dump_read_select ? dump_holder1 : dump_holder0;

  assign dump_data = draining_record[dump_beat_q*ML_BEAT_BITS+:ML_BEAT_BITS];
  assign dump_raw_log = dump_read_select ? dump_holder1_log : dump_holder0_log;

endmodule
