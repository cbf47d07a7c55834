// Triple-band GPS baseband top level.
module ml_baseband (
    clk_core,
    rst_core_n,
    clk_sample,
    rst_sample_n,
    rf_l1_i,
    rf_l1_q,
    rf_l2_i,
    rf_l2_q,
    rf_l5_i,
    rf_l5_q,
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
    pps,
    event_in
);

  `include "ml_sizes.vh"
  `include "ml_cmd.vh"
  `include "ml_profile.vh"

  // CLOCKS AND RESETS
  input wire clk_core;
  input wire rst_core_n;
  input wire clk_sample;
  input wire rst_sample_n;

  // RF SAMPLES
  input wire [ML_RF_BITS-1:0] rf_l1_i;
  input wire [ML_RF_BITS-1:0] rf_l1_q;
  input wire [ML_RF_BITS-1:0] rf_l2_i;
  input wire [ML_RF_BITS-1:0] rf_l2_q;
  input wire [ML_RF_BITS-1:0] rf_l5_i;
  input wire [ML_RF_BITS-1:0] rf_l5_q;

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

  // AXI4 MANAGER, WRITE ONLY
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

  // MISCELLANEOUS
  output wire irq;
  output wire pps;
  input wire event_in;

  localparam integer ProfileBusBits = ML_PROFILES * PBUS_BITS;

  // CORE RESET
  wire rst_n;

  ml_reset_sync u_core_reset (
      .clk        (clk_core),
      .rst_async_n(rst_core_n),
      .rst_sync_n (rst_n)
  );

  // SHARED INPUT STAGE
  wire [     ML_SLOT_PHASE_BITS-1:0] fe_slot_phase;
  wire                               fe_input_valid;
  wire [ML_BANDS*ML_SAMPLE_BITS-1:0] fe_input_data;
  wire                               fe_input_gap;
  wire [          ML_INDEX_BITS-1:0] fe_input_index;
  wire [          ML_INDEX_BITS-1:0] fe_block;
  wire                               fe_block_boundary;
  wire                               fe_running;
  wire [          ML_INDEX_BITS-1:0] fe_start_index;
  wire [                       31:0] fe_gap_count;
  wire [                       31:0] fe_slip_count;
  wire [                       31:0] fe_restart_count;
  wire                               fe_stream_event;

  ml_fe_input u_fe_input (
      .clk_sample       (clk_sample),
      .rst_sample_n     (rst_sample_n),
      .clk              (clk_core),
      .rst_n            (rst_n),
      .rst_core_n       (rst_core_n),
      .rf_l1_i          (rf_l1_i),
      .rf_l1_q          (rf_l1_q),
      .rf_l2_i          (rf_l2_i),
      .rf_l2_q          (rf_l2_q),
      .rf_l5_i          (rf_l5_i),
      .rf_l5_q          (rf_l5_q),
      .fe_slot_phase    (fe_slot_phase),
      .fe_input_valid   (fe_input_valid),
      .fe_input_data    (fe_input_data),
      .fe_input_gap     (fe_input_gap),
      .fe_input_index   (fe_input_index),
      .fe_block         (fe_block),
      .fe_block_boundary(fe_block_boundary),
      .fe_running       (fe_running),
      .fe_start_index   (fe_start_index),
      .fe_gap_count     (fe_gap_count),
      .fe_slip_count    (fe_slip_count),
      .fe_restart_count (fe_restart_count),
      .fe_stream_event  (fe_stream_event)
  );

  // HOST-SIDE BAND BUSES, BAND B AT SLICE B
  wire [                   ML_BANDS-1:0] cfg_dc_enable;
  wire [                 ML_BANDS*4-1:0] cfg_dc_shift;
  wire [                 ML_BANDS*8-1:0] cfg_gain;
  wire [             ProfileBusBits-1:0] profile_bus;
  wire                                   cfg_apply;
  wire [                   ML_BANDS-1:0] host_cmd_valid;
  wire [                   ML_BANDS-1:0] host_cmd_ready;
  wire [          ML_BANDS*CMD_BITS-1:0] host_cmd_data;
  wire [                   ML_BANDS-1:0] host_result_valid;
  wire [       ML_BANDS*RESULT_BITS-1:0] host_result_data;
  wire [   ML_BANDS*ML_CHANNEL_BITS-1:0] status_channel;
  wire [                ML_BANDS*32-1:0] status_word;
  wire [                ML_BANDS*32-1:0] sched_cmd_status;
  wire [                ML_BANDS*32-1:0] sched_reject_count;
  wire [                ML_BANDS*32-1:0] sched_overrun_count;
  wire [                ML_BANDS*32-1:0] sched_stale_count;
  wire [                   ML_BANDS-1:0] sched_reject_event;
  wire [                   ML_BANDS-1:0] sched_overrun_event;
  wire [                   ML_BANDS-1:0] sched_entry_late_event;
  wire [                   ML_BANDS-1:0] sched_pass_start;
  wire [                   ML_BANDS-1:0] dump_valid;
  wire [                 ML_BANDS*2-1:0] dump_beat;
  wire [      ML_BANDS*ML_BEAT_BITS-1:0] dump_data;
  wire [                   ML_BANDS-1:0] dump_raw_log;

  // LOOP-SIDE BAND BUSES
  wire [                   ML_BANDS-1:0] loop_cmd_valid;
  wire [                   ML_BANDS-1:0] loop_cmd_ready;
  wire [          ML_BANDS*CMD_BITS-1:0] loop_cmd_data;
  wire [                   ML_BANDS-1:0] loop_result_valid;
  wire [       ML_BANDS*RESULT_BITS-1:0] loop_result_data;
  wire [                   ML_BANDS-1:0] chan_event_valid;
  wire [   ML_BANDS*ML_CHANNEL_BITS-1:0] chan_event_channel;
  wire [ML_BANDS*ML_GENERATION_BITS-1:0] chan_event_generation;

  // SAMPLE STREAMS FOR ACQUISITION
  wire [                   ML_BANDS-1:0] track_valid;
  wire [    ML_BANDS*ML_SAMPLE_BITS-1:0] track_sample;
  wire [     ML_BANDS*ML_INDEX_BITS-1:0] track_index;
  wire [                   ML_BANDS-1:0] acq_valid;
  wire [    ML_BANDS*ML_SAMPLE_BITS-1:0] acq_sample;
  wire [     ML_BANDS*ML_INDEX_BITS-1:0] acq_index;

  // MEASUREMENT LATCH
  wire                                   latch_armed;
  wire [              ML_INDEX_BITS-1:0] latch_block;
  wire [       ML_BLOCK_SAMPLE_BITS-1:0] latch_position;
  wire [                   ML_BANDS-1:0] capture_valid;
  wire [   ML_BANDS*ML_CHANNEL_BITS-1:0] capture_channel;
  wire [ML_BANDS*ML_GENERATION_BITS-1:0] capture_generation;
  wire [      ML_BANDS*CAPTURE_BITS-1:0] capture_data;

  // UNIT REGISTER BUS
  wire [                   ML_BANDS-1:0] fe_reg_request;
  wire                                   loop_reg_request;
  wire                                   sym_reg_request;
  wire                                   acq_reg_request;
  wire                                   time_reg_request;
  wire                                   table_reg_request;
  wire                                   table_reg_done;
  wire                                   table_reg_error;
  wire [          ML_AXIL_DATA_BITS-1:0] table_reg_read_data;
  wire                                   ureg_write;
  wire [          ML_AXIL_ADDR_BITS-1:0] ureg_address;
  wire [          ML_AXIL_DATA_BITS-1:0] ureg_write_data;
  wire [                   ML_BANDS-1:0] fe_reg_done;
  wire [                   ML_BANDS-1:0] fe_reg_error;
  wire [ ML_BANDS*ML_AXIL_DATA_BITS-1:0] fe_reg_read_data;
  wire                                   loop_reg_done;
  wire                                   loop_reg_error;
  wire [          ML_AXIL_DATA_BITS-1:0] loop_reg_read_data;
  wire                                   sym_reg_done;
  wire                                   sym_reg_error;
  wire [          ML_AXIL_DATA_BITS-1:0] sym_reg_read_data;
  wire                                   acq_reg_done;
  wire                                   acq_reg_error;
  wire [          ML_AXIL_DATA_BITS-1:0] acq_reg_read_data;
  wire                                   time_reg_done;
  wire                                   time_reg_error;
  wire [          ML_AXIL_DATA_BITS-1:0] time_reg_read_data;
  wire [                   ML_BANDS-1:0] band_table_request;
  wire [                   ML_BANDS-1:0] band_table_done;
  wire [                   ML_BANDS-1:0] band_table_error;
  wire [ ML_BANDS*ML_AXIL_DATA_BITS-1:0] band_table_read_data;

  // UNIT EVENTS
  wire [                   ML_BANDS-1:0] fe_irq_event;
  wire [                            2:0] loop_irq_event;
  wire [                            1:0] acq_irq_event;
  wire [                            1:0] sym_irq_event;
  wire [                            1:0] time_irq_event;
  wire                                   loop_stale_event;
  wire                                   sym_stale_event;

  // UNIT LINKS
  wire                                   loop_job_valid;
  wire                                   loop_job_ready;
  wire [            ML_ACQ_JOB_BITS-1:0] loop_job_data;
  wire                                   acq_loop_valid;
  wire [         ML_ACQ_RESULT_BITS-1:0] acq_loop_data;
  wire                                   soft_valid;
  wire                                   soft_ready;
  wire [                  SOFT_BITS-1:0] soft_data;

  // RECORD SOURCES
  wire                                   loop_record_valid;
  wire [                            1:0] loop_record_beat;
  wire [               ML_BEAT_BITS-1:0] loop_record_data;
  wire                                   loop_record_ready;
  wire                                   sym_record_valid;
  wire [                            1:0] sym_record_beat;
  wire [               ML_BEAT_BITS-1:0] sym_record_data;
  wire                                   sym_record_ready;
  wire                                   meas_record_valid;
  wire [                            1:0] meas_record_beat;
  wire [               ML_BEAT_BITS-1:0] meas_record_data;
  wire                                   meas_record_ready;
  wire                                   acq_record_valid;
  wire [                            1:0] acq_record_beat;
  wire [               ML_BEAT_BITS-1:0] acq_record_data;
  wire                                   acq_record_ready;

  // CODE TABLE
  // Only the L1 band holds the table. The other bands answer their tied
  // request with an error, which nothing reads.
  assign band_table_request = {{(ML_BANDS - 1) {1'b0}}, table_reg_request};
  assign table_reg_done = band_table_done[ML_BAND_L1];
  assign table_reg_error = band_table_error[ML_BAND_L1];
  assign table_reg_read_data = band_table_read_data[0+:ML_AXIL_DATA_BITS];
  wire unused_table_answers = ^{
    band_table_done[ML_BANDS-1:1],
    band_table_error[ML_BANDS-1:1],
    band_table_read_data[ML_BANDS*ML_AXIL_DATA_BITS-1:ML_AXIL_DATA_BITS]
  };

  // BANDS
  genvar band;
  generate
    for (band = 0; band < ML_BANDS; band = band + 1) begin : g_band
      ml_band #(
          .BAND(band)
      ) u_band (
          .clk(clk_core),
          .rst_n(rst_n),
          .fe_slot_phase(fe_slot_phase),
          .fe_input_valid(fe_input_valid),
          .fe_input_sample(fe_input_data[band*ML_SAMPLE_BITS+:ML_SAMPLE_BITS]),
          .fe_input_gap(fe_input_gap),
          .fe_input_index(fe_input_index),
          .cfg_dc_enable(cfg_dc_enable[band]),
          .cfg_dc_shift(cfg_dc_shift[band*4+:4]),
          .cfg_gain(cfg_gain[band*8+:8]),
          .profile_bus(profile_bus),
          .cfg_apply(cfg_apply),
          .fe_reg_request(fe_reg_request[band]),
          .ureg_write(ureg_write),
          .ureg_address(ureg_address),
          .ureg_write_data(ureg_write_data),
          .fe_reg_done(fe_reg_done[band]),
          .fe_reg_error(fe_reg_error[band]),
          .fe_reg_read_data(fe_reg_read_data[band*ML_AXIL_DATA_BITS+:ML_AXIL_DATA_BITS]),
          .fe_irq_event(fe_irq_event[band]),
          .table_reg_request(band_table_request[band]),
          .table_reg_done(band_table_done[band]),
          .table_reg_error(band_table_error[band]),
          .table_reg_read_data(band_table_read_data[band*ML_AXIL_DATA_BITS+:ML_AXIL_DATA_BITS]),
          .track_valid(track_valid[band]),
          .track_sample(track_sample[band*ML_SAMPLE_BITS+:ML_SAMPLE_BITS]),
          .track_index(track_index[band*ML_INDEX_BITS+:ML_INDEX_BITS]),
          .acq_valid(acq_valid[band]),
          .acq_sample(acq_sample[band*ML_SAMPLE_BITS+:ML_SAMPLE_BITS]),
          .acq_index(acq_index[band*ML_INDEX_BITS+:ML_INDEX_BITS]),
          .host_cmd_valid(host_cmd_valid[band]),
          .host_cmd_ready(host_cmd_ready[band]),
          .host_cmd_data(host_cmd_data[band*CMD_BITS+:CMD_BITS]),
          .host_result_valid(host_result_valid[band]),
          .host_result_data(host_result_data[band*RESULT_BITS+:RESULT_BITS]),
          .loop_cmd_valid(loop_cmd_valid[band]),
          .loop_cmd_ready(loop_cmd_ready[band]),
          .loop_cmd_data(loop_cmd_data[band*CMD_BITS+:CMD_BITS]),
          .loop_result_valid(loop_result_valid[band]),
          .loop_result_data(loop_result_data[band*RESULT_BITS+:RESULT_BITS]),
          .status_channel(status_channel[band*ML_CHANNEL_BITS+:ML_CHANNEL_BITS]),
          .status_word(status_word[band*32+:32]),
          .sched_cmd_status(sched_cmd_status[band*32+:32]),
          .sched_reject_count(sched_reject_count[band*32+:32]),
          .sched_overrun_count(sched_overrun_count[band*32+:32]),
          .sched_stale_count(sched_stale_count[band*32+:32]),
          .sched_reject_event(sched_reject_event[band]),
          .sched_overrun_event(sched_overrun_event[band]),
          .sched_entry_late_event(sched_entry_late_event[band]),
          .sched_pass_start(sched_pass_start[band]),
          .chan_event_valid(chan_event_valid[band]),
          .chan_event_channel(chan_event_channel[band*ML_CHANNEL_BITS+:ML_CHANNEL_BITS]),
          .chan_event_generation(chan_event_generation[band*ML_GENERATION_BITS+:ML_GENERATION_BITS]),
          .dump_valid(dump_valid[band]),
          .dump_beat(dump_beat[band*2+:2]),
          .dump_data(dump_data[band*ML_BEAT_BITS+:ML_BEAT_BITS]),
          .dump_raw_log(dump_raw_log[band]),
          .latch_armed(latch_armed),
          .latch_block(latch_block),
          .latch_position(latch_position),
          .capture_valid(capture_valid[band]),
          .capture_channel(capture_channel[band*ML_CHANNEL_BITS+:ML_CHANNEL_BITS]),
          .capture_generation(capture_generation[band*ML_GENERATION_BITS+:ML_GENERATION_BITS]),
          .capture_data(capture_data[band*CAPTURE_BITS+:CAPTURE_BITS])
      );
    end
  endgenerate

  // LOOP PROCESSOR
  ml_loop u_loop (
      .clk                  (clk_core),
      .rst_n                (rst_n),
      .loop_reg_request     (loop_reg_request),
      .ureg_write           (ureg_write),
      .ureg_address         (ureg_address),
      .ureg_write_data      (ureg_write_data),
      .loop_reg_done        (loop_reg_done),
      .loop_reg_error       (loop_reg_error),
      .loop_reg_read_data   (loop_reg_read_data),
      .dump_valid           (dump_valid),
      .dump_beat            (dump_beat),
      .dump_data            (dump_data),
      .chan_event_valid     (chan_event_valid),
      .chan_event_channel   (chan_event_channel),
      .chan_event_generation(chan_event_generation),
      .loop_cmd_valid       (loop_cmd_valid),
      .loop_cmd_ready       (loop_cmd_ready),
      .loop_cmd_data        (loop_cmd_data),
      .loop_result_valid    (loop_result_valid),
      .loop_result_data     (loop_result_data),
      .loop_job_valid       (loop_job_valid),
      .loop_job_ready       (loop_job_ready),
      .loop_job_data        (loop_job_data),
      .acq_loop_valid       (acq_loop_valid),
      .acq_loop_data        (acq_loop_data),
      .soft_valid           (soft_valid),
      .soft_ready           (soft_ready),
      .soft_data            (soft_data),
      .loop_record_valid    (loop_record_valid),
      .loop_record_beat     (loop_record_beat),
      .loop_record_data     (loop_record_data),
      .loop_record_ready    (loop_record_ready),
      .loop_irq_event       (loop_irq_event),
      .loop_stale_event     (loop_stale_event)
  );

  // ACQUISITION
  ml_acq u_acq (
      .clk              (clk_core),
      .rst_n            (rst_n),
      .acq_reg_request  (acq_reg_request),
      .ureg_write       (ureg_write),
      .ureg_address     (ureg_address),
      .ureg_write_data  (ureg_write_data),
      .acq_reg_done     (acq_reg_done),
      .acq_reg_error    (acq_reg_error),
      .acq_reg_read_data(acq_reg_read_data),
      .profile_bus      (profile_bus),
      .track_valid      (track_valid),
      .track_sample     (track_sample),
      .track_index      (track_index),
      .acq_valid        (acq_valid),
      .acq_sample       (acq_sample),
      .acq_index        (acq_index),
      .loop_job_valid   (loop_job_valid),
      .loop_job_ready   (loop_job_ready),
      .loop_job_data    (loop_job_data),
      .acq_loop_valid   (acq_loop_valid),
      .acq_loop_data    (acq_loop_data),
      .acq_record_valid (acq_record_valid),
      .acq_record_beat  (acq_record_beat),
      .acq_record_data  (acq_record_data),
      .acq_record_ready (acq_record_ready),
      .acq_irq_event    (acq_irq_event)
  );

  // SYMBOL PATH
  ml_sym u_sym (
      .clk                  (clk_core),
      .rst_n                (rst_n),
      .sym_reg_request      (sym_reg_request),
      .ureg_write           (ureg_write),
      .ureg_address         (ureg_address),
      .ureg_write_data      (ureg_write_data),
      .sym_reg_done         (sym_reg_done),
      .sym_reg_error        (sym_reg_error),
      .sym_reg_read_data    (sym_reg_read_data),
      .soft_valid           (soft_valid),
      .soft_ready           (soft_ready),
      .soft_data            (soft_data),
      .chan_event_valid     (chan_event_valid),
      .chan_event_channel   (chan_event_channel),
      .chan_event_generation(chan_event_generation),
      .sym_record_valid     (sym_record_valid),
      .sym_record_beat      (sym_record_beat),
      .sym_record_data      (sym_record_data),
      .sym_record_ready     (sym_record_ready),
      .sym_irq_event        (sym_irq_event),
      .sym_stale_event      (sym_stale_event)
  );

  // TIME BASE
  // The time base follows the tracking stream of L1, which every band
  // produces in the same cycle.
  ml_time u_time (
      .clk               (clk_core),
      .rst_n             (rst_n),
      .time_reg_request  (time_reg_request),
      .ureg_write        (ureg_write),
      .ureg_address      (ureg_address),
      .ureg_write_data   (ureg_write_data),
      .time_reg_done     (time_reg_done),
      .time_reg_error    (time_reg_error),
      .time_reg_read_data(time_reg_read_data),
      .event_in          (event_in),
      .pps               (pps),
      .track_valid       (track_valid[ML_BAND_L1]),
      .track_index       (track_index[ML_BAND_L1*ML_INDEX_BITS+:ML_INDEX_BITS]),
      .sched_pass_start  (sched_pass_start[ML_BAND_L1]),
      .latch_armed       (latch_armed),
      .latch_block       (latch_block),
      .latch_position    (latch_position),
      .capture_valid     (capture_valid),
      .capture_channel   (capture_channel),
      .capture_generation(capture_generation),
      .capture_data      (capture_data),
      .meas_record_valid (meas_record_valid),
      .meas_record_beat  (meas_record_beat),
      .meas_record_data  (meas_record_data),
      .meas_record_ready (meas_record_ready),
      .time_irq_event    (time_irq_event)
  );

  // HOST INTERFACE
  ml_host u_host (
      .clk(clk_core),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .irq(irq),
      .fe_block(fe_block),
      .fe_block_boundary(fe_block_boundary),
      .fe_running(fe_running),
      .fe_start_index(fe_start_index),
      .fe_gap_count(fe_gap_count),
      .fe_slip_count(fe_slip_count),
      .fe_restart_count(fe_restart_count),
      .fe_stream_event(fe_stream_event),
      .cfg_dc_enable(cfg_dc_enable),
      .cfg_dc_shift(cfg_dc_shift),
      .cfg_gain(cfg_gain),
      .profile_bus(profile_bus),
      .cfg_apply(cfg_apply),
      .sched_pass_start(sched_pass_start[ML_BAND_L1]),
      .host_cmd_valid(host_cmd_valid),
      .host_cmd_ready(host_cmd_ready),
      .host_cmd_data(host_cmd_data),
      .host_result_valid(host_result_valid),
      .host_result_data(host_result_data),
      .status_channel(status_channel),
      .status_word(status_word),
      .sched_cmd_status(sched_cmd_status),
      .sched_reject_count(sched_reject_count),
      .sched_overrun_count(sched_overrun_count),
      .sched_stale_count(sched_stale_count),
      .sched_reject_event(sched_reject_event),
      .sched_overrun_event(sched_overrun_event),
      .sched_entry_late_event(sched_entry_late_event),
      .dump_valid(dump_valid),
      .dump_beat(dump_beat),
      .dump_data(dump_data),
      .dump_raw_log(dump_raw_log),
      .meas_record_valid(meas_record_valid),
      .meas_record_beat(meas_record_beat),
      .meas_record_data(meas_record_data),
      .meas_record_ready(meas_record_ready),
      .acq_record_valid(acq_record_valid),
      .acq_record_beat(acq_record_beat),
      .acq_record_data(acq_record_data),
      .acq_record_ready(acq_record_ready),
      .loop_record_valid(loop_record_valid),
      .loop_record_beat(loop_record_beat),
      .loop_record_data(loop_record_data),
      .loop_record_ready(loop_record_ready),
      .sym_record_valid(sym_record_valid),
      .sym_record_beat(sym_record_beat),
      .sym_record_data(sym_record_data),
      .sym_record_ready(sym_record_ready),
      .fe_reg_request(fe_reg_request),
      .loop_reg_request(loop_reg_request),
      .sym_reg_request(sym_reg_request),
      .acq_reg_request(acq_reg_request),
      .time_reg_request(time_reg_request),
      .table_reg_request(table_reg_request),
      .ureg_write(ureg_write),
      .ureg_address(ureg_address),
      .ureg_write_data(ureg_write_data),
      .fe_reg_done(fe_reg_done),
      .fe_reg_error(fe_reg_error),
      .fe_reg_read_data(fe_reg_read_data),
      .loop_reg_done(loop_reg_done),
      .loop_reg_error(loop_reg_error),
      .loop_reg_read_data(loop_reg_read_data),
      .sym_reg_done(sym_reg_done),
      .sym_reg_error(sym_reg_error),
      .sym_reg_read_data(sym_reg_read_data),
      .acq_reg_done(acq_reg_done),
      .acq_reg_error(acq_reg_error),
      .acq_reg_read_data(acq_reg_read_data),
      .time_reg_done(time_reg_done),
      .time_reg_error(time_reg_error),
      .time_reg_read_data(time_reg_read_data),
      .table_reg_done(table_reg_done),
      .table_reg_error(table_reg_error),
      .table_reg_read_data(table_reg_read_data),
      .fe_irq_event(fe_irq_event),
      .loop_irq_event(loop_irq_event),
      .acq_irq_event(acq_irq_event),
      .sym_irq_event(sym_irq_event),
      .time_irq_event(time_irq_event),
      .loop_stale_event(loop_stale_event),
      .sym_stale_event(sym_stale_event)
  );

endmodule
