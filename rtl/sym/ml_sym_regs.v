// Symbol page registers and counters.
module ml_sym_regs (
    clk,
    rst_n,
    sym_reg_request,
    ureg_write,
    ureg_address,
    ureg_write_data,
    sym_reg_done,
    sym_reg_error,
    sym_reg_read_data,
    set_g1,
    set_g2,
    set_threshold,
    set_secondary,
    set_power_dumps,
    set_message_steps,
    set_coded_shift,
    set_message_limit,
    reg_select,
    reg_select_generation,
    reg_generation_busy,
    reg_generation_read,
    job_count,
    job_config_read,
    job_config_channel,
    job_config_data,
    job_status_write,
    job_status_channel,
    job_status_data
);

  `include "ml_sizes.vh"
  `include "ml_sym.vh"

  input wire clk;
  input wire rst_n;
  input wire sym_reg_request;
  input wire ureg_write;
  input wire [ML_AXIL_ADDR_BITS-1:0] ureg_address;
  input wire [ML_AXIL_DATA_BITS-1:0] ureg_write_data;
  output reg sym_reg_done;
  output reg sym_reg_error;
  output reg [ML_AXIL_DATA_BITS-1:0] sym_reg_read_data;
  output reg [SYM_POLY_BITS-1:0] set_g1;
  output reg [SYM_POLY_BITS-1:0] set_g2;
  output reg [SYNC_THRESHOLD_BITS-1:0] set_threshold;
  output reg [SYM_SECONDARY_CHIPS-1:0] set_secondary;
  output reg [DETECT_WINDOW_BITS-1:0] set_power_dumps;
  output reg [DETECT_WINDOW_BITS-1:0] set_message_steps;
  output reg [DETECT_SHIFT_BITS-1:0] set_coded_shift;
  output reg [SYM_STAT_BITS-1:0] set_message_limit;
  output reg [SELECT_BITS-1:0] reg_select;
  input wire [ML_GENERATION_BITS-1:0] reg_select_generation;
  input wire reg_generation_busy;
  output wire reg_generation_read;
  input wire [SYM_COUNTERS-1:0] job_count;
  input wire job_config_read;
  input wire [SYM_CHANNEL_INDEX_BITS-1:0] job_config_channel;
  output wire [CONFIG_BITS-1:0] job_config_data;
  input wire job_status_write;
  input wire [SYM_CHANNEL_INDEX_BITS-1:0] job_status_channel;
  input wire [STATUS_BITS+ML_GENERATION_BITS-1:0] job_status_data;

  reg [SYM_POLY_BITS-1:0] reg_g1;
  reg [SYM_POLY_BITS-1:0] reg_g2;
  reg [SYNC_THRESHOLD_BITS-1:0] reg_sync_threshold;
  reg [SYM_SECONDARY_CHIPS-1:0] reg_secondary;
  reg [DETECT_WINDOW_BITS-1:0] reg_power_dumps;
  reg [DETECT_WINDOW_BITS-1:0] reg_message_steps;
  reg [DETECT_SHIFT_BITS-1:0] reg_coded_shift;
  reg [DETECT_LEVEL_BITS-1:0] reg_message_level;

  localparam integer ARRAY_WIDTH = 46;
  localparam integer ARRAY_DEPTH = 32;
  localparam integer STATUS_WORD_BITS = STATUS_BITS + ML_GENERATION_BITS;
  localparam [ML_CHANNEL_BITS-1:0] CHANNEL_LIMIT = ML_CHANNELS[ML_CHANNEL_BITS-1:0];
  localparam [ML_BAND_BITS-1:0] BAND_L1 = ML_BAND_L1[ML_BAND_BITS-1:0];
  localparam [ML_BAND_BITS-1:0] BAND_L2 = ML_BAND_L2[ML_BAND_BITS-1:0];
  localparam [ML_BAND_BITS-1:0] BAND_L5 = ML_BAND_L5[ML_BAND_BITS-1:0];

  localparam integer STATE_BITS = 2;
  localparam [STATE_BITS-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_BITS-1:0] STATE_DECODE = 2'd1;
  localparam [STATE_BITS-1:0] STATE_READ = 2'd2;

  // CLEAR AFTER RESET
  reg [ML_CHANNEL_BITS:0] reg_clear_count;
  wire reg_clearing = !reg_clear_count[ML_CHANNEL_BITS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_clear_count <= {(ML_CHANNEL_BITS + 1) {1'b0}};
    end else if (reg_clearing) begin
      reg_clear_count <= reg_clear_count + 1'b1;
    end
  end

  // REQUEST
  reg [STATE_BITS-1:0] reg_state;
  reg reg_write_q;
  reg [ML_AXIL_ADDR_BITS-1:0] reg_address_q;
  reg [ML_AXIL_DATA_BITS-1:0] reg_data_q;

  wire select_valid = reg_select[6:5] != 2'd3 && reg_select[4:0] < CHANNEL_LIMIT;
  wire [ML_BAND_BITS-1:0] select_band = reg_select[6:5];
  wire [SYM_MODE_BITS-1:0] write_mode = reg_data_q[CONFIG_MODE_LSB+:SYM_MODE_BITS];
  wire write_short = reg_data_q[CONFIG_SHORT_BIT];
  reg config_legal;

  always @(*) begin
    case (write_mode)
      SYM_MODE_OFF: config_legal = 1'b1;
      SYM_MODE_CA: config_legal = select_band == BAND_L1 || select_band == BAND_L2;
      SYM_MODE_CM: config_legal = select_band == BAND_L2 && !write_short;
      SYM_MODE_L5: config_legal = select_band == BAND_L5;
      SYM_MODE_DETECT: config_legal = select_band == BAND_L2 && !write_short;
      SYM_MODE_L1C: config_legal = select_band == BAND_L1 && !write_short;
      default: config_legal = 1'b0;
    endcase
    if (|reg_data_q[31:CONFIG_BITS]) begin
      config_legal = 1'b0;
    end
  end

  wire is_poly = reg_address_q == REG_SYM_POLY;
  wire is_sync = reg_address_q == REG_SYM_SYNC;
  wire is_detect = reg_address_q == REG_SYM_DETECT;
  wire is_select = reg_address_q == REG_SYM_SELECT;
  wire is_config = reg_address_q == REG_SYM_CONFIG;
  wire is_status = reg_address_q == REG_SYM_STATUS;
  wire is_counter = reg_address_q[15:5] == REG_SYM_COUNTER_BASE[15:5];
  wire [SYM_COUNTER_INDEX_BITS-1:0] counter_index = reg_address_q[4:2];

  // The job's configuration read has the port, so a host read waits a cycle.
  wire array_wait = reg_clearing || job_config_read;
  wire config_write = reg_state == STATE_DECODE && reg_write_q && is_config && select_valid &&
      config_legal && !array_wait;
  // A status read also needs the generation port, which a soft value can take.
  wire array_read = reg_state == STATE_DECODE && !reg_write_q && (is_config || is_status) &&
      select_valid && !array_wait && !(is_status && reg_generation_busy);
  assign reg_generation_read = array_read && is_status;

  // CONFIGURATION AND STATUS ARRAYS
  wire [ARRAY_WIDTH-1:0] config_read_data[0:ML_BANDS-1];
  wire [ARRAY_WIDTH-1:0] status_read_data[0:ML_BANDS-1];
  wire [SYM_CHANNEL_INDEX_BITS-1:0] config_read_channel = job_config_read ? job_config_channel : reg_select;
  reg [ML_BAND_BITS-1:0] config_read_band_s1;
  reg [ML_BAND_BITS-1:0] status_read_band_s1;

  genvar band;
  generate
    for (band = 0; band < ML_BANDS; band = band + 1) begin : g_arrays
      wire config_write_here = reg_clearing || (config_write && select_band == band);
      wire status_write_here = reg_clearing ||
          (job_status_write && job_status_channel[6:5] == band);

      ml_ram_1r1w #(
          .WIDTH(ARRAY_WIDTH),
          .DEPTH(ARRAY_DEPTH)
      ) u_config (
          .clk(clk),
          .ram_write_enable(config_write_here),
          .ram_write_address(reg_clearing ? reg_clear_count[ML_CHANNEL_BITS-1:0] : reg_select[4:0]),
          .ram_write_data(reg_clearing ? {ARRAY_WIDTH{1'b0}} :
              {{(ARRAY_WIDTH - CONFIG_BITS) {1'b0}}, reg_data_q[CONFIG_BITS-1:0]}),
          .ram_read_enable(job_config_read || array_read),
          .ram_read_address(config_read_channel[4:0]),
          .ram_read_data(config_read_data[band])
      );

      ml_ram_1r1w #(
          .WIDTH(ARRAY_WIDTH),
          .DEPTH(ARRAY_DEPTH)
      ) u_status (
          .clk(clk),
          .ram_write_enable(status_write_here),
          .ram_write_address(reg_clearing ? reg_clear_count[ML_CHANNEL_BITS-1:0] :
              job_status_channel[4:0]),
          .ram_write_data(reg_clearing ? {ARRAY_WIDTH{1'b0}} :
              {{(ARRAY_WIDTH - STATUS_WORD_BITS) {1'b0}}, job_status_data}),
          .ram_read_enable(array_read),
          .ram_read_address(reg_select[4:0]),
          .ram_read_data(status_read_data[band])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_read_band_s1 <= 2'd0;
      status_read_band_s1 <= 2'd0;
    end else begin
      config_read_band_s1 <= config_read_channel[6:5];
      status_read_band_s1 <= select_band;
    end
  end

  assign job_config_data = config_read_data[config_read_band_s1][CONFIG_BITS-1:0];
  wire [ARRAY_WIDTH-1:0] status_word = status_read_data[status_read_band_s1];
  wire [ARRAY_WIDTH-1:0] config_word = config_read_data[config_read_band_s1];
  wire array_unused = |{ureg_address[1:0], status_word[ARRAY_WIDTH-1:STATUS_WORD_BITS],
      config_word[ARRAY_WIDTH-1:CONFIG_BITS]};

  // COUNTERS
  reg [SYM_COUNTER_BITS-1:0] reg_counter[0:SYM_COUNTERS-1];
  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < SYM_COUNTERS; index = index + 1) begin
        reg_counter[index] <= {SYM_COUNTER_BITS{1'b0}};
      end
    end else begin
      for (index = 0; index < SYM_COUNTERS; index = index + 1) begin
        if (job_count[index] && !(&reg_counter[index])) begin
          reg_counter[index] <= reg_counter[index] + 1'b1;
        end
      end
    end
  end

  // ANSWER
  reg [ML_AXIL_DATA_BITS-1:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    if (is_poly) begin
      read_value[POLY_G1_LSB+:SYM_POLY_BITS] = reg_g1;
      read_value[POLY_G2_LSB+:SYM_POLY_BITS] = reg_g2;
    end else if (is_sync) begin
      read_value[SYNC_THRESHOLD_LSB+:SYNC_THRESHOLD_BITS] = reg_sync_threshold;
      read_value[SYNC_SECONDARY_LSB+:SYM_SECONDARY_CHIPS] = reg_secondary;
    end else if (is_detect) begin
      read_value[DETECT_POWER_DUMPS_LSB+:DETECT_WINDOW_BITS] = reg_power_dumps;
      read_value[DETECT_MESSAGE_STEPS_LSB+:DETECT_WINDOW_BITS] = reg_message_steps;
      read_value[DETECT_CODED_SHIFT_LSB+:DETECT_SHIFT_BITS] = reg_coded_shift;
      read_value[DETECT_MESSAGE_LEVEL_LSB+:DETECT_LEVEL_BITS] = reg_message_level;
    end else if (is_select) begin
      read_value[SELECT_BITS-1:0] = reg_select;
    end else if (is_counter) begin
      read_value[SYM_COUNTER_BITS-1:0] = reg_counter[counter_index];
    end
  end

  wire decoded = is_poly || is_sync || is_detect || is_select || is_config || is_status ||
      is_counter;
  wire needs_select = is_config || (is_status && !reg_write_q);
  wire config_refused = is_config && reg_write_q && !config_legal;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_state <= STATE_IDLE;
      reg_write_q <= 1'b0;
      reg_address_q <= 16'd0;
      reg_data_q <= 32'd0;
      sym_reg_done <= 1'b0;
      sym_reg_error <= 1'b0;
      sym_reg_read_data <= 32'd0;
      reg_g1 <= 7'd0;
      reg_g2 <= 7'd0;
      reg_sync_threshold <= SYNC_THRESHOLD_RESET[SYNC_THRESHOLD_BITS-1:0];
      reg_secondary <= 10'd0;
      reg_power_dumps <= POWER_DUMPS_RESET[DETECT_WINDOW_BITS-1:0];
      reg_message_steps <= MESSAGE_STEPS_RESET[DETECT_WINDOW_BITS-1:0];
      reg_coded_shift <= CODED_SHIFT_RESET[DETECT_SHIFT_BITS-1:0];
      reg_message_level <= MESSAGE_LEVEL_RESET[DETECT_LEVEL_BITS-1:0];
      reg_select <= 7'd0;
    end else begin
      sym_reg_done <= 1'b0;
      sym_reg_error <= 1'b0;
      sym_reg_read_data <= 32'd0;
      case (reg_state)
        STATE_IDLE: begin
          if (sym_reg_request) begin
            reg_state <= STATE_DECODE;
            reg_write_q <= ureg_write;
            reg_address_q <= {ureg_address[15:2], 2'b00};
            reg_data_q <= ureg_write_data;
          end
        end
        STATE_DECODE: begin
          if (!decoded || (needs_select && !select_valid) || config_refused) begin
            sym_reg_done <= 1'b1;
            sym_reg_error <= 1'b1;
            reg_state <= STATE_IDLE;
          end else if (reg_write_q) begin
            if (!is_config || !array_wait) begin
              sym_reg_done <= 1'b1;
              reg_state <= STATE_IDLE;
            end
            if (is_poly) begin
              reg_g1 <= reg_data_q[POLY_G1_LSB+:SYM_POLY_BITS];
              reg_g2 <= reg_data_q[POLY_G2_LSB+:SYM_POLY_BITS];
            end
            if (is_sync) begin
              reg_sync_threshold <= reg_data_q[SYNC_THRESHOLD_LSB+:SYNC_THRESHOLD_BITS];
              reg_secondary <= reg_data_q[SYNC_SECONDARY_LSB+:SYM_SECONDARY_CHIPS];
            end
            if (is_detect) begin
              reg_power_dumps   <= reg_data_q[DETECT_POWER_DUMPS_LSB+:DETECT_WINDOW_BITS];
              reg_message_steps <= reg_data_q[DETECT_MESSAGE_STEPS_LSB+:DETECT_WINDOW_BITS];
              reg_coded_shift   <= reg_data_q[DETECT_CODED_SHIFT_LSB+:DETECT_SHIFT_BITS];
              reg_message_level <= reg_data_q[DETECT_MESSAGE_LEVEL_LSB+:DETECT_LEVEL_BITS];
            end
            if (is_select) begin
              reg_select <= reg_data_q[SELECT_BITS-1:0];
            end
          end else if (is_config || is_status) begin
            if (array_read) begin
              reg_state <= STATE_READ;
            end
          end else begin
            sym_reg_done <= 1'b1;
            sym_reg_read_data <= read_value;
            reg_state <= STATE_IDLE;
          end
        end
        STATE_READ: begin
          sym_reg_done <= 1'b1;
          reg_state <= STATE_IDLE;
          if (is_config) begin
            sym_reg_read_data <= {{(32 - CONFIG_BITS) {1'b0}}, config_word[CONFIG_BITS-1:0]};
          end else if (status_word[STATUS_BITS+:ML_GENERATION_BITS] == reg_select_generation) begin
            sym_reg_read_data <= {{(32 - STATUS_BITS) {1'b0}}, status_word[STATUS_BITS-1:0]};
          end
        end
        default: reg_state <= STATE_IDLE;
      endcase
    end
  end

  // SETTINGS SAMPLED FOR A VALUE
  // The magnitude a window needs is multiplied out before a value samples it, so
  // the window end only compares. A window length of 0 stands for 256.
  wire [DETECT_WINDOW_BITS:0] steps_whole = {
    reg_message_steps == {DETECT_WINDOW_BITS{1'b0}}, reg_message_steps
  };
  wire [SYM_STAT_BITS-1:0] message_limit =
      {{(SYM_STAT_BITS - DETECT_LEVEL_BITS) {1'b0}}, reg_message_level} *
      {{(SYM_STAT_BITS - DETECT_WINDOW_BITS - 1) {1'b0}}, steps_whole};

  // A value takes the settings in its check cycle, the cycle of its
  // configuration read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_g1 <= {SYM_POLY_BITS{1'b0}};
      set_g2 <= {SYM_POLY_BITS{1'b0}};
      set_threshold <= {SYNC_THRESHOLD_BITS{1'b0}};
      set_secondary <= {SYM_SECONDARY_CHIPS{1'b0}};
      set_power_dumps <= {DETECT_WINDOW_BITS{1'b0}};
      set_message_steps <= {DETECT_WINDOW_BITS{1'b0}};
      set_coded_shift <= {DETECT_SHIFT_BITS{1'b0}};
      set_message_limit <= {SYM_STAT_BITS{1'b0}};
    end else if (job_config_read) begin
      set_g1 <= reg_g1;
      set_g2 <= reg_g2;
      set_threshold <= reg_sync_threshold;
      set_secondary <= reg_secondary;
      set_power_dumps <= reg_power_dumps;
      set_message_steps <= reg_message_steps;
      set_coded_shift <= reg_coded_shift;
      set_message_limit <= message_limit;
    end
  end

endmodule
