// Triple-band GPS baseband top level.
module ml_baseband (
    // CLOCKS AND RESETS
    input  wire         clk_core,
    input  wire         rst_core_n,
    input  wire         clk_sample,
    input  wire         rst_sample_n,
    // RF SAMPLES
    input  wire [  3:0] rf_l1_i,
    input  wire [  3:0] rf_l1_q,
    input  wire [  3:0] rf_l2_i,
    input  wire [  3:0] rf_l2_q,
    input  wire [  3:0] rf_l5_i,
    input  wire [  3:0] rf_l5_q,
    // AXI4-LITE SUBORDINATE
    input  wire         s_axil_awvalid,
    output wire         s_axil_awready,
    input  wire [ 15:0] s_axil_awaddr,
    input  wire [  2:0] s_axil_awprot,
    input  wire         s_axil_wvalid,
    output wire         s_axil_wready,
    input  wire [ 31:0] s_axil_wdata,
    input  wire [  3:0] s_axil_wstrb,
    output wire         s_axil_bvalid,
    input  wire         s_axil_bready,
    output wire [  1:0] s_axil_bresp,
    input  wire         s_axil_arvalid,
    output wire         s_axil_arready,
    input  wire [ 15:0] s_axil_araddr,
    input  wire [  2:0] s_axil_arprot,
    output wire         s_axil_rvalid,
    input  wire         s_axil_rready,
    output wire [ 31:0] s_axil_rdata,
    output wire [  1:0] s_axil_rresp,
    // AXI4 MANAGER, WRITE ONLY
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [  1:0] m_axi_awid,
    output wire [ 31:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    input  wire [  1:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    // MISCELLANEOUS
    output wire         irq,
    output wire         pps,
    input  wire         event_in
);

  `include "ml_sizes.vh"
  `include "ml_cmd.vh"
  `include "ml_profile.vh"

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
  wire [                ML_BANDS-1:0] cfg_dc_enable;
  wire [              ML_BANDS*4-1:0] cfg_dc_shift;
  wire [              ML_BANDS*8-1:0] cfg_gain;
  wire [          ProfileBusBits-1:0] profile_bus;
  wire [                ML_BANDS-1:0] host_cmd_valid;
  wire [                ML_BANDS-1:0] host_cmd_ready;
  wire [       ML_BANDS*CMD_BITS-1:0] host_cmd_data;
  wire [                ML_BANDS-1:0] host_result_valid;
  wire [    ML_BANDS*RESULT_BITS-1:0] host_result_data;
  wire [ML_BANDS*ML_CHANNEL_BITS-1:0] status_channel;
  wire [             ML_BANDS*32-1:0] status_word;
  wire [             ML_BANDS*32-1:0] sched_cmd_status;
  wire [             ML_BANDS*32-1:0] sched_reject_count;
  wire [             ML_BANDS*32-1:0] sched_overrun_count;
  wire [             ML_BANDS*32-1:0] sched_stale_count;
  wire [                ML_BANDS-1:0] sched_reject_event;
  wire [                ML_BANDS-1:0] sched_overrun_event;
  wire [                ML_BANDS-1:0] sched_pass_start;
  wire [                ML_BANDS-1:0] dump_valid;
  wire [              ML_BANDS*2-1:0] dump_beat;
  wire [   ML_BANDS*ML_BEAT_BITS-1:0] dump_data;
  wire [                ML_BANDS-1:0] dump_raw_log;
  wire [                ML_BANDS-1:0] loop_cmd_ready;
  wire [                ML_BANDS-1:0] loop_result_valid;
  wire [    ML_BANDS*RESULT_BITS-1:0] loop_result_data;

  // BANDS
  genvar band;
  generate
    for (band = 0; band < ML_BANDS; band = band + 1) begin : g_band
      ml_band #(
          .BAND(band)
      ) u_band (
          .clk                (clk_core),
          .rst_n              (rst_n),
          .fe_slot_phase      (fe_slot_phase),
          .fe_input_valid     (fe_input_valid),
          .fe_input_sample    (fe_input_data[band*ML_SAMPLE_BITS+:ML_SAMPLE_BITS]),
          .fe_input_gap       (fe_input_gap),
          .fe_input_index     (fe_input_index),
          .cfg_dc_enable      (cfg_dc_enable[band]),
          .cfg_dc_shift       (cfg_dc_shift[band*4+:4]),
          .cfg_gain           (cfg_gain[band*8+:8]),
          .profile_bus        (profile_bus),
          .host_cmd_valid     (host_cmd_valid[band]),
          .host_cmd_ready     (host_cmd_ready[band]),
          .host_cmd_data      (host_cmd_data[band*CMD_BITS+:CMD_BITS]),
          .host_result_valid  (host_result_valid[band]),
          .host_result_data   (host_result_data[band*RESULT_BITS+:RESULT_BITS]),
          .loop_cmd_valid     (1'b0),
          .loop_cmd_ready     (loop_cmd_ready[band]),
          .loop_cmd_data      ({CMD_BITS{1'b0}}),
          .loop_result_valid  (loop_result_valid[band]),
          .loop_result_data   (loop_result_data[band*RESULT_BITS+:RESULT_BITS]),
          .status_channel     (status_channel[band*ML_CHANNEL_BITS+:ML_CHANNEL_BITS]),
          .status_word        (status_word[band*32+:32]),
          .sched_cmd_status   (sched_cmd_status[band*32+:32]),
          .sched_reject_count (sched_reject_count[band*32+:32]),
          .sched_overrun_count(sched_overrun_count[band*32+:32]),
          .sched_stale_count  (sched_stale_count[band*32+:32]),
          .sched_reject_event (sched_reject_event[band]),
          .sched_overrun_event(sched_overrun_event[band]),
          .sched_pass_start   (sched_pass_start[band]),
          .dump_valid         (dump_valid[band]),
          .dump_beat          (dump_beat[band*2+:2]),
          .dump_data          (dump_data[band*ML_BEAT_BITS+:ML_BEAT_BITS]),
          .dump_raw_log       (dump_raw_log[band])
      );
    end
  endgenerate

  // HOST INTERFACE
  ml_host u_host (
      .clk                (clk_core),
      .rst_n              (rst_n),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (s_axil_awprot),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (s_axil_arprot),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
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
      .m_axi_bresp        (m_axi_bresp),
      .irq                (irq),
      .fe_block           (fe_block),
      .fe_block_boundary  (fe_block_boundary),
      .fe_running         (fe_running),
      .fe_start_index     (fe_start_index),
      .fe_gap_count       (fe_gap_count),
      .fe_slip_count      (fe_slip_count),
      .fe_restart_count   (fe_restart_count),
      .fe_stream_event    (fe_stream_event),
      .cfg_dc_enable      (cfg_dc_enable),
      .cfg_dc_shift       (cfg_dc_shift),
      .cfg_gain           (cfg_gain),
      .profile_bus        (profile_bus),
      .sched_pass_start   (sched_pass_start[ML_BAND_L1]),
      .host_cmd_valid     (host_cmd_valid),
      .host_cmd_ready     (host_cmd_ready),
      .host_cmd_data      (host_cmd_data),
      .host_result_valid  (host_result_valid),
      .host_result_data   (host_result_data),
      .status_channel     (status_channel),
      .status_word        (status_word),
      .sched_cmd_status   (sched_cmd_status),
      .sched_reject_count (sched_reject_count),
      .sched_overrun_count(sched_overrun_count),
      .sched_stale_count  (sched_stale_count),
      .sched_reject_event (sched_reject_event),
      .sched_overrun_event(sched_overrun_event),
      .dump_valid         (dump_valid),
      .dump_beat          (dump_beat),
      .dump_data          (dump_data),
      .dump_raw_log       (dump_raw_log),
      .meas_record_valid  (1'b0),
      .meas_record_beat   (2'd0),
      .meas_record_data   ({ML_BEAT_BITS{1'b0}}),
      .acq_record_valid   (1'b0),
      .acq_record_beat    (2'd0),
      .acq_record_data    ({ML_BEAT_BITS{1'b0}})
  );

  // UNITS NOT BUILT
  assign pps = 1'b0;

endmodule
