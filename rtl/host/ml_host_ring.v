// Registers, indices and response accounting of one memory ring.
module ml_host_ring (
    clk,
    rst_n,
    host_access_valid_s2,
    host_access_write_s2,
    host_select_ring_s2,
    host_access_address_s2,
    host_access_data_s2,
    ring_read_data_s3,
    ring_error_s3,
    ring_open,
    ring_room,
    ring_alloc,
    ring_base,
    ring_admit,
    ring_refuse,
    ring_intake_drop,
    ring_response_valid,
    ring_response_code,
    ring_mark_event,
    ring_error_event,
    ring_drop_event
);

  `include "ml_regs.vh"
  `include "ml_sizes.vh"

  input wire clk;
  input wire rst_n;

  input wire host_access_valid_s2;
  input wire host_access_write_s2;
  input wire host_select_ring_s2;
  input wire [ML_AXIL_ADDR_BITS-1:0] host_access_address_s2;
  input wire [ML_AXIL_DATA_BITS-1:0] host_access_data_s2;

  output reg [ML_AXIL_DATA_BITS-1:0] ring_read_data_s3;
  output reg ring_error_s3;

  output wire ring_open;
  output wire ring_room;
  output wire [ML_RING_INDEX_BITS-1:0] ring_alloc;
  output wire [RING_BASE_BITS-1:0] ring_base;

  input wire ring_admit;
  input wire ring_refuse;
  input wire [RING_DROP_INTAKES-1:0] ring_intake_drop;
  input wire ring_response_valid;
  input wire [ML_AXI_RESP_BITS-1:0] ring_response_code;

  output reg ring_mark_event;
  output reg ring_error_event;
  output reg ring_drop_event;

  localparam integer INDEX_BITS = ML_RING_INDEX_BITS;
  localparam integer BASE_BITS = RING_BASE_BITS;
  localparam integer COUNT_BITS = 4;

  localparam [2:0] RING_ADDR = RING_ADDR_OFFSET[4:2];
  localparam [2:0] RING_SIZE = RING_SIZE_OFFSET[4:2];
  localparam [2:0] RING_WRITE = RING_WRITE_OFFSET[4:2];
  localparam [2:0] RING_READ = RING_READ_OFFSET[4:2];
  localparam [2:0] RING_CTRL = RING_CTRL_OFFSET[4:2];
  localparam [2:0] RING_STATUS = RING_STATUS_OFFSET[4:2];
  localparam [2:0] RING_DROPS = RING_DROPS_OFFSET[4:2];
  localparam [2:0] RING_MARK = RING_MARK_OFFSET[4:2];

  // REGISTERS
  reg  [ BASE_BITS-1:0] ring_base_address;
  reg  [INDEX_BITS-1:0] ring_size;
  reg  [INDEX_BITS-1:0] ring_size_last;
  reg  [INDEX_BITS-1:0] ring_write;
  reg  [INDEX_BITS-1:0] ring_read;
  reg  [INDEX_BITS-1:0] ring_alloc_index;
  reg  [INDEX_BITS-1:0] ring_alloc_next;
  reg  [INDEX_BITS-1:0] ring_mark;
  reg  [          31:0] ring_drops;
  reg                   ring_enable;
  reg                   ring_halted;
  reg                   ring_error;
  reg  [           1:0] ring_response;
  reg  [COUNT_BITS-1:0] ring_inflight;
  reg  [COUNT_BITS-1:0] ring_discard;

  // The page and ring were decoded upstream.
  wire                  unused_address_bits;

  assign unused_address_bits = ^{host_access_address_s2[15:5], host_access_address_s2[1:0]};

  // ACCESS DECODE
  wire [2:0] ring_register;
  wire       ring_hit;
  wire       ring_write_hit;
  wire       ring_config_locked;
  wire       ring_read_bad;
  wire       ring_enable_bad;
  wire       ring_enable_rise;
  wire       ring_write_error;

  assign ring_register = host_access_address_s2[4:2];
  assign ring_hit = host_access_valid_s2 && host_select_ring_s2;
  assign ring_write_hit = ring_hit && host_access_write_s2;

  // R_SIZE stays locked after a disable until the records admitted before it
  // have committed, because their commits wrap R_WRITE at the size.
  assign ring_config_locked = (ring_enable &&
      (ring_register == RING_ADDR || ring_register == RING_SIZE)) ||
      (ring_inflight != {COUNT_BITS{1'b0}} && ring_register == RING_SIZE);
  assign ring_read_bad = ring_register == RING_READ &&
      (host_access_data_s2[31:INDEX_BITS] != 16'd0 ||
       host_access_data_s2[INDEX_BITS-1:0] >= ring_size);

  // A ring whose read index lies outside a shrunken size is refused as well,
  // because its level would be meaningless.
  assign ring_enable_bad = ring_register == RING_CTRL && host_access_data_s2[RING_ENABLE_BIT] &&
      !ring_enable && (ring_size < RING_SIZE_MIN[INDEX_BITS-1:0] || ring_read >= ring_size);
  assign ring_write_error = ring_config_locked || ring_read_bad || ring_enable_bad;
  assign ring_enable_rise = ring_write_hit && ring_register == RING_CTRL && !ring_enable &&
      host_access_data_s2[RING_ENABLE_BIT] && !ring_enable_bad;

  // REGISTER READS
  reg [31:0] ring_register_data;

  always @(*) begin
    case (ring_register)
      RING_ADDR: ring_register_data = {ring_base_address, 6'd0};
      RING_SIZE: ring_register_data = {16'd0, ring_size};
      RING_WRITE: ring_register_data = {16'd0, ring_write};
      RING_READ: ring_register_data = {16'd0, ring_read};
      RING_CTRL: ring_register_data = {31'd0, ring_enable};
      RING_STATUS: ring_register_data = {28'd0, ring_response, ring_error, ring_halted};
      RING_DROPS: ring_register_data = ring_drops;
      default: ring_register_data = {16'd0, ring_mark};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_read_data_s3 <= 32'd0;
      ring_error_s3 <= 1'b0;
    end else begin
      ring_read_data_s3 <= (ring_hit && !host_access_write_s2) ? ring_register_data : 32'd0;
      ring_error_s3 <= ring_write_hit && ring_write_error;
    end
  end

  // CONFIGURATION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base_address <= {BASE_BITS{1'b0}};
      ring_size <= {INDEX_BITS{1'b0}};
      ring_mark <= {INDEX_BITS{1'b0}};
      ring_enable <= 1'b0;
    end else if (ring_write_hit && !ring_write_error) begin
      case (ring_register)
        RING_ADDR: ring_base_address <= host_access_data_s2[31:6];
        RING_SIZE: ring_size <= host_access_data_s2[INDEX_BITS-1:0];
        RING_CTRL: ring_enable <= host_access_data_s2[RING_ENABLE_BIT];
        RING_MARK: ring_mark <= host_access_data_s2[INDEX_BITS-1:0];
        default:   ;
      endcase
    end
  end

  // The size cannot change while the ring is enabled, so the last index
  // is settled long before it is used.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_size_last <= {INDEX_BITS{1'b1}};
    end else begin
      ring_size_last <= ring_size - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_read <= {INDEX_BITS{1'b0}};
    end else if (ring_write_hit && ring_register == RING_READ && !ring_read_bad) begin
      ring_read <= host_access_data_s2[INDEX_BITS-1:0];
    end
  end

  // RESPONSES
  // Responses of one ID return in order, so the first ring_discard responses
  // belong to records that were in flight when the ring halted or restarted.
  wire                  response_dead;
  wire                  response_live;
  wire                  response_okay;
  wire                  response_fault;
  wire [COUNT_BITS-1:0] inflight_after;
  wire [COUNT_BITS-1:0] discard_after;

  // A response in the cycle of a restart belongs to a record from before it,
  // so it counts as a drop and leaves R_WRITE and the error state alone.
  assign response_dead = ring_response_valid &&
      (ring_discard != {COUNT_BITS{1'b0}} || ring_enable_rise);
  assign response_live = ring_response_valid && ring_discard == {COUNT_BITS{1'b0}} &&
      !ring_enable_rise;
  assign response_okay = response_live && !ring_response_code[1];
  assign response_fault = response_live && ring_response_code[1];
  // A record admitted in the cycle after a fault was decided while the ring was
  // still open. It goes behind the discarded records, so its response counts
  // as a drop.
  assign inflight_after = ring_inflight +
      {{(COUNT_BITS - 1) {1'b0}}, ring_admit && !ring_halted} -
      {{(COUNT_BITS - 1) {1'b0}}, response_live};
  assign discard_after = ring_discard + {{(COUNT_BITS - 1) {1'b0}}, ring_admit && ring_halted} -
      {{(COUNT_BITS - 1) {1'b0}}, response_dead};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_inflight <= {COUNT_BITS{1'b0}};
      ring_discard  <= {COUNT_BITS{1'b0}};
    end else if (response_fault || ring_enable_rise) begin
      ring_inflight <= {COUNT_BITS{1'b0}};
      ring_discard  <= discard_after + inflight_after;
    end else begin
      ring_inflight <= inflight_after;
      ring_discard  <= discard_after;
    end
  end

  // INDICES
  wire [INDEX_BITS-1:0] write_next;
  wire [INDEX_BITS-1:0] read_next;
  wire [INDEX_BITS-1:0] alloc_after;

  assign write_next = (ring_write == ring_size_last) ? {INDEX_BITS{1'b0}} : ring_write + 1'b1;
  assign read_next = (ring_read == ring_size_last) ? {INDEX_BITS{1'b0}} : ring_read + 1'b1;
  assign alloc_after = (ring_alloc_next == ring_size_last) ? {INDEX_BITS{1'b0}} :
      ring_alloc_next + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_write <= {INDEX_BITS{1'b0}};
      ring_alloc_index <= {INDEX_BITS{1'b0}};
      ring_alloc_next <= {INDEX_BITS{1'b0}};
    end else if (ring_enable_rise) begin
      ring_write <= ring_read;
      ring_alloc_index <= ring_read;
      ring_alloc_next <= read_next;
    end else begin
      if (response_okay && !ring_halted) ring_write <= write_next;
      if (ring_admit) begin
        ring_alloc_index <= ring_alloc_next;
        ring_alloc_next  <= alloc_after;
      end
    end
  end

  // STATUS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_halted <= 1'b0;
      ring_error <= 1'b0;
      ring_response <= 2'b00;
    end else begin
      if (ring_enable_rise) begin
        ring_halted <= 1'b0;
      end else if (response_fault) begin
        ring_halted <= 1'b1;
      end
      if (response_fault) begin
        ring_error <= 1'b1;
        ring_response <= ring_response_code;
      end else if (ring_write_hit && ring_register == RING_STATUS &&
                   host_access_data_s2[RING_ERROR_BIT]) begin
        ring_error <= 1'b0;
      end
    end
  end

  // DROP COUNTER
  // Both intakes of the dump ring can drop in one cycle, next to a refusal and
  // a dead response, so up to four records are counted at once.
  wire [ 2:0] drop_increment;
  wire [32:0] drops_sum;

  assign drop_increment = {2'b00, ring_refuse} + {2'b00, ring_intake_drop[0]} +
      {2'b00, ring_intake_drop[1]} + {2'b00, response_dead};
  assign drops_sum = {1'b0, ring_drops} + {30'd0, drop_increment};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_drops <= 32'd0;
    end else begin
      ring_drops <= drops_sum[32] ? 32'hFFFF_FFFF : drops_sum[31:0];
    end
  end

  // WATERMARK
  // The level is formed over two stages after the commit, so the compare
  // sees the index that the commit produced.
  reg [INDEX_BITS:0] level_difference_s1;
  reg [INDEX_BITS-1:0] level_s2;
  reg [2:0] commit_delay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_difference_s1 <= {(INDEX_BITS + 1) {1'b0}};
      level_s2 <= {INDEX_BITS{1'b0}};
      commit_delay <= 3'd0;
    end else begin
      level_difference_s1 <= {1'b0, ring_write} - {1'b0, ring_read};
      level_s2 <= level_difference_s1[INDEX_BITS] ?
          level_difference_s1[INDEX_BITS-1:0] + ring_size : level_difference_s1[INDEX_BITS-1:0];
      commit_delay <= {commit_delay[1:0], response_okay && !ring_halted};
    end
  end

  // EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_mark_event  <= 1'b0;
      ring_error_event <= 1'b0;
      ring_drop_event  <= 1'b0;
    end else begin
      ring_mark_event  <= commit_delay[2] && level_s2 >= ring_mark;
      ring_error_event <= response_fault;
      ring_drop_event  <= ring_refuse || |ring_intake_drop || response_dead;
    end
  end

  // MANAGER VIEW
  assign ring_open  = ring_enable && !ring_halted;
  assign ring_room  = ring_alloc_next != ring_read;
  assign ring_alloc = ring_alloc_index;
  assign ring_base  = ring_base_address;

endmodule
