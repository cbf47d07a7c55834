// Host interface: register map, channel commands, record rings and interrupt.
module ml_host (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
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
    m_axi_bresp,
    irq,
    fe_block,
    fe_block_boundary,
    fe_running,
    fe_start_index,
    fe_gap_count,
    fe_slip_count,
    fe_restart_count,
    fe_stream_event,
    cfg_dc_enable,
    cfg_dc_shift,
    cfg_gain,
    profile_bus,
    cfg_apply,
    sched_pass_start,
    host_cmd_valid,
    host_cmd_ready,
    host_cmd_data,
    host_result_valid,
    host_result_data,
    status_channel,
    status_word,
    sched_cmd_status,
    sched_reject_count,
    sched_overrun_count,
    sched_stale_count,
    sched_reject_event,
    sched_overrun_event,
    sched_entry_late_event,
    dump_valid,
    dump_beat,
    dump_data,
    dump_raw_log,
    meas_record_valid,
    meas_record_beat,
    meas_record_data,
    meas_record_ready,
    acq_record_valid,
    acq_record_beat,
    acq_record_data,
    acq_record_ready,
    loop_record_valid,
    loop_record_beat,
    loop_record_data,
    loop_record_ready,
    sym_record_valid,
    sym_record_beat,
    sym_record_data,
    sym_record_ready,
    fe_reg_request,
    loop_reg_request,
    sym_reg_request,
    acq_reg_request,
    time_reg_request,
    table_reg_request,
    ureg_write,
    ureg_address,
    ureg_write_data,
    fe_reg_done,
    fe_reg_error,
    fe_reg_read_data,
    loop_reg_done,
    loop_reg_error,
    loop_reg_read_data,
    sym_reg_done,
    sym_reg_error,
    sym_reg_read_data,
    acq_reg_done,
    acq_reg_error,
    acq_reg_read_data,
    time_reg_done,
    time_reg_error,
    time_reg_read_data,
    table_reg_done,
    table_reg_error,
    table_reg_read_data,
    fe_irq_event,
    loop_irq_event,
    acq_irq_event,
    sym_irq_event,
    time_irq_event,
    loop_stale_event,
    sym_stale_event
);

  `include "ml_sizes.vh"
  `include "ml_regs.vh"
  `include "ml_fe.vh"
  `include "ml_cmd.vh"
  `include "ml_profile.vh"
  `include "ml_loop.vh"
  `include "ml_acq.vh"
  `include "ml_sym.vh"
  `include "ml_time.vh"

  input wire clk;
  input wire rst_n;

  // AXI4-LITE SUBORDINATE
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [ML_AXIL_ADDR_BITS-1:0] s_axil_awaddr;
  input wire [ML_AXI_PROT_BITS-1:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [ML_AXIL_DATA_BITS-1:0] s_axil_wdata;
  input wire [ML_AXIL_DATA_BITS/8-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [ML_AXI_RESP_BITS-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [ML_AXIL_ADDR_BITS-1:0] s_axil_araddr;
  input wire [ML_AXI_PROT_BITS-1:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [ML_AXIL_DATA_BITS-1:0] s_axil_rdata;
  output wire [ML_AXI_RESP_BITS-1:0] s_axil_rresp;

  // AXI4 MANAGER
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [ML_AXI_ID_BITS-1:0] m_axi_awid;
  output wire [ML_AXI_ADDR_BITS-1:0] m_axi_awaddr;
  output wire [ML_AXI_LEN_BITS-1:0] m_axi_awlen;
  output wire [ML_AXI_SIZE_BITS-1:0] m_axi_awsize;
  output wire [ML_AXI_BURST_BITS-1:0] m_axi_awburst;
  output wire [ML_AXI_CACHE_BITS-1:0] m_axi_awcache;
  output wire [ML_AXI_PROT_BITS-1:0] m_axi_awprot;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [ML_AXI_DATA_BITS-1:0] m_axi_wdata;
  output wire [ML_AXI_DATA_BITS/8-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [ML_AXI_ID_BITS-1:0] m_axi_bid;
  input wire [ML_AXI_RESP_BITS-1:0] m_axi_bresp;

  output wire irq;

  // FRONT END
  input wire [ML_INDEX_BITS-1:0] fe_block;
  input wire fe_block_boundary;
  input wire fe_running;
  input wire [ML_INDEX_BITS-1:0] fe_start_index;
  input wire [ML_INDEX_BITS-1:0] fe_gap_count;
  input wire [ML_INDEX_BITS-1:0] fe_slip_count;
  input wire [ML_INDEX_BITS-1:0] fe_restart_count;
  input wire fe_stream_event;
  output wire [ML_BANDS-1:0] cfg_dc_enable;
  output wire [ML_BANDS*FE_DC_SHIFT_BITS-1:0] cfg_dc_shift;
  output wire [ML_BANDS*FE_GAIN_BITS-1:0] cfg_gain;
  output wire [ML_PROFILES*PBUS_BITS-1:0] profile_bus;
  output wire cfg_apply;

  // SCHEDULERS
  input wire sched_pass_start;
  output wire [ML_BANDS-1:0] host_cmd_valid;
  input wire [ML_BANDS-1:0] host_cmd_ready;
  output wire [ML_BANDS*CMD_BITS-1:0] host_cmd_data;
  input wire [ML_BANDS-1:0] host_result_valid;
  input wire [ML_BANDS*RESULT_BITS-1:0] host_result_data;
  output wire [ML_BANDS*ML_CHANNEL_BITS-1:0] status_channel;
  input wire [ML_BANDS*ML_AXIL_DATA_BITS-1:0] status_word;
  input wire [ML_BANDS*ML_AXIL_DATA_BITS-1:0] sched_cmd_status;
  input wire [ML_BANDS*ML_AXIL_DATA_BITS-1:0] sched_reject_count;
  input wire [ML_BANDS*ML_AXIL_DATA_BITS-1:0] sched_overrun_count;
  input wire [ML_BANDS*ML_AXIL_DATA_BITS-1:0] sched_stale_count;
  input wire [ML_BANDS-1:0] sched_reject_event;
  input wire [ML_BANDS-1:0] sched_overrun_event;
  input wire [ML_BANDS-1:0] sched_entry_late_event;

  // RECORD SOURCES
  input wire [ML_BANDS-1:0] dump_valid;
  input wire [ML_BANDS*ML_RECORD_BEAT_BITS-1:0] dump_beat;
  input wire [ML_BANDS*ML_BEAT_BITS-1:0] dump_data;
  input wire [ML_BANDS-1:0] dump_raw_log;
  input wire meas_record_valid;
  input wire [ML_RECORD_BEAT_BITS-1:0] meas_record_beat;
  input wire [ML_BEAT_BITS-1:0] meas_record_data;
  output wire meas_record_ready;
  input wire acq_record_valid;
  input wire [ML_RECORD_BEAT_BITS-1:0] acq_record_beat;
  input wire [ML_BEAT_BITS-1:0] acq_record_data;
  output wire acq_record_ready;
  input wire loop_record_valid;
  input wire [ML_RECORD_BEAT_BITS-1:0] loop_record_beat;
  input wire [ML_BEAT_BITS-1:0] loop_record_data;
  output wire loop_record_ready;
  input wire sym_record_valid;
  input wire [ML_RECORD_BEAT_BITS-1:0] sym_record_beat;
  input wire [ML_BEAT_BITS-1:0] sym_record_data;
  output wire sym_record_ready;

  // UNIT REGISTER BUS
  output wire [ML_BANDS-1:0] fe_reg_request;
  output wire loop_reg_request;
  output wire sym_reg_request;
  output wire acq_reg_request;
  output wire time_reg_request;
  output wire table_reg_request;
  output wire ureg_write;
  output wire [ML_AXIL_ADDR_BITS-1:0] ureg_address;
  output wire [ML_AXIL_DATA_BITS-1:0] ureg_write_data;
  input wire [ML_BANDS-1:0] fe_reg_done;
  input wire [ML_BANDS-1:0] fe_reg_error;
  input wire [ML_BANDS*ML_AXIL_DATA_BITS-1:0] fe_reg_read_data;
  input wire loop_reg_done;
  input wire loop_reg_error;
  input wire [ML_AXIL_DATA_BITS-1:0] loop_reg_read_data;
  input wire sym_reg_done;
  input wire sym_reg_error;
  input wire [ML_AXIL_DATA_BITS-1:0] sym_reg_read_data;
  input wire acq_reg_done;
  input wire acq_reg_error;
  input wire [ML_AXIL_DATA_BITS-1:0] acq_reg_read_data;
  input wire time_reg_done;
  input wire time_reg_error;
  input wire [ML_AXIL_DATA_BITS-1:0] time_reg_read_data;
  input wire table_reg_done;
  input wire table_reg_error;
  input wire [ML_AXIL_DATA_BITS-1:0] table_reg_read_data;

  // UNIT EVENTS
  input wire [ML_BANDS-1:0] fe_irq_event;
  input wire [LOOP_IRQ_BITS-1:0] loop_irq_event;
  input wire [ACQ_IRQ_BITS-1:0] acq_irq_event;
  input wire [SYM_IRQ_BITS-1:0] sym_irq_event;
  input wire [TIME_IRQ_BITS-1:0] time_irq_event;
  input wire loop_stale_event;
  input wire sym_stale_event;

  // Every intake holds 16 records, which is the shape of the 64x64 register
  // file, so no intake costs flops.
  localparam integer INTAKE_RECORDS = 16;
  localparam integer QUEUES = HOST_QUEUES;
  localparam integer QUEUE_MEASUREMENT = 3;
  localparam integer QUEUE_ACQUISITION = 4;
  localparam integer QUEUE_LOOP = 5;
  localparam integer QUEUE_SYMBOL = 6;

  // ACCESS BUS
  wire        host_access_valid_s2;
  wire        host_access_write_s2;
  wire [15:0] host_access_address_s2;
  wire [31:0] host_access_data_s2;
  wire        host_select_global_s2;
  wire        host_select_fe_s2;
  wire        host_select_profile_s2;
  wire [ 2:0] host_select_ring_s2;
  wire        host_select_channel_s2;
  wire        host_select_unit_s2;

  wire [31:0] regs_read_data_s3;
  wire        regs_error_s3;
  wire [31:0] irq_read_data_s3;
  wire [95:0] ring_read_data_s3;
  wire [ 2:0] ring_error_s3;
  wire [31:0] host_read_data_s3;
  wire        host_error_s3;
  wire        channel_done;
  wire        channel_error;
  wire [31:0] channel_read_data;
  wire        unit_done;
  wire        unit_error;
  wire [31:0] unit_read_data;

  assign host_read_data_s3 = regs_read_data_s3 | irq_read_data_s3 | ring_read_data_s3[0+:32] |
      ring_read_data_s3[32+:32] | ring_read_data_s3[64+:32];
  assign host_error_s3 = regs_error_s3 || |ring_error_s3;

  ml_host_axil u_axil (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (s_axil_awprot),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (s_axil_arprot),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .host_access_valid_s2  (host_access_valid_s2),
      .host_access_write_s2  (host_access_write_s2),
      .host_access_address_s2(host_access_address_s2),
      .host_access_data_s2   (host_access_data_s2),
      .host_select_global_s2 (host_select_global_s2),
      .host_select_fe_s2     (host_select_fe_s2),
      .host_select_profile_s2(host_select_profile_s2),
      .host_select_ring_s2   (host_select_ring_s2),
      .host_select_channel_s2(host_select_channel_s2),
      .host_select_unit_s2   (host_select_unit_s2),
      .host_read_data_s3     (host_read_data_s3),
      .host_error_s3         (host_error_s3),
      .channel_done          (channel_done),
      .channel_error         (channel_error),
      .channel_read_data     (channel_read_data),
      .unit_done             (unit_done),
      .unit_error            (unit_error),
      .unit_read_data        (unit_read_data)
  );

  // UNIT PAGES
  ml_host_units u_units (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_access_valid_s2  (host_access_valid_s2),
      .host_access_write_s2  (host_access_write_s2),
      .host_select_unit_s2   (host_select_unit_s2),
      .host_access_address_s2(host_access_address_s2),
      .host_access_data_s2   (host_access_data_s2),
      .unit_done             (unit_done),
      .unit_error            (unit_error),
      .unit_read_data        (unit_read_data),
      .fe_reg_request        (fe_reg_request),
      .loop_reg_request      (loop_reg_request),
      .sym_reg_request       (sym_reg_request),
      .acq_reg_request       (acq_reg_request),
      .time_reg_request      (time_reg_request),
      .table_reg_request     (table_reg_request),
      .ureg_write            (ureg_write),
      .ureg_address          (ureg_address),
      .ureg_write_data       (ureg_write_data),
      .fe_reg_done           (fe_reg_done),
      .fe_reg_error          (fe_reg_error),
      .fe_reg_read_data      (fe_reg_read_data),
      .loop_reg_done         (loop_reg_done),
      .loop_reg_error        (loop_reg_error),
      .loop_reg_read_data    (loop_reg_read_data),
      .sym_reg_done          (sym_reg_done),
      .sym_reg_error         (sym_reg_error),
      .sym_reg_read_data     (sym_reg_read_data),
      .acq_reg_done          (acq_reg_done),
      .acq_reg_error         (acq_reg_error),
      .acq_reg_read_data     (acq_reg_read_data),
      .time_reg_done         (time_reg_done),
      .time_reg_error        (time_reg_error),
      .time_reg_read_data    (time_reg_read_data),
      .table_reg_done        (table_reg_done),
      .table_reg_error       (table_reg_error),
      .table_reg_read_data   (table_reg_read_data)
  );

  // GLOBAL, FRONT-END AND PROFILE REGISTERS
  wire [95:0] regs_cmd_arguments;
  wire        regs_commit_event;
  wire        regs_dump_drop_event;
  wire [ 2:0] intake_drop;

  ml_host_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_access_valid_s2  (host_access_valid_s2),
      .host_access_write_s2  (host_access_write_s2),
      .host_select_global_s2 (host_select_global_s2),
      .host_select_fe_s2     (host_select_fe_s2),
      .host_select_profile_s2(host_select_profile_s2),
      .host_access_address_s2(host_access_address_s2),
      .host_access_data_s2   (host_access_data_s2),
      .regs_read_data_s3     (regs_read_data_s3),
      .regs_error_s3         (regs_error_s3),
      .fe_block              (fe_block),
      .fe_block_boundary     (fe_block_boundary),
      .fe_running            (fe_running),
      .fe_start_index        (fe_start_index),
      .fe_gap_count          (fe_gap_count),
      .fe_slip_count         (fe_slip_count),
      .fe_restart_count      (fe_restart_count),
      .sched_pass_start      (sched_pass_start),
      .sched_cmd_status      (sched_cmd_status),
      .sched_reject_count    (sched_reject_count),
      .sched_overrun_count   (sched_overrun_count),
      .sched_stale_count     (sched_stale_count),
      .intake_drop           (intake_drop),
      .unit_stale_event      ({sym_stale_event, loop_stale_event}),
      .regs_cmd_arguments    (regs_cmd_arguments),
      .regs_commit_event     (regs_commit_event),
      .regs_dump_drop_event  (regs_dump_drop_event),
      .cfg_apply             (cfg_apply),
      .cfg_dc_enable         (cfg_dc_enable),
      .cfg_dc_shift          (cfg_dc_shift),
      .cfg_gain              (cfg_gain),
      .profile_bus           (profile_bus)
  );

  // CHANNEL WINDOWS
  ml_host_channel u_channel (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_access_valid_s2  (host_access_valid_s2),
      .host_access_write_s2  (host_access_write_s2),
      .host_select_channel_s2(host_select_channel_s2),
      .host_access_address_s2(host_access_address_s2),
      .host_access_data_s2   (host_access_data_s2),
      .regs_cmd_arguments    (regs_cmd_arguments),
      .channel_done          (channel_done),
      .channel_error         (channel_error),
      .channel_read_data     (channel_read_data),
      .host_cmd_valid        (host_cmd_valid),
      .host_cmd_ready        (host_cmd_ready),
      .host_cmd_data         (host_cmd_data),
      .host_result_valid     (host_result_valid),
      .host_result_data      (host_result_data),
      .status_channel        (status_channel),
      .status_word           (status_word)
  );

  // INTAKES
  // Queues 0 to 2 take the bands' dumps for the dump ring. Queues 3 and 4
  // take the measurement and acquisition records, and queues 5 and 6 the
  // loop processor's and the symbol path's records for the dump ring.
  wire [    QUEUES-1:0] queue_valid;
  wire [  2*QUEUES-1:0] queue_beat;
  wire [128*QUEUES-1:0] queue_data;
  wire [    QUEUES-1:0] queue_keep;
  wire [    QUEUES-1:0] queue_drop;
  wire [    QUEUES-1:0] queue_ready;
  wire [    QUEUES-1:0] queue_available;
  wire [    QUEUES-1:0] queue_settled;
  wire [    QUEUES-1:0] queue_admit;
  wire [    QUEUES-1:0] queue_discard;
  wire [    QUEUES-1:0] queue_read;
  wire [           1:0] queue_read_beat;
  wire                  queue_read_last;
  wire [128*QUEUES-1:0] queue_read_data;

  assign queue_valid = {
    sym_record_valid, loop_record_valid, acq_record_valid, meas_record_valid, dump_valid
  };
  assign queue_beat = {
    sym_record_beat, loop_record_beat, acq_record_beat, meas_record_beat, dump_beat
  };
  assign queue_data = {
    sym_record_data, loop_record_data, acq_record_data, meas_record_data, dump_data
  };
  assign queue_keep = {4'b1111, dump_raw_log};
  assign intake_drop = queue_drop[ML_BANDS-1:0];
  assign meas_record_ready = queue_ready[QUEUE_MEASUREMENT];
  assign acq_record_ready = queue_ready[QUEUE_ACQUISITION];
  assign loop_record_ready = queue_ready[QUEUE_LOOP];
  assign sym_record_ready = queue_ready[QUEUE_SYMBOL];

  genvar queue;
  generate
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin : g_intake
      ml_host_intake #(
          .RECORDS(INTAKE_RECORDS)
      ) u_intake (
          .clk             (clk),
          .rst_n           (rst_n),
          .intake_valid    (queue_valid[queue]),
          .intake_beat     (queue_beat[queue*2+:2]),
          .intake_data     (queue_data[queue*128+:128]),
          .intake_keep     (queue_keep[queue]),
          .intake_drop     (queue_drop[queue]),
          .intake_ready    (queue_ready[queue]),
          .intake_available(queue_available[queue]),
          .intake_settled  (queue_settled[queue]),
          .intake_admit    (queue_admit[queue]),
          .intake_discard  (queue_discard[queue]),
          .intake_read     (queue_read[queue]),
          .intake_read_beat(queue_read_beat),
          .intake_read_last(queue_read_last),
          .intake_read_data(queue_read_data[queue*128+:128])
      );
    end
  endgenerate

  // RINGS
  wire [2:0] ring_open;
  wire [2:0] ring_room;
  wire [47:0] ring_alloc;
  wire [77:0] ring_base;
  wire [2:0] ring_admit;
  wire [2:0] ring_refuse;
  wire [ML_RINGS*RING_DROP_INTAKES-1:0] ring_intake_drop;
  wire [2:0] ring_response_valid;
  wire [1:0] ring_response_code;
  wire [2:0] ring_mark_event;
  wire [2:0] ring_error_event;
  wire [2:0] ring_drop_event;

  // The dump ring's intake drops are counted in DUMP_DROPS for the bands, and
  // as ring drops for the loop processor and the symbol path. Those two can
  // drop in the same cycle, so each keeps its own flag and both are counted.
  assign ring_intake_drop = {
    1'b0,
    queue_drop[QUEUE_ACQUISITION],
    1'b0,
    queue_drop[QUEUE_MEASUREMENT],
    queue_drop[QUEUE_SYMBOL],
    queue_drop[QUEUE_LOOP]
  };

  genvar ring;
  generate
    for (ring = 0; ring < ML_RINGS; ring = ring + 1) begin : g_ring
      ml_host_ring u_ring (
          .clk                   (clk),
          .rst_n                 (rst_n),
          .host_access_valid_s2  (host_access_valid_s2),
          .host_access_write_s2  (host_access_write_s2),
          .host_select_ring_s2   (host_select_ring_s2[ring]),
          .host_access_address_s2(host_access_address_s2),
          .host_access_data_s2   (host_access_data_s2),
          .ring_read_data_s3     (ring_read_data_s3[ring*32+:32]),
          .ring_error_s3         (ring_error_s3[ring]),
          .ring_open             (ring_open[ring]),
          .ring_room             (ring_room[ring]),
          .ring_alloc            (ring_alloc[ring*16+:16]),
          .ring_base             (ring_base[ring*26+:26]),
          .ring_admit            (ring_admit[ring]),
          .ring_refuse           (ring_refuse[ring]),
          .ring_intake_drop      (ring_intake_drop[ring*RING_DROP_INTAKES+:RING_DROP_INTAKES]),
          .ring_response_valid   (ring_response_valid[ring]),
          .ring_response_code    (ring_response_code),
          .ring_mark_event       (ring_mark_event[ring]),
          .ring_error_event      (ring_error_event[ring]),
          .ring_drop_event       (ring_drop_event[ring])
      );
    end
  endgenerate

  // MANAGER
  ml_host_axim u_axim (
      .clk                (clk),
      .rst_n              (rst_n),
      .queue_available    (queue_available),
      .queue_settled      (queue_settled),
      .queue_admit        (queue_admit),
      .queue_discard      (queue_discard),
      .queue_read         (queue_read),
      .queue_read_beat    (queue_read_beat),
      .queue_read_last    (queue_read_last),
      .queue_read_data    (queue_read_data),
      .ring_open          (ring_open),
      .ring_room          (ring_room),
      .ring_alloc         (ring_alloc),
      .ring_base          (ring_base),
      .ring_admit         (ring_admit),
      .ring_refuse        (ring_refuse),
      .ring_response_valid(ring_response_valid),
      .ring_response_code (ring_response_code),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp)
  );

  // INTERRUPTS
  wire [IRQ_BITS-1:0] irq_event;

  assign irq_event[IRQ_RING_MARK_LSB+:ML_RINGS] = ring_mark_event;
  assign irq_event[IRQ_RING_ERROR_LSB+:ML_RINGS] = ring_error_event;
  assign irq_event[IRQ_RING_DROP_LSB+:ML_RINGS] = ring_drop_event;
  assign irq_event[IRQ_OVERRUN_LSB+:ML_BANDS] = sched_overrun_event;
  assign irq_event[IRQ_REJECT_LSB+:ML_BANDS] = sched_reject_event;
  assign irq_event[IRQ_COMMIT_BIT] = regs_commit_event;
  assign irq_event[IRQ_DUMP_DROP_BIT] = regs_dump_drop_event;
  assign irq_event[IRQ_STREAM_BIT] = fe_stream_event;
  assign irq_event[IRQ_LOOP_LSB+:3] = loop_irq_event;
  assign irq_event[IRQ_ACQ_LSB+:2] = acq_irq_event;
  assign irq_event[IRQ_SYMBOL_LSB+:2] = sym_irq_event;
  assign irq_event[IRQ_TIME_LSB+:2] = time_irq_event;
  assign irq_event[IRQ_FE_LSB+:ML_BANDS] = fe_irq_event;
  assign irq_event[IRQ_ENTRY_LATE_BIT] = |sched_entry_late_event;

  ml_host_irq u_irq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_access_valid_s2  (host_access_valid_s2),
      .host_access_write_s2  (host_access_write_s2),
      .host_select_global_s2 (host_select_global_s2),
      .host_access_address_s2(host_access_address_s2),
      .host_access_data_s2   (host_access_data_s2),
      .irq_read_data_s3      (irq_read_data_s3),
      .irq_event             (irq_event),
      .irq                   (irq)
  );

endmodule
