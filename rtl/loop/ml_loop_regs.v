// Register page of the loop processor with the control-store and data RAM windows.
module ml_loop_regs (
    clk,
    rst_n,
    loop_reg_request,
    ureg_write,
    ureg_address,
    ureg_write_data,
    loop_reg_done,
    loop_reg_error,
    loop_reg_read_data,
    loop_run,
    loop_limit,
    loop_prog_size,
    loop_busy,
    loop_halt_event,
    loop_halt_cause,
    loop_halt_pc,
    loop_host_cs_enable,
    loop_host_cs_write,
    loop_host_cs_address,
    loop_host_cs_write_data,
    loop_cs_read_data,
    loop_host_request,
    loop_host_write,
    loop_host_address,
    loop_host_write_data,
    loop_host_grant,
    loop_dram_read_data,
    loop_dispatch_event,
    loop_abort_event,
    loop_abort_band,
    loop_abort_channel,
    loop_drop_count,
    loop_stale_event,
    loop_refusal_event,
    loop_result_error_count,
    loop_finish_event,
    loop_finish_cycles,
    loop_queue_level
);

  `include "ml_loop.vh"
  `include "ml_sizes.vh"

  input wire clk;
  input wire rst_n;
  input wire loop_reg_request;
  input wire ureg_write;
  input wire [ML_AXIL_ADDR_BITS-1:0] ureg_address;
  input wire [ML_AXIL_DATA_BITS-1:0] ureg_write_data;
  output reg loop_reg_done;
  output reg loop_reg_error;
  output reg [ML_AXIL_DATA_BITS-1:0] loop_reg_read_data;
  output reg loop_run;
  output reg [LOOP_CYCLE_BITS-1:0] loop_limit;
  output reg [LOOP_PC_BITS:0] loop_prog_size;
  input wire loop_busy;
  input wire loop_halt_event;
  input wire [LOOP_HALT_CAUSE_BITS-1:0] loop_halt_cause;
  input wire [LOOP_PC_BITS-1:0] loop_halt_pc;
  output wire loop_host_cs_enable;
  output wire loop_host_cs_write;
  output wire [LOOP_PC_BITS-1:0] loop_host_cs_address;
  output wire [LOOP_WORD_BITS-1:0] loop_host_cs_write_data;
  input wire [LOOP_WORD_BITS-1:0] loop_cs_read_data;
  output wire loop_host_request;
  output wire loop_host_write;
  output wire [LOOP_DATA_ADDR_BITS-1:0] loop_host_address;
  output wire [LOOP_WORD_BITS-1:0] loop_host_write_data;
  input wire loop_host_grant;
  input wire [LOOP_WORD_BITS-1:0] loop_dram_read_data;
  input wire loop_dispatch_event;
  input wire loop_abort_event;
  input wire [ML_BAND_BITS-1:0] loop_abort_band;
  input wire [ML_CHANNEL_BITS-1:0] loop_abort_channel;
  input wire [ML_BAND_BITS-1:0] loop_drop_count;
  input wire loop_stale_event;
  input wire loop_refusal_event;
  input wire [ML_BAND_BITS-1:0] loop_result_error_count;
  input wire loop_finish_event;
  input wire [LOOP_CYCLE_BITS-1:0] loop_finish_cycles;
  input wire [LOOP_QUEUE_ADDR_BITS:0] loop_queue_level;

  localparam integer W = LOOP_WORD_BITS;
  localparam integer C = LOOP_COUNTER_BITS;
  localparam integer ADDR_BITS = LOOP_DATA_ADDR_BITS;
  localparam [LOOP_PC_BITS:0] PROG_SIZE_MAX = LOOP_CS_WORDS[LOOP_PC_BITS:0];

  localparam [1:0] ACC_IDLE = 2'd0;
  localparam [1:0] ACC_CS = 2'd1;
  localparam [1:0] ACC_DATA = 2'd2;
  localparam [1:0] ACC_DATA_READ = 2'd3;

  reg          loop_request_s1;
  reg          loop_write_s1;
  reg  [ 15:0] loop_address_s1;
  reg  [W-1:0] loop_data_s1;
  reg  [  1:0] loop_access;
  reg          loop_halted;
  reg  [  1:0] loop_cause;
  reg  [ 10:0] loop_halt_address;
  reg  [ 10:0] loop_cs_address;
  reg  [ 10:0] loop_data_address;
  reg  [C-1:0] loop_dispatches;
  reg  [C-1:0] loop_aborts;
  reg  [  6:0] loop_abort_where;
  reg  [C-1:0] loop_mailbox_drops;
  reg  [C-1:0] loop_stale_count;
  reg  [C-1:0] loop_refusals;
  reg  [C-1:0] loop_result_errors;
  reg  [ 15:0] loop_last_cycles;
  reg  [ 15:0] loop_max_cycles;

  wire         loop_stopped = !loop_busy && !loop_run;

  // SATURATING COUNTERS
  function automatic [C-1:0] count_up;
    input [C-1:0] value;
    input [1:0] step;
    reg [C:0] sum;
    begin
      sum = {1'b0, value} + {{(C - 1) {1'b0}}, step};
      count_up = sum[C] ? {C{1'b1}} : sum[C-1:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_dispatches <= {C{1'b0}};
      loop_aborts <= {C{1'b0}};
      loop_abort_where <= 7'd0;
      loop_mailbox_drops <= {C{1'b0}};
      loop_stale_count <= {C{1'b0}};
      loop_refusals <= {C{1'b0}};
      loop_result_errors <= {C{1'b0}};
      loop_last_cycles <= 16'd0;
      loop_max_cycles <= 16'd0;
    end else begin
      loop_dispatches <= count_up(loop_dispatches, {1'b0, loop_dispatch_event});
      loop_aborts <= count_up(loop_aborts, {1'b0, loop_abort_event});
      loop_mailbox_drops <= count_up(loop_mailbox_drops, loop_drop_count);
      loop_stale_count <= count_up(loop_stale_count, {1'b0, loop_stale_event});
      loop_refusals <= count_up(loop_refusals, {1'b0, loop_refusal_event});
      loop_result_errors <= count_up(loop_result_errors, loop_result_error_count);
      if (loop_abort_event) begin
        loop_abort_where <= {loop_abort_band, loop_abort_channel};
      end
      if (loop_finish_event) begin
        loop_last_cycles <= loop_finish_cycles;
        if (loop_finish_cycles > loop_max_cycles) begin
          loop_max_cycles <= loop_finish_cycles;
        end
      end
    end
  end

  // REQUEST
  // A request is taken into S1 and answered from there, at once for a plain
  // register and after the RAM read for a window.
  wire [LOOP_PAGE_OFFSET_BITS-1:0] loop_offset = loop_address_s1[LOOP_PAGE_OFFSET_BITS-1:0];
  wire loop_known = loop_offset <= REG_LOOP_QUEUE[7:0] && loop_offset[1:0] == 2'b00;
  wire loop_cs_hit = loop_offset == REG_LOOP_CS_DATA[7:0];
  wire loop_data_hit = loop_offset == REG_LOOP_DATA_DATA[7:0];
  wire loop_plain = loop_request_s1 && loop_access == ACC_IDLE;
  wire loop_data_go = loop_access == ACC_DATA && loop_host_grant;

  wire unused_address_bits = ^loop_address_s1[15:8];

  assign loop_host_cs_enable = loop_plain && loop_cs_hit && loop_stopped;
  assign loop_host_cs_write = loop_write_s1;
  assign loop_host_cs_address = loop_cs_address;
  assign loop_host_cs_write_data = loop_data_s1;

  assign loop_host_request = loop_access == ACC_DATA;
  assign loop_host_write = loop_write_s1;
  assign loop_host_address = loop_data_address;
  assign loop_host_write_data = loop_data_s1;

  reg [W-1:0] loop_plain_data;

  always @(*) begin
    loop_plain_data = {W{1'b0}};
    case (loop_offset)
      REG_LOOP_CTRL[7:0]: loop_plain_data[LOOP_CTRL_RUN_BIT] = loop_run;
      REG_LOOP_STATUS[7:0]: begin
        loop_plain_data[LOOP_STATUS_BUSY_BIT] = loop_busy;
        loop_plain_data[LOOP_STATUS_HALTED_BIT] = loop_halted;
        loop_plain_data[LOOP_STATUS_STOPPED_BIT] = loop_stopped;
        loop_plain_data[LOOP_STATUS_CAUSE_LSB+:2] = loop_cause;
        loop_plain_data[LOOP_STATUS_PC_LSB+:11] = loop_halt_address;
      end
      REG_LOOP_LIMIT[7:0]: loop_plain_data[15:0] = loop_limit;
      REG_LOOP_PROG_SIZE[7:0]: loop_plain_data[11:0] = loop_prog_size;
      REG_LOOP_CS_ADDR[7:0]: loop_plain_data[10:0] = loop_cs_address;
      REG_LOOP_DATA_ADDR[7:0]: loop_plain_data[10:0] = loop_data_address;
      REG_LOOP_DISPATCHES[7:0]: loop_plain_data = loop_dispatches;
      REG_LOOP_ABORTS[7:0]: loop_plain_data = loop_aborts;
      REG_LOOP_ABORT_CHANNEL[7:0]: loop_plain_data[6:0] = loop_abort_where;
      REG_LOOP_MAILBOX_DROPS[7:0]: loop_plain_data = loop_mailbox_drops;
      REG_LOOP_STALE[7:0]: loop_plain_data = loop_stale_count;
      REG_LOOP_REFUSALS[7:0]: loop_plain_data = loop_refusals;
      REG_LOOP_RESULT_ERRORS[7:0]: loop_plain_data = loop_result_errors;
      REG_LOOP_LAST_CYCLES[7:0]: loop_plain_data[15:0] = loop_last_cycles;
      REG_LOOP_MAX_CYCLES[7:0]: loop_plain_data[15:0] = loop_max_cycles;
      REG_LOOP_QUEUE[7:0]: loop_plain_data[7:0] = loop_queue_level;
      default: loop_plain_data = {W{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_request_s1 <= 1'b0;
      loop_write_s1 <= 1'b0;
      loop_address_s1 <= 16'd0;
      loop_data_s1 <= {W{1'b0}};
      loop_access <= ACC_IDLE;
      loop_reg_done <= 1'b0;
      loop_reg_error <= 1'b0;
      loop_reg_read_data <= {W{1'b0}};
      loop_run <= 1'b0;
      loop_limit <= LOOP_LIMIT_RESET[15:0];
      loop_prog_size <= 12'd0;
      loop_cs_address <= 11'd0;
      loop_data_address <= 11'd0;
      loop_halted <= 1'b0;
      loop_cause <= 2'd0;
      loop_halt_address <= 11'd0;
    end else begin
      loop_reg_done <= 1'b0;
      loop_reg_error <= 1'b0;
      loop_reg_read_data <= {W{1'b0}};
      if (loop_reg_request) begin
        loop_request_s1 <= 1'b1;
        loop_write_s1 <= ureg_write;
        loop_address_s1 <= ureg_address;
        loop_data_s1 <= ureg_write_data;
      end

      // PLAIN REGISTERS AND WINDOW STARTS
      if (loop_plain) begin
        if (!loop_known) begin
          loop_request_s1 <= 1'b0;
          loop_reg_done   <= 1'b1;
          loop_reg_error  <= 1'b1;
        end else if (loop_cs_hit) begin
          if (!loop_stopped) begin
            loop_request_s1 <= 1'b0;
            loop_reg_done   <= 1'b1;
            loop_reg_error  <= 1'b1;
          end else begin
            loop_access <= ACC_CS;
          end
        end else if (loop_data_hit) begin
          loop_access <= ACC_DATA;
        end else begin
          loop_request_s1 <= 1'b0;
          loop_reg_done <= 1'b1;
          loop_reg_read_data <= loop_write_s1 ? {W{1'b0}} : loop_plain_data;
          if (loop_write_s1) begin
            case (loop_offset)
              REG_LOOP_CTRL[7:0]: begin
                loop_run <= loop_data_s1[LOOP_CTRL_RUN_BIT];
                if (loop_data_s1[LOOP_CTRL_RUN_BIT]) begin
                  loop_halted <= 1'b0;
                  loop_cause <= 2'd0;
                  loop_halt_address <= 11'd0;
                end
              end
              REG_LOOP_LIMIT[7:0]: loop_limit <= loop_data_s1[15:0];
              REG_LOOP_PROG_SIZE[7:0]:
              loop_prog_size <= loop_data_s1[11:0] > PROG_SIZE_MAX ||
                  |loop_data_s1[W-1:12] ? PROG_SIZE_MAX : loop_data_s1[11:0];
              REG_LOOP_CS_ADDR[7:0]: loop_cs_address <= loop_data_s1[10:0];
              REG_LOOP_DATA_ADDR[7:0]: loop_data_address <= loop_data_s1[10:0];
              default: ;
            endcase
          end
        end
      end

      // CONTROL STORE
      // The read data appears in the cycle after the access.
      if (loop_access == ACC_CS) begin
        loop_access <= ACC_IDLE;
        loop_request_s1 <= 1'b0;
        loop_reg_done <= 1'b1;
        loop_reg_read_data <= loop_write_s1 ? {W{1'b0}} : loop_cs_read_data;
        loop_cs_address <= loop_cs_address + 1'b1;
      end

      // DATA RAM
      if (loop_data_go) begin
        loop_access <= ACC_DATA_READ;
      end
      if (loop_access == ACC_DATA_READ) begin
        loop_access <= ACC_IDLE;
        loop_request_s1 <= 1'b0;
        loop_reg_done <= 1'b1;
        loop_reg_read_data <= loop_write_s1 ? {W{1'b0}} : loop_dram_read_data;
        loop_data_address <= loop_data_address + 1'b1;
      end

      // HALT
      // A halt in the cycle of a run write wins, so the cause is not lost.
      if (loop_halt_event) begin
        loop_run <= 1'b0;
        loop_halted <= 1'b1;
        loop_cause <= loop_halt_cause;
        loop_halt_address <= loop_halt_pc;
      end
    end
  end

endmodule
