// Write-only AXI4 manager that moves whole records from the intakes to the rings.
module ml_host_axim (
    clk,
    rst_n,
    queue_available,
    queue_settled,
    queue_admit,
    queue_discard,
    queue_read,
    queue_read_beat,
    queue_read_last,
    queue_read_data,
    ring_open,
    ring_room,
    ring_alloc,
    ring_base,
    ring_admit,
    ring_refuse,
    ring_response_valid,
    ring_response_code,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp
);

  `include "ml_sizes.vh"
  `include "ml_regs.vh"

  input wire clk;
  input wire rst_n;

  input wire [HOST_QUEUES-1:0] queue_available;
  input wire [HOST_QUEUES-1:0] queue_settled;
  output reg [HOST_QUEUES-1:0] queue_admit;
  output reg [HOST_QUEUES-1:0] queue_discard;
  output reg [HOST_QUEUES-1:0] queue_read;
  output wire [ML_RECORD_BEAT_BITS-1:0] queue_read_beat;
  output wire queue_read_last;
  input wire [HOST_QUEUES*ML_BEAT_BITS-1:0] queue_read_data;

  input wire [ML_RINGS-1:0] ring_open;
  input wire [ML_RINGS-1:0] ring_room;
  input wire [ML_RINGS*ML_RING_INDEX_BITS-1:0] ring_alloc;
  input wire [ML_RINGS*RING_BASE_BITS-1:0] ring_base;
  output reg [ML_RINGS-1:0] ring_admit;
  output reg [ML_RINGS-1:0] ring_refuse;
  output reg [ML_RINGS-1:0] ring_response_valid;
  output reg [ML_AXI_RESP_BITS-1:0] ring_response_code;

  output reg m_axi_awvalid;
  input wire m_axi_awready;
  output reg [ML_AXI_ID_BITS-1:0] m_axi_awid;
  output wire [ML_AXI_ADDR_BITS-1:0] m_axi_awaddr;
  output wire [ML_AXI_LEN_BITS-1:0] m_axi_awlen;
  output wire [ML_AXI_SIZE_BITS-1:0] m_axi_awsize;
  output wire [ML_AXI_BURST_BITS-1:0] m_axi_awburst;
  output wire [ML_AXI_CACHE_BITS-1:0] m_axi_awcache;
  output wire [ML_AXI_PROT_BITS-1:0] m_axi_awprot;
  output reg m_axi_wvalid;
  input wire m_axi_wready;
  output reg [ML_AXI_DATA_BITS-1:0] m_axi_wdata;
  output wire [ML_AXI_DATA_BITS/8-1:0] m_axi_wstrb;
  output reg m_axi_wlast;
  input wire m_axi_bvalid;
  output reg m_axi_bready;
  input wire [ML_AXI_ID_BITS-1:0] m_axi_bid;
  input wire [ML_AXI_RESP_BITS-1:0] m_axi_bresp;

  localparam integer QUEUES = HOST_QUEUES;
  localparam integer QUEUE_BITS = 3;
  localparam integer BASE_BITS = RING_BASE_BITS;
  localparam integer INDEX_BITS = ML_RING_INDEX_BITS;
  localparam integer OUTSTANDING = 8;  // records between admission and response
  localparam integer OUTSTANDING_BITS = 4;
  localparam integer ISSUE_DEPTH = 4;
  localparam integer ISSUE_BITS = 3;  // pointer with wrap bit

  // Queues 0 to 2 are the bands' dumps, queue 3 the measurement source,
  // queue 4 the acquisition source, and queues 5 and 6 the loop processor's
  // and the symbol path's records for the dump ring.
  function [1:0] ring_of;
    input [QUEUE_BITS-1:0] queue;
    begin
      case (queue)
        3'd3: ring_of = ML_RING_MEASUREMENT[1:0];
        3'd4: ring_of = ML_RING_ACQUISITION[1:0];
        default: ring_of = ML_RING_DUMP[1:0];
      endcase
    end
  endfunction

  // READY AFTER RESET
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_bready <= 1'b0;
    end else begin
      m_axi_bready <= 1'b1;
    end
  end

  // ISSUE QUEUE STATE
  reg  [            ISSUE_BITS-1:0] issue_push;
  reg  [            ISSUE_BITS-1:0] issue_address_pointer;
  reg  [            ISSUE_BITS-1:0] issue_data_pointer;
  reg  [         ISSUE_DEPTH*2-1:0] issue_ring;
  reg  [ISSUE_DEPTH*QUEUE_BITS-1:0] issue_queue;
  reg  [ ISSUE_DEPTH*BASE_BITS-1:0] issue_address;
  wire                              issue_space;

  assign issue_space = (issue_push - issue_address_pointer) != ISSUE_DEPTH[ISSUE_BITS-1:0] &&
      (issue_push - issue_data_pointer) != ISSUE_DEPTH[ISSUE_BITS-1:0];

  reg  [OUTSTANDING_BITS-1:0] axim_outstanding;

  // SELECT
  // A decision is taken every other cycle, so the select stage always sees
  // the ring indices after the previous admission.
  reg                         apply_valid;
  reg                         apply_admit;
  reg  [      QUEUE_BITS-1:0] apply_queue;
  reg  [      QUEUE_BITS-1:0] select_last;

  reg  [          QUEUES-1:0] queue_accepting;
  reg  [          QUEUES-1:0] queue_eligible;
  reg                         select_found;
  reg  [      QUEUE_BITS-1:0] select_queue;
  reg  [      QUEUE_BITS-1:0] candidate;
  wire                        admit_room;

  assign admit_room = issue_space && axim_outstanding < OUTSTANDING[OUTSTANDING_BITS-1:0];

  always @(*) begin : select_logic
    integer queue;
    integer offset;
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      queue_accepting[queue] = ring_open[ring_of(queue[QUEUE_BITS-1:0])] &&
          ring_room[ring_of(queue[QUEUE_BITS-1:0])];
      queue_eligible[queue] = queue_available[queue] &&
          (queue_accepting[queue] ? admit_room : queue_settled[queue]);
    end
    select_found = 1'b0;
    select_queue = {QUEUE_BITS{1'b0}};
    candidate = select_last;
    for (offset = 0; offset < QUEUES; offset = offset + 1) begin
      candidate = (candidate == QUEUES[QUEUE_BITS-1:0] - 1'b1) ? {QUEUE_BITS{1'b0}} :
          candidate + 1'b1;
      if (!select_found && queue_eligible[candidate]) begin
        select_found = 1'b1;
        select_queue = candidate;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_valid <= 1'b0;
      apply_admit <= 1'b0;
      apply_queue <= {QUEUE_BITS{1'b0}};
      select_last <= QUEUES[QUEUE_BITS-1:0] - 1'b1;
    end else if (!apply_valid && select_found) begin
      apply_valid <= 1'b1;
      apply_admit <= queue_accepting[select_queue];
      apply_queue <= select_queue;
      select_last <= select_queue;
    end else begin
      apply_valid <= 1'b0;
    end
  end

  // APPLY
  wire [          1:0] apply_ring;
  wire [BASE_BITS-1:0] apply_address;

  assign apply_ring = ring_of(apply_queue);
  assign apply_address = ring_base[apply_ring*BASE_BITS+:BASE_BITS] +
      {{(BASE_BITS - INDEX_BITS) {1'b0}}, ring_alloc[apply_ring*INDEX_BITS+:INDEX_BITS]};

  always @(*) begin
    queue_admit = {QUEUES{1'b0}};
    queue_discard = {QUEUES{1'b0}};
    ring_admit = 3'd0;
    ring_refuse = 3'd0;
    if (apply_valid && apply_admit) begin
      queue_admit[apply_queue] = 1'b1;
      ring_admit[apply_ring]   = 1'b1;
    end
    if (apply_valid && !apply_admit) begin
      queue_discard[apply_queue] = 1'b1;
      ring_refuse[apply_ring] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_push <= {ISSUE_BITS{1'b0}};
      issue_ring <= {(ISSUE_DEPTH * 2) {1'b0}};
      issue_queue <= {(ISSUE_DEPTH * QUEUE_BITS) {1'b0}};
      issue_address <= {(ISSUE_DEPTH * BASE_BITS) {1'b0}};
    end else if (apply_valid && apply_admit) begin
      issue_ring[issue_push[ISSUE_BITS-2:0]*2+:2] <= apply_ring;
      issue_queue[issue_push[ISSUE_BITS-2:0]*QUEUE_BITS+:QUEUE_BITS] <= apply_queue;
      issue_address[issue_push[ISSUE_BITS-2:0]*BASE_BITS+:BASE_BITS] <= apply_address;
      issue_push <= issue_push + 1'b1;
    end
  end

  // OUTSTANDING RECORDS
  wire response_taken;

  assign response_taken = m_axi_bvalid && m_axi_bready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axim_outstanding <= {OUTSTANDING_BITS{1'b0}};
    end else begin
      axim_outstanding <= axim_outstanding +
          {{(OUTSTANDING_BITS - 1) {1'b0}}, apply_valid && apply_admit} -
          {{(OUTSTANDING_BITS - 1) {1'b0}}, response_taken};
    end
  end

  // ADDRESS CHANNEL
  reg  [BASE_BITS-1:0] axim_address;
  wire                 address_load;

  assign address_load = (!m_axi_awvalid || m_axi_awready) && issue_address_pointer != issue_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_awid <= 2'd0;
      axim_address <= {BASE_BITS{1'b0}};
      issue_address_pointer <= {ISSUE_BITS{1'b0}};
    end else if (address_load) begin
      m_axi_awvalid <= 1'b1;
      m_axi_awid <= issue_ring[issue_address_pointer[ISSUE_BITS-2:0]*2+:2];
      axim_address <= issue_address[issue_address_pointer[ISSUE_BITS-2:0]*BASE_BITS+:BASE_BITS];
      issue_address_pointer <= issue_address_pointer + 1'b1;
    end else if (m_axi_awready) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  assign m_axi_awaddr  = {axim_address, 6'd0};
  assign m_axi_awlen   = ML_RECORD_BEATS[7:0] - 8'd1;
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_wstrb   = {(ML_AXI_DATA_BITS / 8) {1'b1}};

  // DATA READS
  // A beat is read only when the output register and the two skid entries
  // have room for it and for the beat already read. Counting without the
  // beat that leaves keeps wready away from the array read enable.
  reg  [           1:0] data_beat;
  reg                   read_pending;
  reg                   read_pending_last;
  reg  [QUEUE_BITS-1:0] read_pending_queue;
  reg  [           1:0] skid_valid;
  reg  [         255:0] skid_data;
  reg  [           1:0] skid_last;
  wire                  beat_leaves;
  wire [           2:0] buffered;
  wire                  read_credit;
  wire                  data_read;
  wire [QUEUE_BITS-1:0] data_queue;

  assign beat_leaves = m_axi_wvalid && m_axi_wready;
  assign buffered = {2'b00, m_axi_wvalid} + {2'b00, skid_valid[0]} + {2'b00, skid_valid[1]} +
      {2'b00, read_pending};
  assign read_credit = buffered < 3'd3;
  assign data_queue = issue_queue[issue_data_pointer[ISSUE_BITS-2:0]*QUEUE_BITS+:QUEUE_BITS];
  assign data_read = issue_data_pointer != issue_push && read_credit;

  always @(*) begin
    queue_read = {QUEUES{1'b0}};
    if (data_read) begin
      queue_read[data_queue] = 1'b1;
    end
  end

  assign queue_read_beat = data_beat;
  assign queue_read_last = data_beat == 2'd3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_beat <= 2'd0;
      issue_data_pointer <= {ISSUE_BITS{1'b0}};
      read_pending <= 1'b0;
      read_pending_last <= 1'b0;
      read_pending_queue <= {QUEUE_BITS{1'b0}};
    end else begin
      read_pending <= data_read;
      if (data_read) begin
        data_beat <= data_beat + 1'b1;
        read_pending_last <= data_beat == 2'd3;
        read_pending_queue <= data_queue;
        if (data_beat == 2'd3) begin
          issue_data_pointer <= issue_data_pointer + 1'b1;
        end
      end
    end
  end

  // DATA CHANNEL
  // The output register and the skid entries form one queue, oldest first.
  wire [127:0] read_beat_data;
  reg          next_out_valid;
  reg  [127:0] next_out_data;
  reg          next_out_last;
  reg  [  1:0] next_skid_valid;
  reg  [255:0] next_skid_data;
  reg  [  1:0] next_skid_last;

  assign read_beat_data = queue_read_data[read_pending_queue*ML_BEAT_BITS+:ML_BEAT_BITS];

  always @(*) begin
    next_out_valid  = m_axi_wvalid;
    next_out_data   = m_axi_wdata;
    next_out_last   = m_axi_wlast;
    next_skid_valid = skid_valid;
    next_skid_data  = skid_data;
    next_skid_last  = skid_last;
    if (beat_leaves) begin
      next_out_valid = skid_valid[0];
      next_out_data = skid_data[127:0];
      next_out_last = skid_last[0];
      next_skid_valid = {1'b0, skid_valid[1]};
      next_skid_data[127:0] = skid_data[255:128];
      next_skid_last = {1'b0, skid_last[1]};
    end
    if (read_pending) begin
      if (!next_out_valid) begin
        next_out_valid = 1'b1;
        next_out_data  = read_beat_data;
        next_out_last  = read_pending_last;
      end else if (!next_skid_valid[0]) begin
        next_skid_valid[0] = 1'b1;
        next_skid_data[127:0] = read_beat_data;
        next_skid_last[0] = read_pending_last;
      end else begin
        next_skid_valid[1] = 1'b1;
        next_skid_data[255:128] = read_beat_data;
        next_skid_last[1] = read_pending_last;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
      m_axi_wlast <= 1'b0;
      skid_valid <= 2'b00;
      skid_last <= 2'b00;
    end else begin
      m_axi_wvalid <= next_out_valid;
      m_axi_wlast <= next_out_last;
      skid_valid <= next_skid_valid;
      skid_last <= next_skid_last;
    end
  end

  // Data registers carry no reset.
  always @(posedge clk) begin
    m_axi_wdata <= next_out_data;
    skid_data   <= next_skid_data;
  end

  // RESPONSES
  // Responses are registered before they reach the ring counters.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_response_valid <= 3'd0;
      ring_response_code  <= 2'b00;
    end else begin
      ring_response_valid <= 3'd0;
      if (response_taken && m_axi_bid != 2'd3) begin
        ring_response_valid[m_axi_bid] <= 1'b1;
      end
      ring_response_code <= m_axi_bresp;
    end
  end

endmodule
