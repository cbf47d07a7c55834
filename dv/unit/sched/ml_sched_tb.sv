// Bring-up testbench of ml_sched with behavioural engine and slew engine models.
module ml_sched_tb;

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_cmd.vh"
  `include "ml_profile.vh"

  localparam int CHANNELS = ML_CHANNELS;
  localparam int WORDS = ML_CTX_WORDS;
  localparam int SLEW_LATENCY = 40;
  localparam int TIMEOUT_CYCLES = 2_000_000;
  localparam logic [2:0] ANY_STATUS = 3'd7;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int drain_latency = 6;
  int errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Cycle count from the core reset, 0 in the first cycle out of reset
  bit hold_mode = 0;
  int after_reset = 0;

  always @(posedge clk) after_reset <= rst_n ? after_reset + 1 : 0;

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("TEST FAILED (too many errors)");
      $finish;
    end
  endtask

  // DUT
  logic track_valid = 1'b0;
  logic [7:0] track_sample = '0;
  logic [31:0] track_index = '0;
  logic [ML_PROFILES*PBUS_BITS-1:0] profile_bus = '0;
  logic host_cmd_valid = 1'b0;
  logic host_cmd_ready;
  logic [CMD_BITS-1:0] host_cmd_data = '0;
  logic host_result_valid;
  logic [RESULT_BITS-1:0] host_result_data;
  logic loop_cmd_valid = 1'b0;
  logic loop_cmd_ready;
  logic [CMD_BITS-1:0] loop_cmd_data = '0;
  logic loop_result_valid;
  logic [RESULT_BITS-1:0] loop_result_data;
  logic [4:0] status_channel = '0;
  logic [31:0] status_word;
  logic [31:0] sched_cmd_status;
  logic [31:0] sched_reject_count;
  logic [31:0] sched_overrun_count;
  logic [31:0] sched_stale_count;
  logic sched_reject_event;
  logic sched_overrun_event;
  logic sched_pass_start;
  logic sched_hold = 1'b0;
  logic sched_weil_busy;
  logic sched_entry_late_event;
  logic eng_slot_start;
  logic [4:0] eng_channel;
  logic [31:0] eng_block;
  logic [3:0] eng_generation;
  logic eng_activate;
  logic eng_pending;
  logic eng_replaced;
  logic eng_overrun;
  logic eng_load_valid;
  logic [3:0] eng_load_index;
  logic [127:0] eng_load_data;
  logic eng_sample_valid;
  logic [7:0] eng_sample_data;
  logic [8:0] eng_sample_index;
  logic eng_sample_last;
  logic eng_drained;
  logic eng_store_request;
  logic [3:0] eng_store_index;
  logic [127:0] eng_store_data = '0;
  logic eng_promoted = 1'b0;
  logic slew_load_valid;
  logic [3:0] slew_load_index;
  logic [127:0] slew_load_data;
  logic slew_start;
  logic slew_init;
  logic [4:0] slew_channel;
  logic [23:0] slew_count;
  logic [95:0] slew_args;
  logic slew_busy = 1'b0;
  logic slew_done = 1'b0;
  logic slew_store_request;
  logic [3:0] slew_store_index;
  logic [127:0] slew_store_data = '0;
  logic chan_event_valid;
  logic [4:0] chan_event_channel;
  logic [3:0] chan_event_generation;

  ml_sched #(
      .BAND(0)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .track_valid        (track_valid),
      .track_sample       (track_sample),
      .track_index        (track_index),
      .profile_bus        (profile_bus),
      .host_cmd_valid     (host_cmd_valid),
      .host_cmd_ready     (host_cmd_ready),
      .host_cmd_data      (host_cmd_data),
      .host_result_valid  (host_result_valid),
      .host_result_data   (host_result_data),
      .loop_cmd_valid     (loop_cmd_valid),
      .loop_cmd_ready     (loop_cmd_ready),
      .loop_cmd_data      (loop_cmd_data),
      .loop_result_valid  (loop_result_valid),
      .loop_result_data   (loop_result_data),
      .status_channel     (status_channel),
      .status_word        (status_word),
      .sched_cmd_status   (sched_cmd_status),
      .sched_reject_count (sched_reject_count),
      .sched_overrun_count(sched_overrun_count),
      .sched_stale_count  (sched_stale_count),
      .sched_reject_event (sched_reject_event),
      .sched_overrun_event(sched_overrun_event),
      .sched_pass_start   (sched_pass_start),
      .sched_hold         (sched_hold),
      .sched_weil_busy    (sched_weil_busy),
      .sched_entry_late_event(sched_entry_late_event),
      .eng_slot_start     (eng_slot_start),
      .eng_channel        (eng_channel),
      .eng_block          (eng_block),
      .eng_generation     (eng_generation),
      .eng_activate       (eng_activate),
      .eng_pending        (eng_pending),
      .eng_replaced       (eng_replaced),
      .eng_overrun        (eng_overrun),
      .eng_load_valid     (eng_load_valid),
      .eng_load_index     (eng_load_index),
      .eng_load_data      (eng_load_data),
      .eng_sample_valid   (eng_sample_valid),
      .eng_sample_data    (eng_sample_data),
      .eng_sample_index   (eng_sample_index),
      .eng_sample_last    (eng_sample_last),
      .eng_drained        (eng_drained),
      .eng_store_request  (eng_store_request),
      .eng_store_index    (eng_store_index),
      .eng_store_data     (eng_store_data),
      .eng_promoted       (eng_promoted),
      .slew_load_valid    (slew_load_valid),
      .slew_load_index    (slew_load_index),
      .slew_load_data     (slew_load_data),
      .slew_start         (slew_start),
      .slew_init          (slew_init),
      .slew_channel       (slew_channel),
      .slew_count         (slew_count),
      .slew_args          (slew_args),
      .slew_busy          (slew_busy),
      .slew_done          (slew_done),
      .slew_store_request (slew_store_request),
      .slew_store_index   (slew_store_index),
      .slew_store_data    (slew_store_data),
      .chan_event_valid     (chan_event_valid),
      .chan_event_channel   (chan_event_channel),
      .chan_event_generation(chan_event_generation)
  );

  // SAMPLES AND STORED WORDS
  function automatic logic [7:0] sample_of(input int unsigned index);
    logic [31:0] mixed;
    mixed = index * 32'h9E37_79B1;
    return mixed[23:16] ^ mixed[31:24];
  endfunction

  // Word 8 of a channel under entry control carries a set epoch count and
  // install mark, so the entry outcome can be steered.
  bit entry_control[CHANNELS];
  logic [15:0] entry_epoch[CHANNELS];
  bit entry_install[CHANNELS];

  function automatic logic [127:0] engine_word(input int channel, input int unsigned block,
                                               input int word);
    logic [127:0] value;
    value = {32'hE0E0_0000 | 32'(channel << 8) | 32'(word), block, 32'(cycle), 32'h600D_F00D};
    if (word == CTX_W_ACC2 && entry_control[channel]) begin
      value[CTX_EPOCH_COUNT_LSB+:16] = entry_epoch[channel];
      value[CTX_FLAG_CL_BIT] = entry_install[channel];
    end
    return value;
  endfunction

  function automatic logic [127:0] slew_word(input int channel, input int word, input int count);
    return {32'h5E5E_0000 | 32'(channel << 8) | 32'(word), 32'(count), 32'(cycle), 32'h51E3_0000};
  endfunction

  // CONTEXT SHADOW
  // Lanes written since reset are known, the rest start unknown like the SRAM.
  logic [127:0] shadow[CHANNELS][WORDS];
  bit [3:0] shadow_known[CHANNELS][WORDS];

  task automatic shadow_word(input int channel, input int word, input logic [127:0] value);
    shadow[channel][word] = value;
    shadow_known[channel][word] = 4'hF;
  endtask

  logic [31:0] shadow_weil[CHANNELS];
  bit shadow_weil_known[CHANNELS];

  task automatic shadow_lane(input int channel, input int lane, input logic [31:0] value);
    if (lane == CTX_LANE_WEIL) begin
      shadow_weil[channel] = value;
      shadow_weil_known[channel] = 1'b1;
      return;
    end
    shadow[channel][lane/4][32*(lane%4)+:32] = value;
    shadow_known[channel][lane/4][lane%4] = 1'b1;
  endtask

  function automatic bit lane_known(input int channel, input int lane);
    if (lane == CTX_LANE_WEIL) return shadow_weil_known[channel];
    return shadow_known[channel][lane/4][lane%4];
  endfunction

  function automatic logic [31:0] lane_value(input int channel, input int lane);
    if (lane == CTX_LANE_WEIL) return shadow_weil[channel];
    return shadow[channel][lane/4][32*(lane%4)+:32];
  endfunction

  task automatic check_word(input string who, input int channel, input int word,
                            input logic [127:0] value);
    for (int lane = 0; lane < 4; lane++) begin
      if (shadow_known[channel][word][lane] &&
          value[32*lane+:32] !== shadow[channel][word][32*lane+:32]) begin
        fail($sformatf(
             "%s channel %0d word %0d lane %0d is %h, expected %h",
             who,
             channel,
             word,
             lane,
             value[32*lane+:32],
             shadow[channel][word][32*lane+:32]
             ));
      end
    end
  endtask

  // CHANNEL MIRROR
  // Run states kept from the rules of the specification, updated at the
  // results and at the slot, pass and slew events seen on the ports.
  typedef enum int {
    M_DISABLED = 0,
    M_PARKING = 1,
    M_PARKED = 2,
    M_INITIALIZING = 3,
    M_SLEWING = 4,
    M_READY = 5,
    M_ACTIVE = 6
  } mirror_state_t;

  mirror_state_t m_state[CHANNELS];
  int m_generation[CHANNELS];
  bit m_pending[CHANNELS];
  bit m_replaced[CHANNELS];
  bit m_disable_pending[CHANNELS];
  bit m_overrun[CHANNELS];
  bit m_activated[CHANNELS];
  int m_start[CHANNELS];
  int m_profile[CHANNELS];
  bit m_tracked[CHANNELS];  // active since the last ENABLE
  bit m_slew_owner_valid = 0;
  int m_slew_owner = 0;

  task automatic mirror_disable(input int channel);
    m_state[channel] = M_DISABLED;
    m_generation[channel] = (m_generation[channel] + 1) % 16;
    m_pending[channel] = 0;
    m_replaced[channel] = 0;
    m_disable_pending[channel] = 0;
    m_overrun[channel] = 0;
    m_activated[channel] = 0;
  endtask

  // FRONT END
  bit fe_enable = 0;
  int fe_phase = 0;
  int unsigned fe_next = 0;
  int unsigned last_complete_block = 0;
  int blocks_complete = 0;
  int blocks_seen = 0;
  longint block_end_cycle = 0;
  bit block_end_waits = 0;
  bit pass_open = 0;

  always @(posedge clk) begin
    track_valid <= 1'b0;
    if (fe_enable) begin
      if (fe_phase == ML_TRACK_CYCLES - 1) begin
        fe_phase <= 0;
        track_valid <= 1'b1;
        track_index <= fe_next;
        track_sample <= sample_of(fe_next);
        fe_next <= fe_next + 1;
      end else begin
        fe_phase <= fe_phase + 1;
      end
    end
  end

  // Blocks dropped by the design are predicted from the engine activity:
  // a block is lost when its half is still in use at its first sample.
  bit half_busy[2];
  bit half_waiting[2];
  int expected_overruns = 0;
  bit block_dropping = 0;

  always @(posedge clk) begin
    if (track_valid && track_index[8:0] == 0) begin
      block_dropping = half_busy[track_index[9]] || half_waiting[track_index[9]];
      if (block_dropping) begin
        expected_overruns++;
        for (int channel = 0; channel < CHANNELS; channel++) begin
          if (m_state[channel] == M_ACTIVE) m_overrun[channel] = 1;
        end
      end
    end
    if (track_valid && track_index[8:0] == 511) blocks_seen++;
    if (track_valid && track_index[8:0] == 511 && !block_dropping && rst_n) begin
      block_end_cycle = cycle;
      block_end_waits = pass_open;
      last_complete_block = track_index >> 9;
      half_waiting[track_index[9]] = 1;
      blocks_complete++;
    end
  end

  // ENGINE MODEL
  int slot_channel = -1;
  int unsigned slot_block = 0;
  int load_next = 0;
  int sample_next = 0;
  int store_next = 0;
  int drain_count = 0;
  longint slot_start_cycle = 0;
  longint pass_start_cycle = 0;
  int worst_overhead = 0;
  int slots_run = 0;
  int last_pass_channel = -1;
  int unsigned pass_block = 0;
  bit pass_seen[CHANNELS];
  int slots_of_channel[CHANNELS];
  logic [127:0] slot_word2;
  bit slot_pending = 0;
  bit nco_since_load = 0;
  int promote_at = 0;
  int late_updates = 0;
  int promote_fixed = -1;
  int worst_pass_cycles = 0;
  longint last_store_cycle = 0;

  // eng_drained rises drain_latency cycles after the last sample, as in ml_corr.
  assign eng_drained = drain_count + 1 >= drain_latency;

  always @(posedge clk) begin
    eng_promoted <= 1'b0;
    if (eng_sample_valid) drain_count <= 0;
    else if (drain_count < 1000) drain_count <= drain_count + 1;
  end

  // The pass start takes the waiting half and decides activation.
  always @(posedge clk) begin
    if (rst_n && sched_pass_start) begin
      if (pass_open) fail("pass start while a pass is open");
      if (!block_end_waits && cycle - block_end_cycle != 4)
        fail($sformatf("pass start %0d cycles after the last sample", cycle - block_end_cycle));
      pass_open = 1;
      pass_start_cycle = cycle;
      pass_block = last_complete_block;
      half_waiting[pass_block%2] = 0;
      half_busy[pass_block%2] = 1;
      last_pass_channel = -1;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        pass_seen[channel] = 0;
        if (m_state[channel] == M_READY && ((pass_block - m_start[channel]) & 32'hFFFF) < 16'h8000)
        begin
          m_state[channel] = M_ACTIVE;
          m_activated[channel] = 1;
          m_tracked[channel] = 1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && eng_slot_start) begin
      if (!pass_open) fail("slot outside a pass");
      if (slot_channel >= 0) fail("slot start before the previous store ended");
      slot_channel = int'(eng_channel);
      slot_block = eng_block;
      slot_start_cycle = cycle;
      load_next = 0;
      sample_next = 0;
      store_next = 0;
      slots_run++;
      slots_of_channel[slot_channel]++;
      if (eng_block != pass_block)
        fail($sformatf("slot block %0d, pass block %0d", eng_block, pass_block));
      if (m_state[slot_channel] != M_ACTIVE)
        fail($sformatf("channel %0d loaded in state %0d", slot_channel, m_state[slot_channel]));
      if (int'(eng_channel) <= last_pass_channel) fail("channels out of order within a pass");
      for (int channel = last_pass_channel + 1; channel < int'(eng_channel); channel++) begin
        if (m_state[channel] == M_ACTIVE) fail($sformatf("active channel %0d skipped", channel));
      end
      last_pass_channel = int'(eng_channel);
      pass_seen[slot_channel] = 1;
      if (eng_activate !== m_activated[slot_channel])
        fail($sformatf(
             "channel %0d activate %b, expected %b",
             slot_channel,
             eng_activate,
             m_activated[slot_channel]
             ));
      if (eng_overrun !== m_overrun[slot_channel])
        fail($sformatf(
             "channel %0d overrun %b, expected %b",
             slot_channel,
             eng_overrun,
             m_overrun[slot_channel]
             ));
      if (eng_pending !== m_pending[slot_channel] || eng_replaced !== m_replaced[slot_channel])
        fail($sformatf(
             "channel %0d pending %b replaced %b, expected %b %b",
             slot_channel,
             eng_pending,
             eng_replaced,
             m_pending[slot_channel],
             m_replaced[slot_channel]
             ));
      m_activated[slot_channel] = 0;
      m_overrun[slot_channel]   = 0;
      if (int'(eng_generation) != m_generation[slot_channel])
        fail($sformatf(
             "channel %0d generation %0d, expected %0d",
             slot_channel,
             eng_generation,
             m_generation[slot_channel]
             ));
      slot_pending = eng_pending;
      nco_since_load = 0;
      promote_at = promote_fixed >= 0 ? promote_fixed : $urandom_range(0, 40);
    end

    if (rst_n && eng_load_valid && int'(eng_load_index) == CTX_W_CL) begin
      entry_delivered(slot_channel, eng_load_data, cycle - slot_start_cycle);
    end else if (rst_n && eng_load_valid && int'(eng_load_index) == CTX_W_WEIL) begin
      if (slot_channel < 0) fail("Weil lane load outside a slot");
      else if (shadow_weil_known[slot_channel] && eng_load_data !== {96'd0, shadow_weil[slot_channel]})
        fail($sformatf("Weil lane load of channel %0d is %h, expected %h", slot_channel,
                       eng_load_data, shadow_weil[slot_channel]));
    end else if (rst_n && eng_load_valid) begin
      if (slot_channel < 0 || int'(eng_load_index) != load_next) fail("load out of order");
      check_word("engine load", slot_channel, int'(eng_load_index), eng_load_data);
      if (int'(eng_load_index) == CTX_W_NCO_PENDING) slot_word2 = eng_load_data;
      load_next++;
    end

    if (rst_n && eng_sample_valid) begin
      if (load_next != WORDS) fail("sample before the ten loads");
      if (int'(eng_sample_index) != sample_next)
        fail($sformatf("sample index %0d, expected %0d", eng_sample_index, sample_next));
      if (eng_sample_data !== sample_of(slot_block * 512 + int'(eng_sample_index)))
        fail($sformatf(
             "block %0d sample %0d is %h, expected %h",
             slot_block,
             eng_sample_index,
             eng_sample_data,
             sample_of(
                 slot_block * 512 + int'(eng_sample_index)
             )
             ));
      if (eng_sample_last !== (eng_sample_index == 511)) fail("sample last flag");
      // A due update loaded with the context is promoted a few samples in.
      // An update that reached the context after the load stays pending.
      if (int'(eng_sample_index) == promote_at && slot_pending &&
          ((slot_block - slot_word2[127:96]) & 32'hFFFF) < 16'h8000) begin
        eng_promoted <= 1'b1;
        if (nco_since_load) late_updates++;
        if (!nco_since_load) m_pending[slot_channel] = 0;
        m_replaced[slot_channel] = 0;
      end
      sample_next++;
    end

    if (rst_n && eng_store_request) begin
      if (sample_next != 512) fail("store before the last sample");
      if (!eng_drained) fail("store request while the engine is not drained");
      if (int'(eng_store_index) != CTX_FIRST_DYNAMIC + store_next) fail("store out of order");
      eng_store_data <= engine_word(slot_channel, slot_block, int'(eng_store_index));
      if (int'(eng_store_index) == CTX_W_ACC2 && int'(eng_generation) == e_generation)
        entry_word8(slot_channel, engine_word(slot_channel, slot_block, int'(eng_store_index)));
      shadow_word(slot_channel, int'(eng_store_index), engine_word(
                  slot_channel, slot_block, int'(eng_store_index)));
      store_next++;
      if (int'(eng_store_index) == WORDS - 1) begin
        if (cycle + 2 - slot_start_cycle - 512 > longint'(worst_overhead))
          worst_overhead = int'(cycle + 2 - slot_start_cycle - 512);
        last_store_cycle = cycle;
        if (m_state[slot_channel] == M_PARKING) begin
          if (m_disable_pending[slot_channel]) mirror_disable(slot_channel);
          else m_state[slot_channel] = M_PARKED;
        end
        slot_channel = -1;
      end
    end
  end

  // The pass ends when no active channel is left above the last one.
  always @(posedge clk) begin
    bit more;
    if (rst_n && pass_open && slot_channel < 0 && !sched_hold && !sched_pass_start &&
        cycle > last_store_cycle + 1 && !eng_slot_start) begin
      more = 0;
      for (int channel = last_pass_channel + 1; channel < CHANNELS; channel++) begin
        if (m_state[channel] == M_ACTIVE) more = 1;
      end
      if (!more) begin
        pass_open = 0;
        half_busy[pass_block%2] = 0;
        if (cycle - pass_start_cycle > longint'(worst_pass_cycles))
          worst_pass_cycles = int'(cycle - pass_start_cycle);
      end
    end
  end

  // SLEW ENGINE MODEL
  int slew_timer = 0;
  int slew_loads = 0;
  int slew_stores = 0;
  int slew_owner = -1;
  int slew_owner_count = 0;
  int slews_done = 0;
  bit slew_random = 0;
  int slew_latency = 0;
  logic [127:0] slew_loaded[WORDS];
  logic [31:0] slew_expect_arg0 = 0;
  logic [31:0] slew_expect_arg1 = 0;
  logic [31:0] slew_expect_arg2 = 0;

  // ENTRY MODEL
  // The band's one CL or overlay entry, kept from the rules of the
  // specification: computing from the accepted request, waiting once word 5
  // is read back, then installed, late or discarded.
  int e_state = int'(CL_NONE);
  int e_channel = -1;
  int e_generation = 0;
  logic [15:0] e_epoch = 0;
  bit e_overlay = 0;
  logic [127:0] e_entry = '0;
  bit entry_run = 0;
  int late_expected = 0;
  int late_seen = 0;
  int entries_delivered = 0;

  function automatic bit entry_open();
    return e_state == int'(CL_COMPUTING) || e_state == int'(CL_WAITING);
  endfunction

  task automatic entry_delivered(input int channel, input logic [127:0] data, input longint after);
    entries_delivered++;
    if (channel != e_channel || e_state != int'(CL_WAITING))
      fail($sformatf("entry sent to channel %0d in state %0d", channel, e_state));
    if (after != 1) fail($sformatf("entry sent %0d cycles after the slot start", after));
    if (data !== e_entry) fail($sformatf("entry is %h, expected %h", data, e_entry));
  endtask

  task automatic entry_word8(input int channel, input logic [127:0] word);
    logic [15:0] age;
    if (channel != e_channel || !entry_open()) return;
    age = word[CTX_EPOCH_COUNT_LSB+:16] - e_epoch;
    if (word[CTX_FLAG_CL_BIT] && e_state == int'(CL_WAITING)) begin
      e_state = int'(CL_INSTALLED);
    end else if (!word[CTX_FLAG_CL_BIT] && age != 0 && !age[15]) begin
      e_state = int'(CL_LATE);
      late_expected++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && sched_entry_late_event) late_seen++;
  end

  always @(posedge clk) begin
    slew_done <= 1'b0;
    if (rst_n && slew_load_valid) begin
      if (int'(slew_load_index) != slew_loads) fail("slew load out of order");
      slew_loaded[slew_load_index] = slew_load_data;
      slew_loads++;
    end
    if (rst_n && slew_start) begin
      if (slew_loads != WORDS) fail("slew start before ten loads");
      if (slew_busy) fail("slew start while busy");
      for (int word = 0; word < WORDS; word++)
      check_word("slew load", int'(slew_channel), word, slew_loaded[word]);
      // The command in execution is the oldest one without a result.
      entry_run = slew_init && slew_count[CL_SLEW_FLAG_BIT];
      if (entry_run && (issued.size() == 0 || !(issued[0].op inside {CMD_CL_PHASE, CMD_OVERLAY})))
        fail("entry run without a request");
      else if (entry_run && issued[0].op == CMD_OVERLAY &&
               slew_count !== {2'b11, 11'd0, issued[0].data[10:0]})
        fail($sformatf("overlay run with count %h for data %h", slew_count, issued[0].data));
      else if (entry_run && issued[0].op == CMD_CL_PHASE &&
               slew_count !== 24'((1 << 23) | 20460 * int'(issued[0].data[6:0])))
        fail($sformatf("CL run with count %h for data %h", slew_count, issued[0].data));
      if (slew_args !== {slew_expect_arg2, slew_expect_arg1, slew_expect_arg0} && slew_init &&
          !entry_run)
        fail("INIT arguments");
      slew_loads = 0;
      slew_owner = int'(slew_channel);
      slew_owner_count = int'(slew_count);
      slew_busy <= 1'b1;
      slew_timer  = slew_latency > 0 ? slew_latency : slew_random ? $urandom_range(0, 700) :
          SLEW_LATENCY;
      slew_stores = 0;
    end else if (slew_busy) begin
      if (slew_timer == 0) begin
        slew_busy <= 1'b0;
        slew_done <= 1'b1;
      end else begin
        slew_timer--;
      end
    end
    if (rst_n && slew_store_request && entry_run) begin
      logic [127:0] word5;
      if (slew_busy) fail("slew store request while busy");
      if (int'(slew_store_index) != CTX_W_CODE || slew_stores != 0)
        fail("entry run reads more than word 5");
      word5 = {$urandom, $urandom, $urandom, $urandom};
      slew_store_data <= word5;
      e_entry = '0;
      e_entry[CL_WORD_STATE_LSB+:27] = word5[CTX_LFSR0_LSB+:27];
      e_entry[CL_WORD_COUNT_LSB+:CTX_COUNT0_BITS] = word5[CTX_COUNT0_LSB+:CTX_COUNT0_BITS];
      e_entry[CL_WORD_EPOCH_LSB+:16] = e_epoch;
      if (e_overlay) e_entry[CL_WORD_STATE1_LSB+:11] = word5[CTX_OVERLAY1_LSB+:11];
      if (e_state == int'(CL_COMPUTING)) e_state = int'(CL_WAITING);
      slew_stores++;
    end else if (rst_n && slew_store_request) begin
      if (slew_busy) fail("slew store request while busy");
      if (int'(slew_store_index) != CTX_FIRST_DYNAMIC + slew_stores)
        fail("slew store out of order");
      slew_store_data <= slew_word(slew_owner, int'(slew_store_index), slew_owner_count);
      shadow_word(slew_owner, int'(slew_store_index), slew_word(
                  slew_owner, int'(slew_store_index), slew_owner_count));
      slew_stores++;
    end
  end

  // The store-back ends one cycle after the last request.
  logic slew_last_request = 1'b0;
  logic entry_last_request = 1'b0;
  always @(posedge clk) begin
    slew_last_request <= slew_store_request && int'(slew_store_index) == WORDS - 1 && !entry_run;
    entry_last_request <= slew_store_request && entry_run;
    if (rst_n && entry_last_request) begin
      m_slew_owner_valid = 0;
      entry_run = 0;
    end
    if (rst_n && slew_last_request) begin
      if (m_disable_pending[slew_owner]) mirror_disable(slew_owner);
      else m_state[slew_owner] = M_PARKED;
      m_slew_owner_valid = 0;
      slews_done++;
      if (hold_mode) hold_slew_finished();
    end
  end

  // COMMANDS
  typedef struct {
    logic [3:0] op;
    int channel;
    int lane;
    logic [31:0] arg0;
    logic [31:0] arg1;
    logic [31:0] data;
    int generation;
    bit loop;
    logic [2:0] expect_status;  // ANY_STATUS when the rules decide at execution
  } command_t;

  command_t host_queue[$];
  command_t loop_queue[$];
  command_t issued[$];
  int results_seen = 0;
  int status_counts[6];
  logic [31:0] last_read_data;

  function automatic logic [CMD_BITS-1:0] pack(input command_t command);
    logic [CMD_BITS-1:0] word;
    word = '0;
    word[CMD_ARG0_LSB+:32] = command.arg0;
    word[CMD_ARG1_LSB+:32] = command.arg1;
    word[CMD_ARG2_LSB+:32] = command.data;
    word[CMD_LANE_LSB+:CMD_LANE_BITS] = CMD_LANE_BITS'(command.lane);
    word[CMD_CHANNEL_LSB+:5] = 5'(command.channel);
    word[CMD_OP_LSB+:4] = 4'(command.op);
    word[CMD_GENERATION_LSB+:4] = 4'(command.generation);
    word[CMD_SOURCE_BIT] = command.loop;
    return word;
  endfunction

  always @(posedge clk) begin
    if (rst_n && loop_cmd_valid && loop_cmd_ready) begin
      issued.push_back(loop_queue.pop_front());
    end
    if (rst_n && host_cmd_valid && host_cmd_ready) begin
      issued.push_back(host_queue.pop_front());
    end
    if (loop_queue.size() > 0) begin
      loop_cmd_valid <= 1'b1;
      loop_cmd_data  <= pack(loop_queue[0]);
    end else begin
      loop_cmd_valid <= 1'b0;
    end
    if (host_queue.size() > 0) begin
      host_cmd_valid <= 1'b1;
      host_cmd_data  <= pack(host_queue[0]);
    end else begin
      host_cmd_valid <= 1'b0;
    end
  end

  // Status rules written from the command table, one violation at a time.
  function automatic bit period_ok(input int dump_ms, input int period_ms);
    if (dump_ms < 1 || dump_ms > 20) return 0;
    if (period_ms == 0) return 1;
    return (period_ms % dump_ms) == 0 || (dump_ms % period_ms) == 0;
  endfunction

  function automatic bit offset_ok(input logic [15:0] field);
    int offset;
    offset = int'($signed(field[10:0]));
    return field[15:14] == 0 && offset >= -512 && offset <= 512;
  endfunction

  // Profile fields as the profile bus holds them now
  function automatic logic [PBUS_BITS-1:0] bus_of(input int profile);
    return profile_bus[PBUS_BITS*profile+:PBUS_BITS];
  endfunction

  function automatic bit weil_profile(input int profile);
    logic [PBUS_BITS-1:0] bus = bus_of(profile);
    return bus[PBUS_WEIL_ARMS_LSB+:2] != 0;
  endfunction

  // Gated needs BPSK (0 or 3), the BOC(1,1)-only bit needs TMBOC.
  function automatic bit subcarrier_ok(input logic [15:0] field, input int profile);
    logic [PBUS_BITS-1:0] bus = bus_of(profile);
    logic [1:0] modulation;
    modulation = field[CORR_ARM_BIT] ? bus[PBUS_MOD1_LSB+:2] : bus[PBUS_MOD0_LSB+:2];
    if (field[CORR_KIND_BIT] && (modulation == MOD_BOC11 || modulation == MOD_TMBOC)) return 0;
    if (field[CORR_BOC11_BIT] && modulation != MOD_TMBOC) return 0;
    return 1;
  endfunction

  // w from 1 to N - 1 and p from 1 to N, in Weil mode only
  function automatic bit weil_lane_ok(input logic [31:0] data, input int profile);
    logic [PBUS_BITS-1:0] bus = bus_of(profile);
    int length;
    int w;
    int p;
    if (!weil_profile(profile)) return 1;
    length = int'(bus[PBUS_WEIL_LENGTH_LSB+:WEIL_LENGTH_BITS]);
    w = int'(data[WEIL_W_LSB+:WEIL_INDEX_BITS]);
    p = int'(data[WEIL_P_LSB+:WEIL_INSERT_BITS]);
    return w >= 1 && w <= length - 1 && p >= 1 && p <= length;
  endfunction

  function automatic bit overlay_ok(input logic [31:0] data, input int profile);
    logic [PBUS_BITS-1:0] bus = bus_of(profile);
    int length;
    if (!weil_profile(profile) || data[15:11] != 0) return 0;
    length = int'(bus[PBUS_OVERLAY_LENGTH_LSB+:OVERLAY_COUNT_BITS]);
    return length == 0 || int'(data[10:0]) < length;
  endfunction

  function automatic int rule_status(input command_t command);
    mirror_state_t state;
    int lane;
    if (command.channel >= CHANNELS) return int'(CMD_BAD_VALUE);
    state = m_state[command.channel];
    lane  = command.lane;
    if (command.loop && command.generation != m_generation[command.channel]) return int'(CMD_STALE);
    case (command.op)
      CMD_WRITE: begin
        if (!(lane inside {0, 2, 3, 4, 5, 6, 7, 8, 40})) return int'(CMD_BAD_VALUE);
        if (!(lane inside {[4 : 7]}) && !(state inside {M_DISABLED, M_PARKED}))
          return int'(CMD_BAD_STATE);
        if (lane == 0 && state == M_PARKED && int'(command.data[1:0]) != m_profile[command.channel]
            && m_tracked[command.channel])
          return int'(CMD_BAD_STATE);
        if (lane == 0) begin
          if (command.data[31:20] != 0 || command.data[10:7] > 8) return int'(CMD_BAD_VALUE);
          if (!period_ok(
                  int'(command.data[6:2]),
                  int'(profile_bus[PBUS_BITS*command.data[1:0]+PBUS_PERIOD_MS_LSB+:5])
              ))
            return int'(CMD_BAD_VALUE);
        end
        if (lane inside {2, 3, 8, 40} && command.data[31:27] != 0) return int'(CMD_BAD_VALUE);
        if (lane inside {8, 40} && !weil_lane_ok(command.data, m_profile[command.channel]))
          return int'(CMD_BAD_VALUE);
        if (lane inside {[4 : 7]} && !(offset_ok(
                command.data[15:0]
            ) && offset_ok(
                command.data[31:16]
            )))
          return int'(CMD_BAD_VALUE);
        if (lane inside {[4 : 7]} && !(subcarrier_ok(command.data[15:0], m_profile[command.channel]
            ) && subcarrier_ok(command.data[31:16], m_profile[command.channel])))
          return int'(CMD_BAD_VALUE);
        return int'(CMD_OK);
      end
      CMD_ENABLE: return state == M_DISABLED ? int'(CMD_OK) : int'(CMD_BAD_STATE);
      CMD_DISABLE: return state != M_DISABLED ? int'(CMD_OK) : int'(CMD_BAD_STATE);
      CMD_PARK:
      return state inside {M_READY, M_ACTIVE, M_PARKED} ? int'(CMD_OK) : int'(CMD_BAD_STATE);
      CMD_INIT, CMD_SLEW: begin
        if (state != M_PARKED) return int'(CMD_BAD_STATE);
        if (m_slew_owner_valid) return int'(CMD_BUSY);
        if (command.op == CMD_SLEW && command.data >= (1 << 24)) return int'(CMD_BAD_VALUE);
        return int'(CMD_OK);
      end
      CMD_START: return state == M_PARKED ? int'(CMD_OK) : int'(CMD_BAD_STATE);
      CMD_NCO: begin
        if (state == M_DISABLED) return int'(CMD_BAD_STATE);
        if (command.data[17:16] == 2'b10) return int'(CMD_BAD_VALUE);
        return int'(CMD_OK);
      end
      CMD_CL_PHASE: begin
        if (!(state inside {M_ACTIVE, M_PARKED})) return int'(CMD_BAD_STATE);
        if (m_slew_owner_valid || entry_open()) return int'(CMD_BUSY);
        if (command.data[15:7] != 0 || command.data[6:0] > 74) return int'(CMD_BAD_VALUE);
        return int'(CMD_OK);
      end
      CMD_OVERLAY: begin
        if (!(state inside {M_ACTIVE, M_PARKED})) return int'(CMD_BAD_STATE);
        if (m_slew_owner_valid || entry_open()) return int'(CMD_BUSY);
        if (!overlay_ok(command.data, m_profile[command.channel])) return int'(CMD_BAD_VALUE);
        return int'(CMD_OK);
      end
      CMD_READ: return lane < CTX_LANES ? int'(CMD_OK) : int'(CMD_BAD_VALUE);
      default: return int'(CMD_UNSUPPORTED);
    endcase
  endfunction

  task automatic apply_result(input command_t command, input logic [RESULT_BITS-1:0] result,
                              input bit from_loop);
    int expected;
    int status;
    int channel;
    channel  = command.channel;
    expected = rule_status(command);
    status   = int'(result[RESULT_STATUS_LSB+:3]);
    status_counts[status]++;
    if (command.expect_status != ANY_STATUS && int'(command.expect_status) != expected)
      fail($sformatf(
           "testbench rule gives %0d for op %0d channel %0d lane %0d data %h, test wanted %0d",
           expected,
           command.op,
           command.channel,
           command.lane,
           command.data,
           command.expect_status
           ));
    if (status != expected)
      fail($sformatf(
           "op %0d channel %0d lane %0d data %h: status %0d, expected %0d",
           command.op,
           channel,
           command.lane,
           command.data,
           status,
           expected
           ));
    if (from_loop != command.loop || result[RESULT_SOURCE_BIT] != command.loop)
      fail("result source");
    if (result[RESULT_OP_LSB+:4] != command.op || result[RESULT_CHANNEL_LSB+:5] != 5'(channel))
      fail("result op or channel");
    if ((command.op != CMD_READ || status != int'(CMD_OK)) && result[RESULT_DATA_LSB+:32] != 0)
      fail($sformatf("result data %h of a command other than an executed READ", result[31:0]));
    if (status != int'(CMD_OK)) return;
    if (command.op inside {CMD_ENABLE, CMD_DISABLE} && channel == e_channel && entry_open())
      e_state = int'(CL_DISCARDED);
    case (command.op)
      CMD_WRITE: begin
        shadow_lane(channel, command.lane, command.data);
        if (command.lane == CTX_LANE_CFG) m_profile[channel] = int'(command.data[1:0]);
      end
      CMD_CL_PHASE, CMD_OVERLAY: begin
        e_state = int'(CL_COMPUTING);
        e_channel = channel;
        e_generation = m_generation[channel];
        e_epoch = command.data[31:16];
        e_overlay = command.op == CMD_OVERLAY;
        m_slew_owner_valid = 1;
        m_slew_owner = channel;
      end
      CMD_ENABLE: begin
        m_tracked[channel] = 0;
        m_state[channel] = M_PARKED;
        m_generation[channel] = (m_generation[channel] + 1) % 16;
        m_pending[channel] = 0;
        m_replaced[channel] = 0;
        m_overrun[channel] = 0;
        m_activated[channel] = 0;
        m_disable_pending[channel] = 0;
      end
      CMD_DISABLE: begin
        if (m_state[channel] inside {M_INITIALIZING, M_SLEWING}) m_disable_pending[channel] = 1;
        else if (channel == slot_channel) begin
          m_state[channel] = M_PARKING;
          m_disable_pending[channel] = 1;
        end else mirror_disable(channel);
      end
      CMD_PARK: begin
        if (channel == slot_channel && m_state[channel] == M_ACTIVE) m_state[channel] = M_PARKING;
        else if (m_state[channel] != M_PARKED) begin
          m_state[channel] = M_PARKED;
          m_activated[channel] = 0;
        end
      end
      CMD_INIT: begin
        m_state[channel] = M_INITIALIZING;
        m_pending[channel] = 0;
        m_replaced[channel] = 0;
        m_overrun[channel] = 0;
        m_slew_owner_valid = 1;
        m_slew_owner = channel;
      end
      CMD_SLEW: begin
        m_state[channel] = M_SLEWING;
        m_slew_owner_valid = 1;
        m_slew_owner = channel;
      end
      CMD_START: begin
        m_state[channel] = M_READY;
        m_start[channel] = int'(command.data[15:0]);
        shadow_lane(channel, CTX_LANE_START, {16'd0, command.data[15:0]});
      end
      CMD_NCO: begin
        if (channel == slot_channel) nco_since_load = 1;
        m_replaced[channel] = m_pending[channel];
        m_pending[channel]  = 1;
        shadow_lane(channel, CTX_LANE_PEND_CARRIER, command.arg0);
        shadow_lane(channel, CTX_LANE_PEND_CODE, command.arg1);
        shadow_lane(channel, CTX_LANE_PEND_BLOCK, {14'd0, command.data[17:0]});
      end
      CMD_READ: begin
        last_read_data = result[31:0];
        if (lane_known(channel, command.lane) && result[31:0] !== lane_value(channel, command.lane))
          fail($sformatf(
               "READ channel %0d lane %0d is %h, expected %h",
               channel,
               command.lane,
               result[31:0],
               lane_value(channel, command.lane)
               ));
      end
      default:   ;
    endcase
  endtask

  always @(posedge clk) begin
    command_t command;
    if (rst_n && (host_result_valid || loop_result_valid)) begin
      if (host_result_valid && loop_result_valid) fail("two results in one cycle");
      if (issued.size() == 0) fail("result without a command");
      else begin
        command = issued.pop_front();
        apply_result(command, host_result_valid ? host_result_data : loop_result_data,
                     loop_result_valid);
        if (hold_mode) hold_result(command, host_result_valid ? host_result_data : loop_result_data);
        results_seen++;
        if (sched_cmd_status[15:0] != {2'b00, command.loop, 5'(command.channel),
                                       4'(command.op), 1'b0, host_result_valid ?
                                       host_result_data[RESULT_STATUS_LSB+:3] :
                                       loop_result_data[RESULT_STATUS_LSB+:3]})
          fail($sformatf("CMD_STATUS %h", sched_cmd_status));
        if (sched_cmd_status[31:16] != 16'(results_seen)) fail("executed count");
      end
    end
  end

  // Commands take the test process out of the clocked mirror, so they are
  // queued here and checked by the result monitor.
  task automatic host(input logic [3:0] op, input int channel, input int lane = 0,
                      input logic [31:0] data = 0, input logic [31:0] arg0 = 0,
                      input logic [31:0] arg1 = 0, input logic [2:0] expect_status = ANY_STATUS);
    command_t command;
    command.op = op;
    command.channel = channel;
    command.lane = lane;
    command.data = data;
    command.arg0 = arg0;
    command.arg1 = arg1;
    command.generation = 0;
    command.loop = 0;
    command.expect_status = expect_status;
    host_queue.push_back(command);
  endtask

  task automatic loop_command(input logic [3:0] op, input int channel, input int generation,
                              input logic [31:0] data = 0, input logic [31:0] arg0 = 0,
                              input logic [31:0] arg1 = 0,
                              input logic [2:0] expect_status = ANY_STATUS);
    command_t command;
    command.op = op;
    command.channel = channel;
    command.lane = 0;
    command.data = data;
    command.arg0 = arg0;
    command.arg1 = arg1;
    command.generation = generation;
    command.loop = 1;
    command.expect_status = expect_status;
    loop_queue.push_back(command);
  endtask

  task automatic settle();
    int guard;
    guard = 0;
    while ((host_queue.size() > 0 || loop_queue.size() > 0 || issued.size() > 0) && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 200000) fail("commands did not complete");
  endtask

  task automatic wait_parked(input int channel);
    int guard;
    guard = 0;
    while (m_state[channel] != M_PARKED && m_state[channel] != M_DISABLED && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 100000) fail($sformatf("channel %0d never parked", channel));
  endtask

  task automatic wait_blocks(input int count);
    int target;
    target = blocks_complete + count;
    while (blocks_complete < target) @(posedge clk);
  endtask

  task automatic check_status_words();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      status_channel <= 5'(channel);
      @(posedge clk);
      @(posedge clk);
      #0;
      if (status_word !== {13'd0, channel == e_channel ? 3'(e_state) : 3'd0, 6'd0,
                           m_disable_pending[channel], m_pending[channel],
                           4'(m_generation[channel]), 1'b0, 3'(m_state[channel])})
        fail($sformatf(
             "CH_STATUS of channel %0d is %h, mirror state %0d gen %0d pending %0d",
             channel,
             status_word,
             m_state[channel],
             m_generation[channel],
             m_pending[channel]
             ));
    end
  endtask

  // Legal values
  function automatic logic [31:0] cfg_value(input int profile, input int dump_ms, input int dither);
    return 32'(profile) | 32'(dump_ms << 2) | 32'(dither << 7) | 32'(32 << 11);
  endfunction

  // SEQUENCES
  task automatic bring_up(input int first, input int last, input int start_offset);
    for (int channel = first; channel <= last; channel++) begin
      host(CMD_ENABLE, channel, 0, 0, 0, 0, CMD_OK);
      host(CMD_WRITE, channel, CTX_LANE_CFG, cfg_value(channel % 4, 20, 8), 0, 0, CMD_OK);
      host(CMD_WRITE, channel, CTX_LANE_INIT0, 32'h07FF_FFFF - channel, 0, 0, CMD_OK);
      host(CMD_WRITE, channel, CTX_LANE_INIT1, 32'h0000_1234 + channel, 0, 0, CMD_OK);
      host(CMD_WRITE, channel, CTX_LANE_INIT2, 32'h0000_0001, 0, 0, CMD_OK);
      host(CMD_WRITE, channel, 4, 32'h1200_0E00, 0, 0, CMD_OK);
      host(CMD_WRITE, channel, 5, 32'h0200_0000, 0, 0, CMD_OK);
      host(CMD_WRITE, channel, 6, 32'h0000_0000, 0, 0, CMD_OK);
      host(CMD_WRITE, channel, 7, 32'h1000_1000, 0, 0, CMD_OK);
      host(CMD_NCO, channel, 0, 0, 32'h0100_0000 + channel, 32'h0400_0000, CMD_OK);
      settle();
      slew_expect_arg0 = 32'h1111_0000 + channel;
      slew_expect_arg1 = 32'h2222_0000;
      slew_expect_arg2 = 32'h3333_0000 + channel;
      host(CMD_INIT, channel, 0, slew_expect_arg2, slew_expect_arg0, slew_expect_arg1, CMD_OK);
      settle();
      wait_parked(channel);
    end
    for (int channel = first; channel <= last; channel++) begin
      host(CMD_START, channel, 0, (last_complete_block + start_offset) & 32'hFFFF, 0, 0, CMD_OK);
    end
    settle();
  endtask

  task automatic command_checks();
    int generation;
    // values
    host(CMD_WRITE, 0, CTX_LANE_CFG, cfg_value(0, 3, 0), 0, 0, CMD_BAD_STATE);
    host(CMD_WRITE, 23, 1, 32'h0, 0, 0, CMD_BAD_VALUE);
    host(CMD_WRITE, 23, 9, 32'h0, 0, 0, CMD_BAD_VALUE);
    host(CMD_WRITE, 23, 12, 32'h0, 0, 0, CMD_BAD_VALUE);
    host(CMD_WRITE, 23, 4, 32'h0000_0201, 0, 0, CMD_BAD_VALUE);  // offset 513
    host(CMD_WRITE, 23, 4, 32'h0000_05FF, 0, 0, CMD_BAD_VALUE);  // offset -513
    host(CMD_WRITE, 23, 4, 32'h2000_0200, 0, 0, CMD_BAD_VALUE);  // reserved bit
    host(CMD_WRITE, 23, 4, 32'h1E00_0600, 0, 0, CMD_OK);  // offsets at the limit
    host(CMD_READ, 23, 4, 0, 0, 0, CMD_OK);
    host(CMD_READ, 23, 40, 0, 0, 0, CMD_OK);
    host(CMD_READ, 23, 41, 0, 0, 0, CMD_BAD_VALUE);
    host(CMD_CL_PHASE, 23, 0, 32'h0001_004B, 0, 0, CMD_BAD_VALUE);  // phase 75
    host(CMD_CL_PHASE, 23, 0, 32'h0001_0181, 0, 0, CMD_BAD_VALUE);  // bit 8 set
    host(CMD_ENABLE, 23, 0, 0, 0, 0, CMD_BAD_STATE);
    host(CMD_START, 23, 0, 0, 0, 0, CMD_BAD_STATE);
    host(CMD_INIT, 23, 0, 0, 0, 0, CMD_BAD_STATE);
    settle();

    // park an active channel, then configure it while parked
    host(CMD_PARK, 23, 0, 0, 0, 0, CMD_OK);
    settle();
    wait_parked(23);
    host(CMD_WRITE, 23, CTX_LANE_CFG, cfg_value(1, 3, 0), 0, 0, CMD_BAD_STATE);  // new profile
    host(CMD_WRITE, 23, CTX_LANE_CFG, cfg_value(1, 5, 0), 0, 0, CMD_BAD_STATE);
    host(CMD_WRITE, 23, CTX_LANE_CFG, cfg_value(3, 7, 9), 0, 0, CMD_BAD_VALUE);  // dither 9
    host(CMD_WRITE, 23, CTX_LANE_CFG, cfg_value(3, 21, 0), 0, 0, CMD_BAD_VALUE);
    host(CMD_WRITE, 23, CTX_LANE_CFG, cfg_value(3, 0, 0), 0, 0, CMD_BAD_VALUE);
    host(CMD_WRITE, 23, CTX_LANE_CFG, cfg_value(3, 13, 0), 0, 0, CMD_OK);  // code period 0
    host(CMD_WRITE, 23, CTX_LANE_CFG, 32'h8000_0000 | cfg_value(3, 7, 0), 0, 0, CMD_BAD_VALUE);
    host(CMD_WRITE, 23, CTX_LANE_INIT2, 32'h0800_0000, 0, 0, CMD_BAD_VALUE);
    host(CMD_WRITE, 23, CTX_LANE_INIT2, 32'h07FF_FFFF, 0, 0, CMD_OK);
    host(CMD_READ, 23, CTX_LANE_INIT2, 0, 0, 0, CMD_OK);
    host(CMD_READ, 23, 13, 0, 0, 0, CMD_OK);
    host(CMD_PARK, 23, 0, 0, 0, 0, CMD_OK);
    host(CMD_SLEW, 23, 0, 32'h0100_0000, 0, 0, CMD_BAD_VALUE);
    host(CMD_SLEW, 23, 0, 32'h00FF_FFFF, 0, 0, CMD_OK);
    host(CMD_INIT, 22, 0, 0, 0, 0, CMD_BAD_STATE);  // 22 is active
    settle();

    // busy slew engine, and a disable while slewing
    host(CMD_PARK, 22, 0, 0, 0, 0, CMD_OK);
    settle();
    wait_parked(22);
    wait_parked(23);
    host(CMD_SLEW, 23, 0, 32'd1000, 0, 0, CMD_OK);
    host(CMD_INIT, 22, 0, 0, 0, 0, CMD_BUSY);
    host(CMD_DISABLE, 23, 0, 0, 0, 0, CMD_OK);
    host(CMD_NCO, 23, 0, 32'd5, 0, 0, CMD_OK);
    host(CMD_READ, 23, 9, 0, 0, 0, CMD_OK);
    settle();
    wait_parked(23);
    if (m_state[23] != M_DISABLED) fail("disable during slew did not disable");
    host(CMD_WRITE, 23, CTX_LANE_CFG, cfg_value(1, 3, 0), 0, 0, CMD_BAD_VALUE);  // 3 ms on 20 ms
    host(CMD_WRITE, 23, CTX_LANE_CFG, cfg_value(1, 5, 0), 0, 0, CMD_OK);
    host(CMD_WRITE, 23, CTX_LANE_CFG, cfg_value(3, 5, 0), 0, 0, CMD_OK);

    // loop commands with stale and current generations
    generation = m_generation[21];
    loop_command(CMD_NCO, 21, (generation + 1) % 16, 0, 1, 2, CMD_STALE);
    loop_command(CMD_NCO, 21, generation, last_complete_block + 2, 32'h0123_4567, 32'h0400_1000,
                 CMD_OK);
    host(CMD_NCO, 21, 0, last_complete_block + 3, 32'h0123_0000, 32'h0400_2000, CMD_OK);
    loop_command(CMD_READ, 21, generation, 0, 0, 0, CMD_OK);
    host(CMD_READ, 21, CTX_LANE_PEND_CODE, 0, 0, 0, CMD_OK);
    settle();

    // an update reaching the context after the load survives the promotion
    promote_fixed = 30;
    host(CMD_NCO, 9, 0, last_complete_block, 32'h0100_0009, 32'h0400_0009, CMD_OK);
    settle();
    while (!(slot_channel == 9 && load_next == WORDS)) @(posedge clk);
    host(CMD_NCO, 9, 0, last_complete_block + 1000, 32'h0200_0009, 32'h0500_0009, CMD_OK);
    settle();
    while (slot_channel == 9) @(posedge clk);
    if (!m_pending[9] || late_updates == 0) fail("late update case not reached");
    promote_fixed = -1;
    check_status_words();

    // park and disable in mid-slot of running channels
    for (int channel = 0; channel < 8; channel++) begin
      while (!(slot_channel == channel && sample_next > 20 && sample_next < 300)) @(posedge clk);
      host(channel % 2 == 1 ? CMD_DISABLE : CMD_PARK, channel, 0, 0, 0, 0, CMD_OK);
      while (issued.size() > 0 || host_queue.size() > 0) @(posedge clk);
      if (slot_channel == channel && m_state[channel] != M_PARKING)
        fail($sformatf("channel %0d left the engine before its store", channel));
      host(CMD_INIT, channel, 0, 0, 0, 0, CMD_BAD_STATE);
      status_channel <= 5'(channel);
      repeat (2) @(posedge clk);
      #0;
      if (status_word[2:0] !== 3'(M_PARKING) || status_word[9] !== 1'(channel % 2))
        fail($sformatf("channel %0d status %h in mid-slot", channel, status_word));
    end
    settle();
  endtask

  function automatic logic [15:0] corr_field();
    logic [15:0] field;
    field = 16'($urandom_range(0, 1024)) - 16'd512;
    field[15:11] = 5'($urandom_range(0, 3));
    return field;
  endfunction

  // Random traffic of every command kind against running channels.
  task automatic stress(input int cycles);
    longint stop_cycle;
    int channel;
    int pick;
    stop_cycle  = cycle + longint'(cycles);
    slew_random = 1;
    while (cycle < stop_cycle) begin
      channel = $urandom_range(8, 22);
      pick = $urandom_range(0, 9);
      if (host_queue.size() < 3) begin
        case (pick)
          0, 1, 2:
          host(CMD_READ, $urandom_range(0, CHANNELS - 1), $urandom_range(0, CTX_LANES - 1));
          3, 4: host(CMD_WRITE, channel, $urandom_range(4, 7), {corr_field(), corr_field()});
          5: host(CMD_NCO, channel, 0, $urandom, $urandom, $urandom);
          6: host(CMD_SLEW, 2 * $urandom_range(0, 3), 0, $urandom_range(0, 5000));
          7: host(CMD_PARK, $urandom_range(0, 7));
          8:
          host(CMD_WRITE, 2 * $urandom_range(0, 3), CTX_LANE_INIT1, $urandom_range(0, 32'h07FF_FFFF
               ));
          default: host(CMD_READ, channel, $urandom_range(0, CTX_LANES - 1));
        endcase
      end
      if (loop_queue.size() < 2 && $urandom_range(0, 2) == 0) begin
        loop_command(pick < 2 ? CMD_NCO : CMD_READ, channel, m_generation[channel], $urandom_range(
                     0, 32'hFFFF), $urandom, $urandom);
      end
      @(posedge clk);
    end
    settle();
    slew_random = 0;
  endtask

  `include "ml_sched_reset_hold.svh"
  `include "ml_sched_weil.svh"

  // MAIN
  task automatic run_traffic();
    int blocks;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    fe_enable = 1;

    // all channels through enable, init and start
    bring_up(0, CHANNELS - 1, 4);
    $display("%0d: bring-up done, block %0d", cycle, last_complete_block);
    check_status_words();

    // full traffic
    wait_blocks(6);
    if (slots_run == 0) fail("no slot ran");
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (m_state[channel] != M_ACTIVE) fail($sformatf("channel %0d not active", channel));
    end
    $display("%0d: traffic, %0d slots, worst overhead %0d, worst pass %0d cycles", cycle,
             slots_run, worst_overhead, worst_pass_cycles);

    command_checks();
    wait_blocks(2);
    check_status_words();

    stress(4 * ML_BLOCK_CYCLES);
    $display("%0d: stress done, %0d results, %0d slews, %0d updates after a load", cycle,
             results_seen, slews_done, late_updates);
    check_status_words();

    // held engine: the pass is stretched over two block times
    while (!(slot_channel == 12 && sample_next == 100)) @(posedge clk);
    blocks = blocks_seen;
    sched_hold <= 1'b1;
    while (blocks_seen < blocks + 3) @(posedge clk);
    sched_hold <= 1'b0;
    wait_blocks(4);
    if (sched_overrun_count != 32'(expected_overruns))
      fail($sformatf("overruns %0d, expected %0d", sched_overrun_count, expected_overruns));
    if (expected_overruns == 0) fail("the hold caused no overrun");
    $display("%0d: hold, %0d blocks dropped", cycle, expected_overruns);
    check_status_words();

    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (slots_of_channel[channel] == 0 && channel >= 8)
        fail($sformatf("channel %0d never ran", channel));
    end
    if (sched_reject_count != 32'(status_counts[CMD_BAD_STATE] + status_counts[CMD_BAD_VALUE] +
                                  status_counts[CMD_BUSY] + status_counts[CMD_UNSUPPORTED]))
      fail("reject count");
    if (sched_stale_count != 32'(status_counts[CMD_STALE])) fail("stale count");
    if (worst_overhead > ML_SLOT_OVERHEAD_MAX) fail("slot overhead above the limit");

    $display(
        "results %0d: ok %0d, bad state %0d, bad value %0d, busy %0d, stale %0d, unsupported %0d",
        results_seen, status_counts[0], status_counts[1], status_counts[2], status_counts[3],
        status_counts[4], status_counts[5]);
    $display(
        "slots %0d, worst slot overhead %0d cycles with drain latency %0d, worst pass %0d cycles",
        slots_run, worst_overhead, drain_latency, worst_pass_cycles);
  endtask

  initial begin
    string test_name;
    if (!$value$plusargs("drain=%d", drain_latency)) drain_latency = 6;
    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic";
    for (int profile = 0; profile < ML_PROFILES; profile++) begin
      profile_bus[PBUS_BITS*profile+PBUS_PERIOD_MS_LSB+:5] = 5'(profile == 1 || profile == 2 ? 20 :
                                                               profile == 3 ? 0 : 1);
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      m_state[channel] = M_DISABLED;
      m_generation[channel] = 0;
      m_profile[channel] = 0;
      m_tracked[channel] = 0;
      for (int word = 0; word < WORDS; word++) shadow_known[channel][word] = '0;
    end

    case (test_name)
      "traffic": run_traffic();
      "reset_hold": begin
        repeat (5) @(posedge clk);
        run_reset_hold();
      end
      "weil": run_weil();
      default: fail($sformatf("no test named %s", test_name));
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(2 * TIMEOUT_CYCLES);
    $display("TEST FAILED (time-out)");
    $finish;
  end

endmodule
