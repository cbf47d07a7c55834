// Global registers, front-end and profile shadows, and the commit sequence.
module ml_host_regs (
    clk,
    rst_n,
    host_access_valid_s2,
    host_access_write_s2,
    host_select_global_s2,
    host_select_fe_s2,
    host_select_profile_s2,
    host_access_address_s2,
    host_access_data_s2,
    regs_read_data_s3,
    regs_error_s3,
    fe_block,
    fe_block_boundary,
    fe_running,
    fe_start_index,
    fe_gap_count,
    fe_slip_count,
    fe_restart_count,
    sched_pass_start,
    sched_cmd_status,
    sched_reject_count,
    sched_overrun_count,
    sched_stale_count,
    intake_drop,
    unit_stale_event,
    regs_cmd_arguments,
    regs_commit_event,
    regs_dump_drop_event,
    cfg_apply,
    cfg_dc_enable,
    cfg_dc_shift,
    cfg_gain,
    profile_bus
);

  `include "ml_sizes.vh"
  `include "ml_regs.vh"
  `include "ml_profile.vh"
  `include "ml_cmd.vh"
  `include "ml_fe.vh"

  input wire clk;
  input wire rst_n;

  input wire host_access_valid_s2;
  input wire host_access_write_s2;
  input wire host_select_global_s2;
  input wire host_select_fe_s2;
  input wire host_select_profile_s2;
  input wire [ML_AXIL_ADDR_BITS-1:0] host_access_address_s2;
  input wire [ML_AXIL_DATA_BITS-1:0] host_access_data_s2;

  output reg [ML_AXIL_DATA_BITS-1:0] regs_read_data_s3;
  output reg regs_error_s3;

  input wire [ML_INDEX_BITS-1:0] fe_block;
  input wire fe_block_boundary;
  input wire fe_running;
  input wire [ML_INDEX_BITS-1:0] fe_start_index;
  input wire [ML_INDEX_BITS-1:0] fe_gap_count;
  input wire [ML_INDEX_BITS-1:0] fe_slip_count;
  input wire [ML_INDEX_BITS-1:0] fe_restart_count;

  input wire sched_pass_start;
  input wire [ML_BANDS*ML_AXIL_DATA_BITS-1:0] sched_cmd_status;
  input wire [ML_BANDS*ML_AXIL_DATA_BITS-1:0] sched_reject_count;
  input wire [ML_BANDS*ML_AXIL_DATA_BITS-1:0] sched_overrun_count;
  input wire [ML_BANDS*ML_AXIL_DATA_BITS-1:0] sched_stale_count;

  input wire [ML_BANDS-1:0] intake_drop;
  input wire [STALE_SOURCES-1:0] unit_stale_event;

  output wire [CMD_ARGUMENT_BITS-1:0] regs_cmd_arguments;
  output reg regs_commit_event;
  output reg regs_dump_drop_event;
  output wire cfg_apply;
  output reg [ML_BANDS-1:0] cfg_dc_enable;
  output reg [ML_BANDS*FE_DC_SHIFT_BITS-1:0] cfg_dc_shift;
  output reg [ML_BANDS*FE_GAIN_BITS-1:0] cfg_gain;
  output reg [ML_PROFILES*PBUS_BITS-1:0] profile_bus;

  localparam integer PROFILE_BUS_BITS = ML_PROFILES * PBUS_BITS;
  localparam integer FE_SHIFT_BITS = 4;

  // Word indices of the global page.
  localparam [5:0] GLOBAL_ID = REG_ID[7:2];
  localparam [5:0] GLOBAL_VERSION = REG_VERSION[7:2];
  localparam [5:0] GLOBAL_CTRL = REG_CTRL[7:2];
  localparam [5:0] GLOBAL_STATUS = REG_STATUS[7:2];
  localparam [5:0] GLOBAL_BLOCK = REG_BLOCK[7:2];
  localparam [5:0] GLOBAL_IRQ_STATUS = REG_IRQ_STATUS[7:2];
  localparam [5:0] GLOBAL_IRQ_ENABLE = REG_IRQ_ENABLE[7:2];
  localparam [5:0] GLOBAL_FE_START = REG_FE_START[7:2];
  localparam [5:0] GLOBAL_FE_GAPS = REG_FE_GAPS[7:2];
  localparam [5:0] GLOBAL_FE_SLIPS = REG_FE_SLIPS[7:2];
  localparam [5:0] GLOBAL_FE_RESTARTS = REG_FE_RESTARTS[7:2];
  localparam [5:0] GLOBAL_OVERRUNS = REG_OVERRUNS[7:2];
  localparam [5:0] GLOBAL_CMD_STATUS = REG_CMD_STATUS[7:2];
  localparam [5:0] GLOBAL_CMD_REJECTS = REG_CMD_REJECTS[7:2];
  localparam [5:0] GLOBAL_CMD_ARG0 = REG_CMD_ARG0[7:2];
  localparam [5:0] GLOBAL_CMD_ARG1 = REG_CMD_ARG1[7:2];
  localparam [5:0] GLOBAL_CMD_ARG2 = REG_CMD_ARG2[7:2];
  localparam [5:0] GLOBAL_DUMP_DROPS = REG_DUMP_DROPS[7:2];
  localparam [5:0] GLOBAL_STALE_DROPS = REG_STALE_DROPS[7:2];

  // STATE
  reg  [                31:0] regs_arg0;
  reg  [                31:0] regs_arg1;
  reg  [                31:0] regs_arg2;
  reg  [                31:0] regs_dump_drops;
  reg  [                32:0] regs_stale_partial_s1;
  reg  [                32:0] regs_stale_other_s1;
  reg  [                31:0] regs_unit_stale;
  reg  [                31:0] regs_stale_drops;
  reg                         regs_commit_pending;
  reg                         regs_commit_fe_done;

  reg  [                 2:0] regs_fe_dc_enable;
  reg  [                11:0] regs_fe_dc_shift;
  reg  [                23:0] regs_fe_gain;
  reg  [PROFILE_BUS_BITS-1:0] regs_profile;

  // DECODE
  wire                        unused_address_bits;
  wire [                 5:0] global_index;
  wire [                 1:0] fe_band;
  wire [                 1:0] fe_register;
  wire [                 1:0] profile_index;
  wire [                 3:0] profile_register;
  wire [                 1:0] global_band;

  wire                        global_hit;
  wire                        fe_hit;
  wire                        profile_hit;
  wire                        write_hit;
  reg                         global_defined;
  wire                        fe_defined;
  wire                        profile_defined;

  assign unused_address_bits = ^{host_access_address_s2[15:8], host_access_address_s2[1:0]};
  assign global_index = host_access_address_s2[7:2];
  assign global_band = host_access_address_s2[3:2];
  assign fe_band = host_access_address_s2[5:4];
  assign fe_register = host_access_address_s2[3:2];
  assign profile_index = host_access_address_s2[7:6];
  assign profile_register = host_access_address_s2[5:2];

  assign global_hit = host_access_valid_s2 && host_select_global_s2;
  assign fe_hit = host_access_valid_s2 && host_select_fe_s2;
  assign profile_hit = host_access_valid_s2 && host_select_profile_s2;
  assign write_hit = host_access_write_s2;

  assign fe_defined = host_access_address_s2[7:6] == 2'd0 && fe_band < ML_BANDS[1:0] &&
      fe_register <= REG_FE_GAIN_OFFSET[3:2];
  assign profile_defined = profile_register < PROF_USED_REGS[3:0];

  always @(*) begin
    case (global_index)
      GLOBAL_ID, GLOBAL_VERSION, GLOBAL_CTRL, GLOBAL_STATUS, GLOBAL_BLOCK, GLOBAL_IRQ_STATUS,
          GLOBAL_IRQ_ENABLE, GLOBAL_FE_START, GLOBAL_FE_GAPS, GLOBAL_FE_SLIPS, GLOBAL_FE_RESTARTS,
          GLOBAL_CMD_ARG0, GLOBAL_CMD_ARG1, GLOBAL_CMD_ARG2, GLOBAL_DUMP_DROPS,
          GLOBAL_STALE_DROPS: begin
        global_defined = 1'b1;
      end
      GLOBAL_OVERRUNS, GLOBAL_OVERRUNS + 6'd1, GLOBAL_OVERRUNS + 6'd2, GLOBAL_CMD_STATUS,
          GLOBAL_CMD_STATUS + 6'd1, GLOBAL_CMD_STATUS + 6'd2, GLOBAL_CMD_REJECTS,
          GLOBAL_CMD_REJECTS + 6'd1, GLOBAL_CMD_REJECTS + 6'd2: begin
        global_defined = 1'b1;
      end
      default: global_defined = 1'b0;
    endcase
  end

  // GLOBAL READ MUX
  reg [31:0] global_read_data;

  always @(*) begin
    case (global_index)
      GLOBAL_ID: global_read_data = ML_ID_VALUE;
      GLOBAL_VERSION: global_read_data = ML_VERSION_VALUE;
      GLOBAL_CTRL: global_read_data = {31'd0, regs_commit_pending};
      GLOBAL_STATUS: global_read_data = {30'd0, fe_running, regs_commit_pending};
      GLOBAL_BLOCK: global_read_data = fe_block;
      GLOBAL_FE_START: global_read_data = fe_start_index;
      GLOBAL_FE_GAPS: global_read_data = fe_gap_count;
      GLOBAL_FE_SLIPS: global_read_data = fe_slip_count;
      GLOBAL_FE_RESTARTS: global_read_data = fe_restart_count;
      GLOBAL_OVERRUNS, GLOBAL_OVERRUNS + 6'd1, GLOBAL_OVERRUNS + 6'd2: begin
        global_read_data = sched_overrun_count[global_band*32+:32];
      end
      GLOBAL_CMD_STATUS, GLOBAL_CMD_STATUS + 6'd1, GLOBAL_CMD_STATUS + 6'd2: begin
        global_read_data = sched_cmd_status[global_band*32+:32];
      end
      GLOBAL_CMD_REJECTS, GLOBAL_CMD_REJECTS + 6'd1, GLOBAL_CMD_REJECTS + 6'd2: begin
        global_read_data = sched_reject_count[global_band*32+:32];
      end
      GLOBAL_CMD_ARG0: global_read_data = regs_arg0;
      GLOBAL_CMD_ARG1: global_read_data = regs_arg1;
      GLOBAL_CMD_ARG2: global_read_data = regs_arg2;
      GLOBAL_DUMP_DROPS: global_read_data = regs_dump_drops;
      GLOBAL_STALE_DROPS: global_read_data = regs_stale_drops;
      default: global_read_data = 32'd0;
    endcase
  end

  // FRONT-END READ MUX
  reg [31:0] fe_read_data;

  always @(*) begin
    fe_read_data = 32'd0;
    if (fe_register == REG_FE_CTRL_OFFSET[3:2]) begin
      fe_read_data[FE_DC_ENABLE_BIT] = regs_fe_dc_enable[fe_band];
      fe_read_data[FE_DC_SHIFT_LSB+:FE_SHIFT_BITS] =
          regs_fe_dc_shift[fe_band*FE_SHIFT_BITS+:FE_SHIFT_BITS];
    end else begin
      fe_read_data[FE_GAIN_BITS-1:0] = regs_fe_gain[fe_band*FE_GAIN_BITS+:FE_GAIN_BITS];
    end
  end

  // PROFILE READ MUX
  reg [         31:0] profile_read_data;
  reg [PBUS_BITS-1:0] profile_selected;

  always @(*) begin
    profile_selected  = regs_profile[profile_index*PBUS_BITS+:PBUS_BITS];
    profile_read_data = 32'd0;
    case (profile_register)
      PROF_TAPS0[3:0]: profile_read_data[26:0] = profile_selected[PBUS_TAPS0_LSB+:27];
      PROF_TAPS1[3:0]: profile_read_data[26:0] = profile_selected[PBUS_TAPS1_LSB+:27];
      PROF_TAPS2[3:0]: profile_read_data[26:0] = profile_selected[PBUS_TAPS2_LSB+:27];
      PROF_SHORT0[3:0]: profile_read_data[19:0] = profile_selected[PBUS_SHORT0_LSB+:20];
      PROF_SHORT1[3:0]: profile_read_data[13:0] = profile_selected[PBUS_SHORT1_LSB+:14];
      PROF_SHORT2[3:0]: profile_read_data[12:0] = profile_selected[PBUS_SHORT2_LSB+:13];
      PROF_CLOCK[3:0]: begin
        profile_read_data[5:0]  = profile_selected[PBUS_CLOCK_LSB+:6];
        profile_read_data[10:8] = profile_selected[PBUS_CLOCK_LSB+6+:3];
      end
      PROF_ARM[3:0]: begin
        profile_read_data[4:0]  = profile_selected[PBUS_ARM_LSB+:5];
        profile_read_data[12:8] = profile_selected[PBUS_ARM_LSB+5+:5];
      end
      PROF_PERIOD[3:0]: begin
        profile_read_data[13:0]  = profile_selected[PBUS_MS_CHIPS_LSB+:14];
        profile_read_data[20:16] = profile_selected[PBUS_PERIOD_MS_LSB+:5];
      end
      PROF_SEC0[3:0]: begin
        profile_read_data[19:0]  = profile_selected[PBUS_SEC0_LSB+:20];
        profile_read_data[28:24] = profile_selected[PBUS_SEC0_LENGTH_LSB+:5];
      end
      PROF_SEC1[3:0]: begin
        profile_read_data[19:0]  = profile_selected[PBUS_SEC1_LSB+:20];
        profile_read_data[28:24] = profile_selected[PBUS_SEC1_LENGTH_LSB+:5];
      end
      PROF_WEIL[3:0]: begin
        profile_read_data[7:0]   = profile_selected[PBUS_WEIL_ARMS_LSB+:8];
        profile_read_data[14:8]  = profile_selected[PBUS_PAD_LSB+:WEIL_PAD_CHIPS];
        profile_read_data[29:16] = profile_selected[PBUS_WEIL_LENGTH_LSB+:WEIL_LENGTH_BITS];
      end
      PROF_TMBOC[3:0]: profile_read_data = profile_selected[PBUS_TMBOC_LSB+:32];
      PROF_OVERLAY[3:0]: begin
        profile_read_data[0] = profile_selected[PBUS_TMBOC_LSB+TMBOC_SLOTS-1];
        profile_read_data[26:16] = profile_selected[PBUS_OVERLAY_LENGTH_LSB+:OVERLAY_COUNT_BITS];
      end
      default: profile_read_data = 32'd0;
    endcase
  end

  // RESPONSE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_read_data_s3 <= 32'd0;
      regs_error_s3 <= 1'b0;
    end else begin
      regs_read_data_s3 <= 32'd0;
      regs_error_s3 <= 1'b0;
      if (global_hit) begin
        regs_error_s3 <= !global_defined;
        if (!write_hit) begin
          regs_read_data_s3 <= global_read_data;
        end
      end
      if (fe_hit) begin
        regs_error_s3 <= !fe_defined;
        if (!write_hit && fe_defined) begin
          regs_read_data_s3 <= fe_read_data;
        end
      end
      if (profile_hit) begin
        regs_error_s3 <= !profile_defined;
        if (!write_hit && profile_defined) begin
          regs_read_data_s3 <= profile_read_data;
        end
      end
    end
  end

  // COMMAND ARGUMENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_arg0 <= 32'd0;
      regs_arg1 <= 32'd0;
      regs_arg2 <= 32'd0;
    end else if (global_hit && write_hit) begin
      if (global_index == GLOBAL_CMD_ARG0) regs_arg0 <= host_access_data_s2;
      if (global_index == GLOBAL_CMD_ARG1) regs_arg1 <= host_access_data_s2;
      if (global_index == GLOBAL_CMD_ARG2) regs_arg2 <= host_access_data_s2;
    end
  end

  assign regs_cmd_arguments = {regs_arg2, regs_arg1, regs_arg0};

  // FRONT-END SHADOW
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_fe_dc_enable <= {ML_BANDS{1'b1}};
      regs_fe_dc_shift <= {ML_BANDS{FE_DC_SHIFT_RESET[FE_SHIFT_BITS-1:0]}};
      regs_fe_gain <= {ML_BANDS{FE_GAIN_RESET[FE_GAIN_BITS-1:0]}};
    end else if (fe_hit && write_hit && fe_defined) begin
      if (fe_register == REG_FE_CTRL_OFFSET[3:2]) begin
        regs_fe_dc_enable[fe_band] <= host_access_data_s2[FE_DC_ENABLE_BIT];
        regs_fe_dc_shift[fe_band*FE_SHIFT_BITS+:FE_SHIFT_BITS] <=
            host_access_data_s2[FE_DC_SHIFT_LSB+:FE_SHIFT_BITS];
      end else begin
        regs_fe_gain[fe_band*FE_GAIN_BITS+:FE_GAIN_BITS] <= host_access_data_s2[FE_GAIN_BITS-1:0];
      end
    end
  end

  // PROFILE SHADOW
  // Only the defined fields are stored, packed as on the profile bus.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_profile <= {PROFILE_BUS_BITS{1'b0}};
    end else if (profile_hit && write_hit) begin
      case (profile_register)
        PROF_TAPS0[3:0]: begin
          regs_profile[profile_index*PBUS_BITS+PBUS_TAPS0_LSB+:27] <= host_access_data_s2[26:0];
        end
        PROF_TAPS1[3:0]: begin
          regs_profile[profile_index*PBUS_BITS+PBUS_TAPS1_LSB+:27] <= host_access_data_s2[26:0];
        end
        PROF_TAPS2[3:0]: begin
          regs_profile[profile_index*PBUS_BITS+PBUS_TAPS2_LSB+:27] <= host_access_data_s2[26:0];
        end
        PROF_SHORT0[3:0]: begin
          regs_profile[profile_index*PBUS_BITS+PBUS_SHORT0_LSB+:20] <= host_access_data_s2[19:0];
        end
        PROF_SHORT1[3:0]: begin
          regs_profile[profile_index*PBUS_BITS+PBUS_SHORT1_LSB+:14] <= host_access_data_s2[13:0];
        end
        PROF_SHORT2[3:0]: begin
          regs_profile[profile_index*PBUS_BITS+PBUS_SHORT2_LSB+:13] <= host_access_data_s2[12:0];
        end
        PROF_CLOCK[3:0]: begin
          regs_profile[profile_index*PBUS_BITS+PBUS_CLOCK_LSB+:9] <= {
            host_access_data_s2[10:8], host_access_data_s2[5:0]
          };
        end
        PROF_ARM[3:0]: begin
          regs_profile[profile_index*PBUS_BITS+PBUS_ARM_LSB+:10] <= {
            host_access_data_s2[12:8], host_access_data_s2[4:0]
          };
        end
        PROF_PERIOD[3:0]: begin
          regs_profile[profile_index*PBUS_BITS+PBUS_MS_CHIPS_LSB+:19] <= {
            host_access_data_s2[20:16], host_access_data_s2[13:0]
          };
        end
        PROF_SEC0[3:0]: begin
          regs_profile[profile_index*PBUS_BITS+PBUS_SEC0_LSB+:25] <= {
            host_access_data_s2[28:24], host_access_data_s2[19:0]
          };
        end
        PROF_SEC1[3:0]: begin
          regs_profile[profile_index*PBUS_BITS+PBUS_SEC1_LSB+:25] <= {
            host_access_data_s2[28:24], host_access_data_s2[19:0]
          };
        end
        // Arms, modulations, overlay select, pad and length lie packed on the bus.
        PROF_WEIL[3:0]: begin
          regs_profile[profile_index*PBUS_BITS+PBUS_WEIL_ARMS_LSB+:29] <= {
            host_access_data_s2[29:16], host_access_data_s2[14:0]
          };
        end
        PROF_TMBOC[3:0]: begin
          regs_profile[profile_index*PBUS_BITS+PBUS_TMBOC_LSB+:32] <= host_access_data_s2;
        end
        // Mask bit 32 sits just below the overlay length on the bus.
        PROF_OVERLAY[3:0]: begin
          regs_profile[profile_index*PBUS_BITS+PBUS_TMBOC_LSB+32+:12] <= {
            host_access_data_s2[26:16], host_access_data_s2[0]
          };
        end
        default: ;
      endcase
    end
  end

  // COMMIT
  // The front end takes its settings at the block boundary and the profiles
  // follow at the next pass start, which may fall in the boundary cycle.
  wire commit_request;
  wire commit_fe_copy;
  wire commit_profile_copy;

  assign commit_request = global_hit && write_hit && global_index == GLOBAL_CTRL &&
      host_access_data_s2[CTRL_COMMIT_BIT];
  assign commit_fe_copy = regs_commit_pending && !regs_commit_fe_done && fe_block_boundary;
  assign commit_profile_copy = regs_commit_pending && (regs_commit_fe_done || commit_fe_copy) &&
      sched_pass_start;
  assign cfg_apply = commit_fe_copy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_commit_pending <= 1'b0;
      regs_commit_fe_done <= 1'b0;
      regs_commit_event   <= 1'b0;
    end else begin
      regs_commit_event <= commit_profile_copy;
      if (commit_profile_copy) begin
        regs_commit_pending <= 1'b0;
        regs_commit_fe_done <= 1'b0;
      end else begin
        if (commit_request) regs_commit_pending <= 1'b1;
        if (commit_fe_copy) regs_commit_fe_done <= 1'b1;
      end
    end
  end

  // ACTIVE SETTINGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_dc_enable <= {ML_BANDS{1'b1}};
      cfg_dc_shift <= {ML_BANDS{FE_DC_SHIFT_RESET[FE_SHIFT_BITS-1:0]}};
      cfg_gain <= {ML_BANDS{FE_GAIN_RESET[FE_GAIN_BITS-1:0]}};
    end else if (commit_fe_copy) begin
      cfg_dc_enable <= regs_fe_dc_enable;
      cfg_dc_shift <= regs_fe_dc_shift;
      cfg_gain <= regs_fe_gain;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      profile_bus <= {PROFILE_BUS_BITS{1'b0}};
    end else if (commit_profile_copy) begin
      profile_bus <= regs_profile;
    end
  end

  // DUMP DROP COUNTER
  wire [ 1:0] dump_drop_increment;
  wire [32:0] dump_drops_sum;

  assign dump_drop_increment = {1'b0, intake_drop[0]} + {1'b0, intake_drop[1]} +
      {1'b0, intake_drop[2]};
  assign dump_drops_sum = {1'b0, regs_dump_drops} + {31'd0, dump_drop_increment};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_dump_drops <= 32'd0;
      regs_dump_drop_event <= 1'b0;
    end else begin
      regs_dump_drops <= dump_drops_sum[32] ? 32'hFFFF_FFFF : dump_drops_sum[31:0];
      regs_dump_drop_event <= |intake_drop;
    end
  end

  // STALE DROP SUM
  // The loop processor's and the symbol path's drops are counted here, and
  // the sum with the three bands' counts takes two stages and saturates.
  wire [ 1:0] unit_stale_increment;
  wire [32:0] unit_stale_next;
  wire [33:0] stale_sum;

  assign unit_stale_increment = {1'b0, unit_stale_event[0]} + {1'b0, unit_stale_event[1]};
  assign unit_stale_next = {1'b0, regs_unit_stale} + {31'd0, unit_stale_increment};
  assign stale_sum = {1'b0, regs_stale_partial_s1} + {1'b0, regs_stale_other_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_unit_stale <= 32'd0;
      regs_stale_partial_s1 <= 33'd0;
      regs_stale_other_s1 <= 33'd0;
      regs_stale_drops <= 32'd0;
    end else begin
      regs_unit_stale <= unit_stale_next[32] ? 32'hFFFF_FFFF : unit_stale_next[31:0];
      regs_stale_partial_s1 <= {1'b0, sched_stale_count[0+:32]} + {1'b0, sched_stale_count[32+:32]};
      regs_stale_other_s1 <= {1'b0, sched_stale_count[64+:32]} + {1'b0, regs_unit_stale};
      regs_stale_drops <= (stale_sum[33:32] != 2'b00) ? 32'hFFFF_FFFF : stale_sum[31:0];
    end
  end

endmodule
