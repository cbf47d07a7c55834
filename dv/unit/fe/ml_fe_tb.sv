// Unit test of ml_fe_input and three ml_fe on two clocks against a behavioural model.
module ml_fe_tb;

  `include "ml_sizes.vh"

  localparam int CorePeriod = 1880;
  localparam int HalfCore = CorePeriod / 2;
  localparam int EntryBits = ML_BANDS * ML_SAMPLE_BITS;
  localparam int BlockInputs = 2 * ML_BLOCK_SAMPLES;
  localparam int HistoryDepth = 16;
  localparam int Taps = 11;
  localparam int TapWeight[Taps] = '{3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3};
  localparam int GainRound = 1 << 18;
  localparam int GainShift = 19;
  localparam int TrackLatencyLimit = 2 * ML_SLOT_CYCLES;
  localparam logic [7:0] GapCode = 8'h81;

  // A write is seen by the reader once it has passed the pointer
  // synchronizer. Writes younger than SeenAfterMin core cycles at a decision
  // must not count and writes older than SeenAfterMax must.
  localparam int SeenAfterMin = 2;
  localparam int SeenAfterMax = 4;

  // A sample-domain reset is seen by the reader at core edges only. Slots that
  // end on the third core edge after rst_sample_n falls, or later, read nothing.
  localparam int FlushEdges = 3;
  localparam int SampleResets = 12;

  // DUT
  logic clk = 1'b0;
  logic clk_sample = 1'b0;
  logic rst_core_n = 1'b1;
  logic rst_sample_n = 1'b1;
  logic rst_n;
  logic [EntryBits-1:0] rf_bus;
  logic [3:0] fe_slot_phase;
  logic fe_input_valid;
  logic [EntryBits-1:0] fe_input_data;
  logic fe_input_gap;
  logic [31:0] fe_input_index;
  logic [31:0] fe_block;
  logic fe_block_boundary;
  logic fe_running;
  logic [31:0] fe_start_index;
  logic [31:0] fe_gap_count;
  logic [31:0] fe_slip_count;
  logic [31:0] fe_restart_count;
  logic fe_stream_event;
  logic [ML_BANDS-1:0] cfg_dc_enable;
  logic [3:0] cfg_dc_shift[ML_BANDS];
  logic [7:0] cfg_gain[ML_BANDS];
  logic [ML_BANDS-1:0] track_valid;
  logic [7:0] track_sample[ML_BANDS];
  logic [31:0] track_index[ML_BANDS];
  logic [ML_BANDS-1:0] fe_reg_done;
  logic [ML_BANDS-1:0] fe_reg_error;
  logic [31:0] fe_reg_read_data[ML_BANDS];
  logic [ML_BANDS-1:0] acq_valid;
  logic [7:0] acq_sample[ML_BANDS];
  logic [31:0] acq_index[ML_BANDS];
  logic [ML_BANDS-1:0] fe_irq_event;

  always #(HalfCore) clk = ~clk;

  ml_reset_sync u_core_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_core_n),
      .rst_sync_n (rst_n)
  );

  ml_fe_input u_fe_input (
      .clk_sample       (clk_sample),
      .rst_sample_n     (rst_sample_n),
      .clk              (clk),
      .rst_n            (rst_n),
      .rst_core_n       (rst_core_n),
      .rf_l1_i          (rf_bus[7:4]),
      .rf_l1_q          (rf_bus[3:0]),
      .rf_l2_i          (rf_bus[15:12]),
      .rf_l2_q          (rf_bus[11:8]),
      .rf_l5_i          (rf_bus[23:20]),
      .rf_l5_q          (rf_bus[19:16]),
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

  for (genvar band = 0; band < ML_BANDS; band++) begin : g_band
    ml_fe u_fe (
        .clk             (clk),
        .rst_n           (rst_n),
        .fe_slot_phase   (fe_slot_phase),
        .fe_input_valid  (fe_input_valid),
        .fe_input_gap    (fe_input_gap),
        .fe_input_index  (fe_input_index),
        .fe_input_sample (fe_input_data[band*ML_SAMPLE_BITS+:ML_SAMPLE_BITS]),
        .cfg_dc_enable   (cfg_dc_enable[band]),
        .cfg_dc_shift    (cfg_dc_shift[band]),
        .cfg_gain        (cfg_gain[band]),
        .track_valid     (track_valid[band]),
        .track_sample    (track_sample[band]),
        .track_index     (track_index[band]),
        .fe_reg_request  (1'b0),
        .ureg_write      (1'b0),
        .ureg_address    (16'h0000),
        .ureg_write_data (32'h0000_0000),
        .fe_reg_done     (fe_reg_done[band]),
        .fe_reg_error    (fe_reg_error[band]),
        .fe_reg_read_data(fe_reg_read_data[band]),
        .cfg_apply       (1'b0),
        .acq_valid       (acq_valid[band]),
        .acq_sample      (acq_sample[band]),
        .acq_index       (acq_index[band]),
        .fe_irq_event    (fe_irq_event[band])
    );
  end

  // ERRORS AND COVERAGE
  int errors = 0;
  int total_starts = 0;
  int total_gaps = 0;
  int total_slips = 0;
  int total_reads = 0;
  int tracked[ML_BANDS];
  int marked = 0;
  int clipped_high = 0;
  int clipped_low = 0;
  int unclipped = 0;
  int dc_off_inputs = 0;
  int boundaries = 0;
  int wrong_tracking = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR at %0t: %s", $time, what);
  endfunction

  // SAMPLE CLOCK AND RF INPUTS
  // The phase is random but kept off the core clock edges by at least 100 ps.
  // A stretched period drops one sample edge and moves the phase by a random
  // number of core cycles, and a squeezed one adds an edge. Both keep that
  // distance. Squeezes are at least three periods apart
  // so that the slips keep up with them.
  int stretch_per_mille = 0;
  int squeeze_per_mille = 0;
  int quiet_periods = 0;
  int rf_bias[2*ML_BANDS];
  longint rise_request = 0;  // time of a re-phased rising edge, 0 for none

  // Sample periods are counted in core half periods
  localparam int SlotHalves = 2 * ML_SLOT_CYCLES;

  task automatic sample_cycle(int halves);
    clk_sample = 1'b1;
    repeat (halves / 2) #(HalfCore);
    clk_sample = 1'b0;
    for (int part = 0; part < 2 * ML_BANDS; part++) begin
      int code;
      if ($urandom_range(999) == 0) rf_bias[part] = $urandom_range(8) - 4;
      code = rf_bias[part] + int'($urandom_range(8)) - 4;
      if (code > 7) code = 7;
      if (code < -8) code = -8;
      rf_bus[4*part+:4] = 4'(code);
    end
    repeat (halves - halves / 2) #(HalfCore);
  endtask

  initial begin
    rf_bus = '0;
    foreach (rf_bias[part]) rf_bias[part] = 0;
    repeat ($urandom_range(SlotHalves - 1)) #(HalfCore);
    #100;
    repeat ($urandom_range(300)) #1;
    forever begin
      int draw;
      if (rise_request != 0) begin
        if (rise_request <= $time) fail("sample edge requested in the past");
        while ($time + longint'(HalfCore) <= rise_request) #(HalfCore);
        while ($time < rise_request) #1;
        rise_request = 0;
      end
      draw = $urandom_range(999);
      if (quiet_periods > 0) begin
        quiet_periods--;
        sample_cycle(SlotHalves);
      end else if (draw < stretch_per_mille) begin
        sample_cycle(2 * SlotHalves + 2 * $urandom_range(ML_SLOT_CYCLES - 1));
      end else if (draw < stretch_per_mille + squeeze_per_mille) begin
        sample_cycle(SlotHalves / 2 - 1);
        sample_cycle(SlotHalves / 2 + 1);
        quiet_periods = 3;
      end else begin
        sample_cycle(SlotHalves);
      end
    end
  end

  // WRITE MODEL
  // The combined reset released between edges e-1 and e makes edge e+2 the
  // first write, which goes to entry 0, and the entries follow in turn.
  typedef struct {
    longint time_ps;
    logic [EntryBits-1:0] data;
    int entry;
  } write_t;

  write_t fifo_model[$];
  wire write_reset_n = rst_sample_n && rst_core_n;
  int edges_after_release = 0;
  int writes_since_reset = 0;

  always @(posedge clk_sample) begin
    if (!write_reset_n) begin
      edges_after_release = 0;
      writes_since_reset  = 0;
    end else begin
      edges_after_release++;
      if (edges_after_release >= 3) begin
        fifo_model.push_back('{time_ps: $time, data: rf_bus,
                               entry: writes_since_reset % ML_INPUT_FIFO_DEPTH});
        writes_since_reset++;
        if (fifo_model.size() > ML_INPUT_FIFO_DEPTH)
          fail("FIFO model holds more than the FIFO depth");
      end
    end
  end

  function automatic int level_before(longint time_ps);
    int level = 0;
    foreach (fifo_model[entry]) if (fifo_model[entry].time_ps < time_ps) level++;
    return level;
  endfunction

  // READER AND FRONT-END MODEL STATE
  bit exact_ratio = 1'b1;
  bit started = 1'b0;
  int starts = 0;
  int gaps = 0;
  int slips = 0;
  int start_index = 0;
  int core_cycle = -1;
  int last_slip_count = 0;
  bit event_expected = 1'b0;
  int read_entry = -1;  // entry of the latest plain read, -1 for any other decision
  logic [EntryBits-1:0] model_input;  // sample the model reads, fed to the chain model
  longint decision_time = 0;

  int dc_estimate[ML_BANDS][2];
  int y_history[ML_BANDS][2][HistoryDepth];
  bit gap_history[HistoryDepth];

  typedef struct {
    int index;
    logic [7:0] sample;
    int cycle;
  } track_t;

  track_t expected[ML_BANDS][$];
  int track_latency = -1;

  function automatic void reset_front_end_model();
    foreach (dc_estimate[band, part]) dc_estimate[band][part] = 0;
    foreach (y_history[band, part, slot]) y_history[band][part][slot] = 0;
    foreach (gap_history[slot]) gap_history[slot] = 1'b1;
    foreach (expected[band]) expected[band].delete();
  endfunction

  // A core reset empties the reader at once. A sample-domain reset empties it
  // FlushEdges core edges later, so the slots in between still read entries
  // written before the reset.
  longint flush_time = 0;
  int flush_edges = 0;

  always @(negedge write_reset_n) begin
    edges_after_release = 0;
    writes_since_reset  = 0;
    if (!rst_core_n) begin
      fifo_model.delete();
      started = 1'b0;
      flush_edges = 0;
    end else begin
      flush_time  = $time;
      flush_edges = FlushEdges;
    end
  end

  always @(posedge clk) begin
    if (flush_edges > 0) begin
      flush_edges--;
      if (flush_edges == 0) begin
        while (fifo_model.size() != 0 && fifo_model[0].time_ps < flush_time) begin
          void'(fifo_model.pop_front());
        end
        started = 1'b0;
      end
    end
  end

  always @(negedge rst_core_n) begin
    starts = 0;
    gaps = 0;
    slips = 0;
    start_index = 0;
    last_slip_count = 0;
    core_cycle = -1;
    reset_front_end_model();
  end

  // DC removal of input n for one band, I and Q
  function automatic void front_end_input(int band, int index, bit gap,
                                          logic [ML_SAMPLE_BITS-1:0] sample);
    for (int part = 0; part < 2; part++) begin
      int code;
      int level;
      int y;
      code  = part == 0 ? int'($signed(sample[7:4])) : int'($signed(sample[3:0]));
      level = 2 * code + 1;
      if (gap) begin
        y = 0;
      end else if (cfg_dc_enable[band]) begin
        int estimate = dc_estimate[band][part];
        y = 16 * level - (estimate >>> 8);
        estimate = estimate + ((4096 * level - estimate) >>> cfg_dc_shift[band]);
        dc_estimate[band][part] = (estimate <<< 8) >>> 8;
      end else begin
        y = 16 * level;
      end
      y_history[band][part][index%HistoryDepth] = y;
    end
    if (band == 0 && !cfg_dc_enable[band] && !gap) dc_off_inputs++;
  endfunction

  function automatic void front_end_output(int band, int index);
    int level[2];
    for (int part = 0; part < 2; part++) begin
      longint z = 0;
      longint scaled;
      for (int tap = 0; tap < Taps; tap++) begin
        if (index - tap >= 0)
          z += longint'(TapWeight[tap] * y_history[band][part][(index-tap)%HistoryDepth]);
      end
      scaled = (z * longint'(cfg_gain[band]) + longint'(GainRound)) >>> GainShift;
      if (scaled > longint'(ML_TRACK_LEVEL_MAX)) begin
        level[part] = ML_TRACK_LEVEL_MAX;
        if (band == 0) clipped_high++;
      end else if (scaled < -longint'(ML_TRACK_LEVEL_MAX)) begin
        level[part] = -ML_TRACK_LEVEL_MAX;
        if (band == 0) clipped_low++;
      end else begin
        level[part] = int'(scaled);
        if (band == 0) unclipped++;
      end
    end
    if (gap_history[index%HistoryDepth] || gap_history[(index-1)%HistoryDepth]) begin
      expected[band].push_back('{index: index >> 1, sample : GapCode, cycle: core_cycle});
      if (band == 0) marked++;
    end else begin
      expected[band].push_back('{index: index >> 1, sample : {4'(level[0]), 4'(level[1])},
                               cycle: core_cycle});
    end
  endfunction

  // PACING CHECK
  // The decision of slot n was taken at the core edge before this negedge.
  task automatic check_decision(int index);
    int seen_low;
    int seen_high;
    bit slipped;

    decision_time = $time - longint'(HalfCore);
    seen_low = level_before(decision_time - longint'(SeenAfterMax * CorePeriod));
    seen_high = level_before(decision_time - longint'(SeenAfterMin * CorePeriod));
    slipped = fe_slip_count != last_slip_count;
    last_slip_count = fe_slip_count;
    event_expected = 1'b0;
    read_entry = -1;
    model_input = fe_input_data;

    if (index == 0 || !started) begin
      if (fe_input_gap) begin
        if (seen_low >= ML_INPUT_FIFO_START && index != 0)
          fail("stream did not start at the start level");
      end else begin
        if (seen_high < ML_INPUT_FIFO_START)
          fail($sformatf("stream started at level %0d", seen_high));
        if (fifo_model.size() == 0) fail("start read from an empty FIFO model");
        else if (fe_input_data !== fifo_model[0].data)
          fail("first sample is not the first written");
        if (fifo_model.size() != 0) model_input = fifo_model[0].data;
        if (fifo_model.size() != 0) void'(fifo_model.pop_front());
        started = 1'b1;
        starts++;
        total_starts++;
        start_index = index;
        total_reads++;
      end
      if (slipped) fail("slip before the start");
    end else if (fe_input_gap) begin
      if (seen_low != 0) fail($sformatf("gap with %0d samples seen", seen_low));
      if (exact_ratio) fail("gap at the exact clock ratio");
      if (slipped) fail("slip counted in a gap slot");
      gaps++;
      total_gaps++;
      event_expected = 1'b1;
    end else if (slipped) begin
      if (seen_high <= ML_INPUT_FIFO_HIGH) fail($sformatf("slip at level %0d", seen_high));
      if (exact_ratio) fail("slip at the exact clock ratio");
      if (fifo_model.size() < 2) fail("slip with fewer than two samples");
      else if (fe_input_data !== fifo_model[1].data) fail("slip did not read the second sample");
      if (fifo_model.size() >= 2) model_input = fifo_model[1].data;
      if (fifo_model.size() != 0) void'(fifo_model.pop_front());
      if (fifo_model.size() != 0) void'(fifo_model.pop_front());
      slips++;
      total_slips++;
      total_reads++;
      event_expected = 1'b1;
    end else begin
      if (seen_high == 0) fail("read with nothing seen");
      if (seen_low > ML_INPUT_FIFO_HIGH) fail($sformatf("no slip at level %0d", seen_low));
      if (fifo_model.size() == 0) fail("read from an empty FIFO model");
      else if (fe_input_data !== fifo_model[0].data) begin
        fail($sformatf("read %h, expected %h of entry %0d", fe_input_data, fifo_model[0].data,
                       fifo_model[0].entry));
      end
      if (fifo_model.size() != 0) begin
        read_entry  = fifo_model[0].entry;
        model_input = fifo_model[0].data;
      end
      if (fifo_model.size() != 0) void'(fifo_model.pop_front());
      total_reads++;
    end

    if (fe_gap_count !== gaps) fail($sformatf("FE_GAPS %0d, expected %0d", fe_gap_count, gaps));
    if (fe_slip_count !== slips)
      fail($sformatf("FE_SLIPS %0d, expected %0d", fe_slip_count, slips));
    if (fe_restart_count !== starts)
      fail($sformatf("FE_RESTARTS %0d, expected %0d", fe_restart_count, starts));
    if (starts != 0 && fe_start_index !== 32'(start_index)) fail("FE_START differs");
    if (fe_running !== started) fail("fe_running differs");
  endtask

  // RESETS AIMED AT A FIFO ENTRY
  // A reset is aimed at a decision edge D and the entry read there. Its fall
  // lies after the core edge two before D, and a sample edge S lies between
  // the fall and D. Whether it hit is judged from the model at the decision.
  localparam longint CorePs = longint'(CorePeriod);
  localparam longint HalfCorePs = longint'(HalfCore);
  localparam longint SlotPeriod = longint'(ML_SLOT_CYCLES) * CorePs;
  localparam longint FallMargin = 10;
  localparam int ReleaseMargin = 20;

  bit reset_entry = 1'b0;
  bit redraw_settings = 1'b0;
  bit aim_armed = 1'b0;
  longint aim_fall = 0;
  int aim_edges = 0;
  int aim_entry = 0;
  int aim_edge = 0;
  int aim_distance = 0;
  int aimed = 0;
  int entry_hits = 0;
  int entry_hits_edge[2] = '{0, 0};
  int control_hits = 0;
  longint last_sample_edge = 0;
  longint previous_sample_edge = 0;

  always @(posedge clk_sample) begin
    previous_sample_edge = last_sample_edge;
    last_sample_edge = $time;
  end

  always @(posedge clk) if (aim_armed) aim_edges++;

  function automatic longint core_edge_distance(longint time_ps);
    longint rest = time_ps % HalfCorePs;
    return rest < HalfCorePs - rest ? rest : HalfCorePs - rest;
  endfunction

  function automatic void draw_entry_settings();
    for (int band = 0; band < ML_BANDS; band++) begin
      cfg_dc_enable[band] = 1'b1;
      cfg_dc_shift[band] = 4'($urandom_range(2));
      cfg_gain[band] = 8'($urandom_range(48, 160));
    end
    redraw_settings = 1'b0;
  endfunction

  function automatic void judge_aim();
    longint sample_edge;
    longint before_fall;
    longint before_sample;
    bit window;
    bit hit;
    string verdict;

    sample_edge = last_sample_edge < decision_time ? last_sample_edge : previous_sample_edge;
    before_fall = decision_time - aim_fall;
    before_sample = decision_time - sample_edge;
    window = read_entry >= 0 && !rst_sample_n && (aim_edges == 1 || aim_edges == 2) &&
        sample_edge > aim_fall && before_sample <= 2 * CorePs &&
        core_edge_distance(sample_edge) > 0 && core_edge_distance(aim_fall) >= FallMargin;
    hit = window && read_entry == aim_entry && aim_edges == aim_edge &&
        before_sample == longint'(aim_distance);
    verdict = hit ? "hit" : "missed";
    $display("aimed reset %0d: entry %0d, D edge %0d after the fall, %s", aimed, read_entry,
             aim_edges, $sformatf("fall %0d ps and S %0d ps before D, %s", before_fall,
                                  before_sample, verdict));
    if (hit && aim_entry == 0) begin
      entry_hits++;
      entry_hits_edge[aim_edge-1]++;
    end
    if (hit && aim_entry != 0) control_hits++;
    aim_armed = 1'b0;
  endfunction

  // CYCLE CHECKS
  always @(negedge clk) begin
    if (rst_n) begin
      int slot;
      int phase;
      bit boundary;

      core_cycle++;
      slot  = core_cycle / ML_SLOT_CYCLES;
      phase = core_cycle % ML_SLOT_CYCLES;

      // Settings change at random cycles, so the sampling points are tested
      if (reset_entry) begin
        if (redraw_settings) draw_entry_settings();
      end else begin
        for (int band = 0; band < ML_BANDS; band++) begin
          if ($urandom_range(2999) == 0) cfg_dc_enable[band] = $urandom_range(3) != 0;
          if ($urandom_range(999) == 0) cfg_dc_shift[band] = 4'($urandom_range(15));
          if ($urandom_range(999) == 0) cfg_gain[band] = 8'($urandom_range(255));
        end
      end

      if (fe_slot_phase !== 4'(phase)) fail("slot phase differs");
      if (fe_input_valid !== (phase == 0)) fail("fe_input_valid differs");
      if (fe_input_index !== 32'(slot)) fail("fe_input_index differs");
      if (fe_block !== 32'(slot / BlockInputs)) fail("fe_block differs");
      boundary = phase == ML_SLOT_CYCLES - 1 && (slot + 1) % BlockInputs == 0;
      if (fe_block_boundary !== boundary) fail("fe_block_boundary differs");
      if (fe_block_boundary) boundaries++;

      if (phase == 0) begin
        check_decision(slot);
        if (aim_armed && decision_time > aim_fall) judge_aim();
        if (fe_stream_event !== event_expected) fail("fe_stream_event differs");
        gap_history[slot%HistoryDepth] = fe_input_gap;
        for (int band = 0; band < ML_BANDS; band++) begin
          front_end_input(band, slot, fe_input_gap,
                          model_input[band*ML_SAMPLE_BITS+:ML_SAMPLE_BITS]);
          if (slot % 2 == 1) front_end_output(band, slot);
        end
      end else if (fe_stream_event) begin
        fail("fe_stream_event outside slot phase 0");
      end

      // Tracking samples
      if (track_valid != '0 && track_valid != '1)
        fail("bands produce tracking samples in different cycles");
      for (int band = 0; band < ML_BANDS; band++) begin
        if (track_valid[band]) begin
          if (expected[band].size() == 0) begin
            fail("unexpected tracking sample");
          end else begin
            track_t want;
            int latency;
            want = expected[band].pop_front();
            latency = core_cycle - want.cycle;
            if (track_latency < 0) track_latency = latency;
            if (latency != track_latency || latency > TrackLatencyLimit) begin
              fail($sformatf("tracking sample latency %0d, first was %0d", latency, track_latency));
            end
            if (track_index[band] !== 32'(want.index)) begin
              fail($sformatf(
                   "band %0d track_index %0d, expected %0d", band, track_index[band], want.index));
            end
            if (track_sample[band] !== want.sample) begin
              wrong_tracking++;
              fail($sformatf(
                   "band %0d sample %0d is %h, expected %h",
                   band,
                   want.index,
                   track_sample[band],
                   want.sample
                   ));
            end
            tracked[band]++;
          end
        end
        if (expected[band].size() != 0 &&
            core_cycle - expected[band][0].cycle > TrackLatencyLimit) begin
          fail($sformatf("band %0d tracking sample %0d missing", band, expected[band][0].index));
          void'(expected[band].pop_front());
        end
      end
    end
  end

  // SCENARIO
  // Resets change 520 to 880 ps after a falling core edge, so after the checks
  // of that edge and away from the sample edges (100 to 400 ps after either
  // core edge).
  task automatic reset_time();
    @(negedge clk);
    #520;
    repeat ($urandom_range(360)) #1;
  endtask

  task automatic run_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Sample-domain resets change at any phase of either clock but never on one
  // of their edges: anywhere in a core period, within 20 ps of a core edge or
  // within 20 ps of a sample edge. The first two kinds can also place the end
  // of a slot on a chosen core edge after the change. The sample period is
  // exact here.
  localparam int PhaseAnywhere = 0;
  localparam int PhaseNearCore = 1;
  localparam int PhaseNearSample = 2;

  function automatic bit on_an_edge(longint target);
    longint half = longint'(HalfCore);
    return target % half == 0 || target % half == last_sample_edge % half;
  endfunction

  task automatic change_off_edges(int kind, int slot_end_edge);
    longint period = longint'(CorePeriod);
    longint now;
    longint target;
    longint offset;
    bit placed = 1'b0;

    if (kind != PhaseNearSample) begin
      if (slot_end_edge > 0) begin
        @(negedge clk);
        while ((int'(fe_slot_phase) + 1 + slot_end_edge) % ML_SLOT_CYCLES != 0) @(negedge clk);
      end
      @(posedge clk);
    end

    while (!placed) begin
      offset = longint'($urandom_range(1, 20));
      case (kind)
        PhaseAnywhere: target = $time + longint'($urandom_range(1, CorePeriod - 1));
        PhaseNearCore: target = $time + ($urandom_range(1) == 0 ? period - offset : offset);
        default: begin
          target = last_sample_edge + ($urandom_range(1) == 0 ? -offset : offset);
          while (target < $time + 40) target += longint'(SlotHalves * HalfCore);
        end
      endcase
      placed = !on_an_edge(target);
    end

    now = $time;
    repeat (int'(target - now)) #1;
  endtask

  task automatic sample_reset_at_random_phases(int kind, int slot_end_edge);
    int duration;
    int starts_before;
    run_cycles($urandom_range(100, 3000));
    starts_before = starts;
    change_off_edges(kind, slot_end_edge);
    rst_sample_n = 1'b0;
    duration = $urandom_range(3);
    if (duration == 1) run_cycles(1);
    else if (duration > 1) run_cycles($urandom_range(2, 20 * ML_SLOT_CYCLES));
    change_off_edges($urandom_range(PhaseNearSample), 0);
    rst_sample_n = 1'b1;
    for (int slot = 0; slot < 40 && starts == starts_before; slot++) run_cycles(ML_SLOT_CYCLES);
    if (starts == starts_before) fail("no restart within 40 slots of a sample-domain reset");
  endtask

  // Aimed resets
  function automatic bit off_edges(longint time_ps, longint margin);
    longint half_sample = SlotPeriod / 2;
    longint phase = ((time_ps - last_sample_edge) % half_sample + half_sample) % half_sample;
    return core_edge_distance(time_ps) >= margin && phase >= margin &&
        half_sample - phase >= margin;
  endfunction

  task automatic wait_until(longint time_ps);
    while ($time + HalfCorePs <= time_ps) #(HalfCore);
    while ($time < time_ps) #1;
  endtask

  // The sample clock stops during the hold and restarts with its rising edges
  // the given distance before the decision edges. Only the sample domain
  // sees the new phase, and it is in reset.
  task automatic hold_sample_reset(int next_distance);
    int starts_before;
    longint rise;
    longint release_time;

    starts_before = starts;
    run_cycles(4);
    rise = decision_time - longint'(next_distance);
    while (rise < $time + 2 * SlotPeriod) rise += SlotPeriod;
    rise_request = rise;
    wait (rise_request == 0);
    run_cycles($urandom_range(200, 500));
    redraw_settings = 1'b1;

    @(posedge clk);
    do begin
      release_time = $time + longint'($urandom_range(ReleaseMargin, CorePeriod - ReleaseMargin));
    end while (!off_edges(release_time, longint'(ReleaseMargin)));
    wait_until(release_time);
    rst_sample_n = 1'b1;
    for (int slot = 0; slot < 40 && starts == starts_before; slot++) run_cycles(ML_SLOT_CYCLES);
    if (starts == starts_before) fail("no restart within 40 slots of an aimed reset");
    run_cycles(ML_SLOT_CYCLES * $urandom_range(20, 40));
  endtask

  // The next decision reads the oldest entry of the model, and one entry is
  // read a slot at the exact ratio.
  task automatic aimed_reset(int entry, int edge_after_fall, int distance);
    longint decision;
    longint sample_edge;
    longint low;
    longint high;
    longint fall;
    int ahead;

    @(negedge clk);
    #1;
    if (!started || fifo_model.size() == 0) begin
      fail("aimed reset without a running stream");
      return;
    end
    ahead = (entry - fifo_model[0].entry + ML_INPUT_FIFO_DEPTH) % ML_INPUT_FIFO_DEPTH;
    decision = decision_time + SlotPeriod * (longint'(ahead) + 1);
    if (decision - 2 * CorePs < $time + FallMargin) begin
      decision += SlotPeriod * longint'(ML_INPUT_FIFO_DEPTH);
    end
    sample_edge = decision - longint'(distance);
    if ((sample_edge - last_sample_edge) % SlotPeriod != 0) begin
      fail("sample edge off its planned phase");
    end

    if (edge_after_fall == 1) begin
      low  = decision - CorePs + FallMargin;
      high = sample_edge - FallMargin;
    end else begin
      low  = decision - 2 * CorePs + FallMargin;
      high = (sample_edge < decision - CorePs ? sample_edge : decision - CorePs) - FallMargin;
    end
    if (high < low) fail($sformatf("no room for a fall with S %0d ps before D", distance));
    do begin
      fall = low + longint'($urandom_range(int'(high - low)));
    end while (core_edge_distance(fall) < FallMargin);

    wait_until(fall);
    rst_sample_n = 1'b0;
    aim_fall = $time;
    aim_edges = 0;
    aim_entry = entry;
    aim_edge = edge_after_fall;
    aim_distance = distance;
    aim_armed = 1'b1;
    aimed++;
  endtask

  // Aimed reset plan
  typedef struct {
    int entry;
    int edge_after_fall;
    int distance;
  } aim_t;

  // Distances of S before D, for D the first and the second core edge after
  // the fall
  localparam int FirstEdgeDistances[8] = '{1, 40, 400, 900, 980, 1400, 1790, 1850};
  localparam int SecondEdgeDistances[12] = '{
      1, 40, 400, 1000, 1790, 1879, 1900, 2500, 2810, 2900, 3300, 3740
  };
  localparam int EntryRounds = 2;
  localparam int Controls = 8;

  task automatic run_reset_entry();
    aim_t plan[$];
    int planned_entry;
    int planned_control;

    for (int round = 0; round < EntryRounds; round++) begin
      foreach (FirstEdgeDistances[point]) plan.push_back('{0, 1, FirstEdgeDistances[point]});
      foreach (SecondEdgeDistances[point]) plan.push_back('{0, 2, SecondEdgeDistances[point]});
    end
    planned_entry = plan.size();
    for (int control = 0; control < Controls; control++) begin
      if (control % 2 == 0) plan.push_back('{1 + control % 7, 1, FirstEdgeDistances[control]});
      else plan.push_back('{1 + control % 7, 2, SecondEdgeDistances[control]});
    end
    planned_control = Controls;
    plan.shuffle();

    run_cycles(3000);
    if (starts != 1) fail("stream did not start once after power-up");

    // The first reset only places the sample edges for the first aimed one
    change_off_edges(PhaseAnywhere, 0);
    rst_sample_n = 1'b0;
    hold_sample_reset(plan[0].distance);
    foreach (plan[index]) begin
      int next = index + 1 < plan.size() ? index + 1 : index;
      aimed_reset(plan[index].entry, plan[index].edge_after_fall, plan[index].distance);
      hold_sample_reset(plan[next].distance);
    end
    run_cycles(2000);

    if (starts != 2 + plan.size()) begin
      fail($sformatf("%0d starts after %0d sample-domain resets", starts, 1 + plan.size()));
    end
    if (entry_hits < planned_entry) begin
      fail($sformatf("%0d of %0d resets aimed at entry 0 hit the window", entry_hits,
                     planned_entry));
    end
    if (control_hits < planned_control) begin
      fail($sformatf("%0d of %0d control resets hit the window", control_hits, planned_control));
    end
    foreach (tracked[band])
    if (tracked[band] < 500) fail($sformatf("band %0d tracked too few samples", band));
    $display("entry 0 hits %0d of %0d (D the first edge after the fall %0d, the second %0d)",
             entry_hits, planned_entry, entry_hits_edge[0], entry_hits_edge[1]);
    $display("control hits %0d of %0d at entries 1 to 7", control_hits, planned_control);
    $display("tracking samples that differ from the model %0d", wrong_tracking);
  endtask

  initial begin
    int seed;
    seed = 0;
    void'($value$plusargs("seed=%d", seed));
    reset_entry = $test$plusargs("reset_entry");
    foreach (tracked[band]) tracked[band] = 0;
    for (int band = 0; band < ML_BANDS; band++) begin
      cfg_dc_enable[band] = 1'b1;
      cfg_dc_shift[band] = 4'($urandom_range(15));
      cfg_gain[band] = 8'($urandom_range(255));
    end
    if (reset_entry) draw_entry_settings();
    reset_front_end_model();

    // Power-up, both resets released in random order. They start high for one
    // picosecond so that their falling edges clear the flops. A reset built
    // from a random initial rst_n may see no edge and clears at the first
    // clock edge instead, so the assertions start two core cycles later.
    $assertoff;
    #1;
    rst_core_n   = 1'b0;
    rst_sample_n = 1'b0;
    run_cycles(2);
    $asserton;

    // Hold both resets over two sample edges, so that sample-domain flops
    // whose reset input started low are cleared by a clock edge
    repeat (2) @(posedge clk_sample);
    run_cycles($urandom_range(5));
    if ($urandom_range(1) == 0) begin
      reset_time();
      rst_core_n = 1'b1;
      run_cycles($urandom_range(60));
      reset_time();
      rst_sample_n = 1'b1;
    end else begin
      reset_time();
      rst_sample_n = 1'b1;
      run_cycles($urandom_range(60));
      reset_time();
      rst_core_n = 1'b1;
    end
    if (reset_entry) begin
      run_reset_entry();
    end else begin
      run_cycles(60000);
      if (starts != 1) fail("stream did not start once after power-up");

      // Sample-domain resets in mid-traffic, four of each phase kind, with the
      // slot end on the first to fourth core edge after the change
      for (int reset = 0; reset < SampleResets; reset++) begin
        sample_reset_at_random_phases(reset / 4, 1 + reset % 4);
      end
      run_cycles(40000);
      if (starts != 1 + SampleResets) begin
        fail($sformatf("%0d starts after %0d sample-domain resets", starts, SampleResets));
      end

      // Clock disturbances beyond the 13:1 ratio, to reach gaps and slips
      exact_ratio = 1'b0;
      stretch_per_mille = 40;
      squeeze_per_mille = 10;
      run_cycles(60000);
      stretch_per_mille = 10;
      squeeze_per_mille = 50;
      run_cycles(60000);
      stretch_per_mille = 30;
      squeeze_per_mille = 30;
      run_cycles(60000);
      stretch_per_mille = 0;
      squeeze_per_mille = 0;

      // Core reset in mid-traffic, then the exact ratio again
      reset_time();
      rst_core_n = 1'b0;
      run_cycles(1 + $urandom_range(30));
      reset_time();
      rst_core_n  = 1'b1;
      exact_ratio = 1'b1;
      run_cycles(40000);
      if (starts != 1) fail("stream did not start once after the core reset");

      // Coverage of the run
      if (total_gaps == 0) fail("no gap slot after a start");
      if (total_slips == 0) fail("no slip");
      if (boundaries < 2) fail("fewer than two block boundaries");
      if (marked == 0 || clipped_high == 0 || clipped_low == 0 || unclipped < 1000) begin
        fail("requantization not covered");
      end
      if (dc_off_inputs == 0) fail("DC removal never disabled");
      foreach (tracked[band])
      if (tracked[band] < 10000) fail($sformatf("band %0d tracked too few samples", band));
    end

    $display("seed %0d: %0d reads, %0d starts, %0d gaps, %0d slips, %0d boundaries", seed,
             total_reads, total_starts, total_gaps, total_slips, boundaries);
    $display(
        "tracking samples %0d %0d %0d, marked %0d, clipped %0d/%0d, unclipped %0d, latency %0d",
        tracked[0], tracked[1], tracked[2], marked, clipped_high, clipped_low, unclipped,
        track_latency);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
