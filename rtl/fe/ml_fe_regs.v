// Front-end unit page of one band: shadowed settings, status and histogram access.
module ml_fe_regs (
    clk,
    rst_n,
    fe_reg_request,
    ureg_write,
    ureg_address,
    ureg_write_data,
    fe_reg_done,
    fe_reg_error,
    fe_reg_read_data,
    cfg_apply,
    regs_blank_enable,
    regs_blank_threshold,
    regs_blank_hold,
    regs_notch_enable,
    regs_notch_rate,
    regs_notch_start,
    regs_hist_enable,
    regs_hist_length,
    regs_hist_restart,
    regs_hist_read_request,
    regs_hist_index,
    notch_theta,
    notch_depth,
    hist_windows,
    hist_read_done,
    hist_read_count
);

  `include "ml_sizes.vh"
  `include "ml_fe.vh"

  localparam integer SECTIONS = FE_NOTCH_SECTIONS;
  localparam integer DATA_BITS = 32;

  input wire clk;
  input wire rst_n;
  input wire fe_reg_request;
  input wire ureg_write;
  input wire [ML_AXIL_ADDR_BITS-1:0] ureg_address;
  input wire [DATA_BITS-1:0] ureg_write_data;
  output wire fe_reg_done;
  output wire fe_reg_error;
  output wire [DATA_BITS-1:0] fe_reg_read_data;
  input wire cfg_apply;
  output wire regs_blank_enable;
  output wire [FE_MAGNITUDE_BITS-1:0] regs_blank_threshold;
  output wire [FE_HOLD_BITS-1:0] regs_blank_hold;
  output wire [SECTIONS-1:0] regs_notch_enable;
  output wire [SECTIONS*FE_NOTCH_RATE_BITS-1:0] regs_notch_rate;
  output wire [SECTIONS*FE_NOTCH_START_BITS-1:0] regs_notch_start;  // shadow in the cfg_apply cycle
  output wire regs_hist_enable;
  output wire [FE_HIST_LENGTH_BITS-1:0] regs_hist_length;
  output wire regs_hist_restart;
  output wire regs_hist_read_request;
  output reg [FE_HIST_INDEX_BITS-1:0] regs_hist_index;
  input wire [SECTIONS*FE_NOTCH_THETA_BITS-1:0] notch_theta;
  input wire [SECTIONS*FE_NOTCH_DEPTH_BITS-1:0] notch_depth;
  input wire [FE_HIST_STATUS_BITS-1:0] hist_windows;
  input wire hist_read_done;
  input wire [FE_HIST_COUNT_BITS-1:0] hist_read_count;

  // DECODE
  wire [FE_PAGE_ADDR_BITS-1:0] offset;
  wire [15-FE_PAGE_ADDR_BITS:0] page_unused;
  wire hit_blank;
  wire hit_notch0;
  wire hit_notch1;
  wire hit_hist_ctrl;
  wire hit_hist_index;
  wire hit_hist_data;
  wire defined;
  wire write;
  wire read_hist;

  assign {page_unused, offset} = ureg_address;
  assign hit_blank = offset == FE_BLANK_CTRL_OFFSET;
  assign hit_notch0 = offset == FE_NOTCH0_CTRL_OFFSET;
  assign hit_notch1 = offset == FE_NOTCH1_CTRL_OFFSET;
  assign hit_hist_ctrl = offset == FE_HIST_CTRL_OFFSET;
  assign hit_hist_index = offset == FE_HIST_INDEX_OFFSET;
  assign hit_hist_data = offset == FE_HIST_DATA_OFFSET;
  assign defined = hit_blank || hit_notch0 || hit_notch1 || hit_hist_ctrl ||
      offset == FE_NOTCH0_FREQ_OFFSET || offset == FE_NOTCH0_DEPTH_OFFSET ||
      offset == FE_NOTCH1_FREQ_OFFSET || offset == FE_NOTCH1_DEPTH_OFFSET ||
      offset == FE_HIST_STATUS_OFFSET || hit_hist_index || hit_hist_data;
  assign write = fe_reg_request && ureg_write;
  assign read_hist = fe_reg_request && !ureg_write && hit_hist_data;

  // SHADOW AND ACTIVE SETTINGS
  // A write in the cfg_apply cycle reaches the shadow at the same edge as the
  // copy, so it waits for the next commit.
  wire [FE_BLANK_SETTING_BITS-1:0] blank_written;
  wire [FE_NOTCH_SETTING_BITS-1:0] notch_written;
  wire [ FE_HIST_SETTING_BITS-1:0] hist_written;
  reg  [FE_BLANK_SETTING_BITS-1:0] regs_blank_shadow;
  reg  [FE_BLANK_SETTING_BITS-1:0] regs_blank_active;
  reg  [FE_NOTCH_SETTING_BITS-1:0] regs_notch0_shadow;
  reg  [FE_NOTCH_SETTING_BITS-1:0] regs_notch0_active;
  reg  [FE_NOTCH_SETTING_BITS-1:0] regs_notch1_shadow;
  reg  [FE_NOTCH_SETTING_BITS-1:0] regs_notch1_active;
  reg  [ FE_HIST_SETTING_BITS-1:0] regs_hist_shadow;
  reg  [ FE_HIST_SETTING_BITS-1:0] regs_hist_active;
  wire [  FE_NOTCH_START_BITS-1:0] notch0_start_active;
  wire [  FE_NOTCH_START_BITS-1:0] notch1_start_active;

  assign blank_written = {
    ureg_write_data[FE_BLANK_HOLD_LSB+:FE_HOLD_BITS],
    ureg_write_data[FE_BLANK_THRESHOLD_LSB+:FE_MAGNITUDE_BITS],
    ureg_write_data[FE_CTRL_ENABLE_BIT]
  };
  assign notch_written = {
    ureg_write_data[FE_NOTCH_START_LSB+:FE_NOTCH_START_BITS],
    ureg_write_data[FE_NOTCH_RATE_LSB+:FE_NOTCH_RATE_BITS],
    ureg_write_data[FE_CTRL_ENABLE_BIT]
  };
  assign hist_written = {
    ureg_write_data[FE_HIST_LENGTH_LSB+:FE_HIST_LENGTH_BITS], ureg_write_data[FE_CTRL_ENABLE_BIT]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_blank_shadow  <= {FE_BLANK_SETTING_BITS{1'b0}};
      regs_notch0_shadow <= {FE_NOTCH_SETTING_BITS{1'b0}};
      regs_notch1_shadow <= {FE_NOTCH_SETTING_BITS{1'b0}};
      regs_hist_shadow   <= {FE_HIST_SETTING_BITS{1'b0}};
    end else if (write) begin
      if (hit_blank) regs_blank_shadow <= blank_written;
      if (hit_notch0) regs_notch0_shadow <= notch_written;
      if (hit_notch1) regs_notch1_shadow <= notch_written;
      if (hit_hist_ctrl) regs_hist_shadow <= hist_written;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_blank_active  <= {FE_BLANK_SETTING_BITS{1'b0}};
      regs_notch0_active <= {FE_NOTCH_SETTING_BITS{1'b0}};
      regs_notch1_active <= {FE_NOTCH_SETTING_BITS{1'b0}};
      regs_hist_active   <= {FE_HIST_SETTING_BITS{1'b0}};
    end else if (cfg_apply) begin
      regs_blank_active  <= regs_blank_shadow;
      regs_notch0_active <= regs_notch0_shadow;
      regs_notch1_active <= regs_notch1_shadow;
      regs_hist_active   <= regs_hist_shadow;
    end
  end

  assign {regs_blank_hold, regs_blank_threshold, regs_blank_enable} = regs_blank_active;
  assign {notch0_start_active, regs_notch_rate[FE_NOTCH_RATE_BITS-1:0], regs_notch_enable[0]} =
      regs_notch0_active;
  assign {notch1_start_active, regs_notch_rate[FE_NOTCH_RATE_BITS+:FE_NOTCH_RATE_BITS],
          regs_notch_enable[1]} = regs_notch1_active;
  assign {regs_hist_length, regs_hist_enable} = regs_hist_active;
  assign regs_hist_restart = cfg_apply && regs_hist_shadow != regs_hist_active;
  assign regs_hist_read_request = read_hist;

  // NOTCH START
  // The notch loads theta from its start only while the section is disabled,
  // and a commit raises the enable at the copy edge. The start therefore comes
  // from the shadow in the cfg_apply cycle, so that a section enabled by the
  // commit leaves that edge with the start committed with it.
  wire [FE_NOTCH_START_BITS-1:0] notch0_start_shadow;
  wire [FE_NOTCH_START_BITS-1:0] notch1_start_shadow;

  assign notch0_start_shadow = regs_notch0_shadow[FE_NOTCH_SETTING_BITS-1-:FE_NOTCH_START_BITS];
  assign notch1_start_shadow = regs_notch1_shadow[FE_NOTCH_SETTING_BITS-1-:FE_NOTCH_START_BITS];
  assign regs_notch_start[FE_NOTCH_START_BITS-1:0] =
      cfg_apply ? notch0_start_shadow : notch0_start_active;
  assign regs_notch_start[FE_NOTCH_START_BITS+:FE_NOTCH_START_BITS] =
      cfg_apply ? notch1_start_shadow : notch1_start_active;

  // HISTOGRAM INDEX
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_hist_index <= {FE_HIST_INDEX_BITS{1'b0}};
    end else if (write && hit_hist_index) begin
      regs_hist_index <= ureg_write_data[FE_HIST_INDEX_BITS-1:0];
    end else if (hist_read_done) begin
      regs_hist_index <= regs_hist_index + 1'b1;
    end
  end

  // READ DATA
  reg [DATA_BITS-1:0] read_value;

  always @(*) begin
    read_value = {DATA_BITS{1'b0}};
    case (offset)
      FE_BLANK_CTRL_OFFSET: begin
        read_value[FE_BLANK_HOLD_LSB+:FE_HOLD_BITS] = regs_blank_shadow[FE_BLANK_SETTING_BITS-1-:FE_HOLD_BITS];
        read_value[FE_BLANK_THRESHOLD_LSB+:FE_MAGNITUDE_BITS] = regs_blank_shadow[FE_MAGNITUDE_BITS:1];
        read_value[FE_CTRL_ENABLE_BIT] = regs_blank_shadow[0];
      end
      FE_NOTCH0_CTRL_OFFSET: begin
        read_value[FE_NOTCH_START_LSB+:FE_NOTCH_START_BITS] =
            regs_notch0_shadow[FE_NOTCH_SETTING_BITS-1-:FE_NOTCH_START_BITS];
        read_value[FE_NOTCH_RATE_LSB+:FE_NOTCH_RATE_BITS] = regs_notch0_shadow[FE_NOTCH_RATE_BITS:1];
        read_value[FE_CTRL_ENABLE_BIT] = regs_notch0_shadow[0];
      end
      FE_NOTCH1_CTRL_OFFSET: begin
        read_value[FE_NOTCH_START_LSB+:FE_NOTCH_START_BITS] =
            regs_notch1_shadow[FE_NOTCH_SETTING_BITS-1-:FE_NOTCH_START_BITS];
        read_value[FE_NOTCH_RATE_LSB+:FE_NOTCH_RATE_BITS] = regs_notch1_shadow[FE_NOTCH_RATE_BITS:1];
        read_value[FE_CTRL_ENABLE_BIT] = regs_notch1_shadow[0];
      end
      FE_HIST_CTRL_OFFSET: begin
        read_value[FE_HIST_LENGTH_LSB+:FE_HIST_LENGTH_BITS] =
            regs_hist_shadow[FE_HIST_LENGTH_BITS:1];
        read_value[FE_CTRL_ENABLE_BIT] = regs_hist_shadow[0];
      end
      FE_NOTCH0_FREQ_OFFSET:
      read_value[FE_NOTCH_THETA_BITS-1:0] = notch_theta[FE_NOTCH_THETA_BITS-1:0];
      FE_NOTCH0_DEPTH_OFFSET:
      read_value[FE_NOTCH_DEPTH_BITS-1:0] = notch_depth[FE_NOTCH_DEPTH_BITS-1:0];
      FE_NOTCH1_FREQ_OFFSET:
      read_value[FE_NOTCH_THETA_BITS-1:0] = notch_theta[FE_NOTCH_THETA_BITS+:FE_NOTCH_THETA_BITS];
      FE_NOTCH1_DEPTH_OFFSET:
      read_value[FE_NOTCH_DEPTH_BITS-1:0] = notch_depth[FE_NOTCH_DEPTH_BITS+:FE_NOTCH_DEPTH_BITS];
      FE_HIST_STATUS_OFFSET: read_value[FE_HIST_STATUS_BITS-1:0] = hist_windows;
      FE_HIST_INDEX_OFFSET: read_value[FE_HIST_INDEX_BITS-1:0] = regs_hist_index;
      default: read_value = {DATA_BITS{1'b0}};
    endcase
  end

  // RESPONSE
  // Every access but a HIST_DATA read is answered in the next cycle
  reg regs_done;
  reg regs_error;
  reg [DATA_BITS-1:0] regs_read_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_done <= 1'b0;
      regs_error <= 1'b0;
      regs_read_data <= {DATA_BITS{1'b0}};
    end else begin
      regs_done <= fe_reg_request && !read_hist;
      regs_error <= fe_reg_request && !defined;
      regs_read_data <= fe_reg_request && !ureg_write && defined ? read_value : {DATA_BITS{1'b0}};
    end
  end

  assign fe_reg_done = regs_done || hist_read_done;
  assign fe_reg_error = regs_done && regs_error;
  assign fe_reg_read_data = hist_read_done ?
      {{(DATA_BITS - FE_HIST_COUNT_BITS) {1'b0}}, hist_read_count} : regs_read_data;

endmodule
