// Unit testbench of ml_sym against the symbol path model.
module ml_sym_tb;

  import ml_sym_tb_pkg::*;

  localparam int HalfPeriod = 940;
  localparam real ClockHz = 531.96e6;
  localparam int SymbolFigure = 48 * 100 * 10;  // symbols a second the decoder must take
  localparam int IdleCycles = 4;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sym_reg_request = 1'b0;
  logic ureg_write = 1'b0;
  logic [15:0] ureg_address = '0;
  logic [31:0] ureg_write_data = '0;
  logic sym_reg_done;
  logic sym_reg_error;
  logic [31:0] sym_reg_read_data;
  logic soft_valid = 1'b0;
  logic soft_ready;
  logic [47:0] soft_data = '0;
  logic [2:0] chan_event_valid = '0;
  logic [14:0] chan_event_channel = '0;
  logic [11:0] chan_event_generation = '0;
  logic sym_record_valid;
  logic [1:0] sym_record_beat;
  logic [127:0] sym_record_data;
  logic sym_record_ready = 1'b1;
  logic [1:0] sym_irq_event;
  logic sym_stale_event;

  always #(HalfPeriod) clk = ~clk;

  ml_sym u_dut (
      .clk                  (clk),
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

  // SCOREBOARD
  ml_sym_model model = new();
  ml_sym_confirm confirm = new();
  // L1C tests check against their own reference instead of the model.
  ml_l1c_reference l1c = new();
  bit own_reference = 1'b0;
  int unconfirmed_records = 0;
  int passed_windows = 0;
  bit [31:0] pending_config;
  bit [31:0] detect_setting;
  ml_sym_record_t got[$];
  ml_sym_record_t assembling;
  int errors = 0;
  int compared = 0;
  int ring_drops = 0;
  int irq_seen[2] = '{0, 0};
  int stale_seen = 0;
  int accepted_values = 0;
  longint cycle = 0;
  bit [3:0] generation[3][24];

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int b = 0; b < 3; b++) begin
        if (chan_event_valid[b]) begin
          model.event_in(b, chan_event_channel[5*b+:5], chan_event_generation[4*b+:4]);
          l1c.event_in(b, chan_event_channel[5*b+:5], chan_event_generation[4*b+:4]);
        end
      end
      // A configuration write reaches the model in the cycle the design writes its
      // array, so values on either side of it see the same settings in both.
      if (u_dut.u_regs.config_write) begin
        if (own_reference) l1c.configure(model.select[6:5], model.select[4:0], pending_config);
        else void'(model.reg_write(REG_SYM_CONFIG, pending_config));
      end
      if (soft_valid && soft_ready) begin
        if (own_reference) l1c.soft_in(soft_data);
        else model.soft_in(soft_data);
        accepted_values++;
      end
      if (sym_record_valid) begin
        assembling[128*sym_record_beat+:128] = sym_record_data;
        if (sym_record_beat == 2'd0 && !sym_record_ready) ring_drops++;
        if (sym_record_beat == 2'd3) got.push_back(assembling);
      end
      for (int i = 0; i < 2; i++) if (sym_irq_event[i]) irq_seen[i]++;
      if (sym_stale_event) stale_seen++;
    end
  end

  // Decoder step length, seen at the decoder's own ports
  longint step_start;
  int step_longest = 0;
  int step_shortest = 1 << 30;
  int value_longest = 0;
  longint value_start;
  logic ready_before = 1'b0;
  bit value_pending = 1'b0;

  always @(posedge clk) begin
    if (u_dut.u_viterbi.vit_start) step_start <= cycle;
    if (u_dut.u_viterbi.vit_done) begin
      if (cycle - step_start > step_longest) step_longest <= cycle - step_start;
      if (cycle - step_start < step_shortest) step_shortest <= cycle - step_start;
    end
    ready_before <= soft_ready;
    if (soft_valid && soft_ready) begin
      value_start   <= cycle;
      value_pending <= 1'b1;
    end else if (soft_ready && !ready_before && value_pending) begin
      value_pending <= 1'b0;
      if (cycle - value_start > value_longest) value_longest <= cycle - value_start;
    end
  end

  function automatic int values_per_symbol(int band, int channel);
    ml_sym_channel ch = model.channels[band][channel];
    return ch.state_mode == SYM_MODE_L5 && ch.state_short ? SYM_L5_VALUES : 1;
  endfunction

  // The unconfirmed count and the passed bit are also checked against the confirmation
  // rule on epochs, apart from the model.
  function automatic void check_confirmation(ref ml_sym_record_t from_design,
                                             input ml_sym_record_t expected);
    int band = expected[REC_BAND_LSB+:2];
    int channel = expected[REC_CHANNEL_LSB+:5];
    if (expected[REC_TYPE_LSB+:4] == REC_DECODED) begin
      int want = confirm.unconfirmed(expected, values_per_symbol(band, channel));
      int have = from_design[DECODED_UNCONFIRMED_LSB+:SYM_UNCONFIRMED_BITS];
      if (have != want)
        fail($sformatf("record %0d: %0d unconfirmed bits, expected %0d", compared, have, want));
      if (have != 0) unconfirmed_records++;
    end else if (expected[REC_TYPE_LSB+:4] == REC_DETECTION &&
                 expected[DETECTION_KIND_LSB+:2] == SYM_DETECTION_MESSAGE) begin
      bit want = ml_sym_confirm::passed(expected, detect_setting);
      if (from_design[DETECTION_PASS_BIT] != want)
        fail($sformatf(
             "record %0d: passed bit %0d, expected %0d",
             compared,
             from_design[DETECTION_PASS_BIT],
             want
             ));
      if (want) passed_windows++;
      confirm.message(expected);
    end
  endfunction

  // Records are compared in order as soon as both sides have them.
  always @(negedge clk) begin
    while (own_reference && got.size() > 0 && l1c.records.size() > 0) begin
      automatic ml_sym_record_t from_design = got.pop_front();
      automatic ml_sym_record_t expected = l1c.records.pop_front();
      compared++;
      if (from_design !== expected)
        fail($sformatf(
             "record %0d differs\n  from_design   %h\n  expected %h",
             compared,
             from_design[255:0],
             expected[255:0]
             ));
    end
    if (own_reference && got.size() > 0 && l1c.records.size() == 0) begin
      fail("from_design sent a record the L1C reference did not make");
      void'(got.pop_front());
    end
    while (!own_reference && got.size() > 0 && model.records.size() > 0) begin
      automatic ml_sym_record_t from_design = got.pop_front();
      automatic ml_sym_record_t expected = model.records.pop_front();
      compared++;
      check_confirmation(from_design, expected);
      if (from_design !== expected)
        fail($sformatf(
             "record %0d differs\n  from_design   %h\n  expected %h",
             compared,
             from_design[255:0],
             expected[255:0]
             ));
    end
    if (!own_reference && got.size() > 0 && model.records.size() == 0) begin
      fail("from_design sent a record the model did not make");
      void'(got.pop_front());
    end
  end

  // STIMULUS DRIVERS
  typedef struct {
    int band;
    int channel;
    bit [3:0] generation;
  } event_t;

  bit [47:0] soft_queue[$];
  bit soft_paired[$];
  event_t paired_events[$];
  event_t event_queue[$];
  int soft_gap_percent = 0;
  int ready_low_percent = 0;

  function automatic void push_soft(bit [47:0] word, bit paired = 1'b0);
    soft_queue.push_back(word);
    soft_paired.push_back(paired);
  endfunction

  // Events wait for the command hold after reset, as the schedulers do.
  int since_reset = 0;

  always @(posedge clk) since_reset <= rst_n ? since_reset + 1 : 0;

  // A paired event is presented in the same cycle as its soft value.
  always @(posedge clk) begin
    automatic event_t presented;
    automatic bit event_driven = 1'b0;
    chan_event_valid <= '0;
    if (!rst_n) begin
      soft_valid <= 1'b0;
    end else begin
      if (!soft_valid || soft_ready) begin
        if (soft_queue.size() > 0 && (soft_paired[0] || int'($urandom_range(
                0, 99
            )) >= soft_gap_percent)) begin
          soft_valid <= 1'b1;
          soft_data  <= soft_queue.pop_front();
          if (soft_paired.pop_front()) begin
            presented = paired_events.pop_front();
            event_driven = 1'b1;
          end
        end else begin
          soft_valid <= 1'b0;
        end
      end
      if (!event_driven && event_queue.size() > 0 && since_reset >= ML_GEN_CLEAR_CYCLES) begin
        presented = event_queue.pop_front();
        event_driven = 1'b1;
      end
      if (event_driven) begin
        chan_event_valid[presented.band] <= 1'b1;
        chan_event_channel[5*presented.band+:5] <= 5'(presented.channel);
        chan_event_generation[4*presented.band+:4] <= presented.generation;
      end
    end
    sym_record_ready <= int'($urandom_range(0, 99)) >= ready_low_percent;
  end

  task automatic tick(int count = 1);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_idle();
    int quiet = 0;
    while (quiet < IdleCycles) begin
      @(posedge clk);
      if (soft_queue.size() == 0 && !soft_valid && soft_ready && !sym_record_valid) quiet++;
      else quiet = 0;
    end
  endtask

  task automatic channel_event(int band, int channel);
    generation[band][channel]++;
    event_queue.push_back('{band, channel, generation[band][channel]});
    while (event_queue.size() > 0) @(posedge clk);
    @(posedge clk);
  endtask

  // REGISTER ACCESS
  localparam bit [31:0] DetectReset = 32'(POWER_DUMPS_RESET) << DETECT_POWER_DUMPS_LSB |
      32'(MESSAGE_STEPS_RESET) << DETECT_MESSAGE_STEPS_LSB |
      32'(CODED_SHIFT_RESET) << DETECT_CODED_SHIFT_LSB |
      32'(MESSAGE_LEVEL_RESET) << DETECT_MESSAGE_LEVEL_LSB;
  localparam bit [31:0] DetectFields =
      32'((1 << DETECT_WINDOW_BITS) - 1) << DETECT_POWER_DUMPS_LSB |
      32'((1 << DETECT_WINDOW_BITS) - 1) << DETECT_MESSAGE_STEPS_LSB |
      32'((1 << DETECT_SHIFT_BITS) - 1) << DETECT_CODED_SHIFT_LSB |
      32'((1 << DETECT_LEVEL_BITS) - 1) << DETECT_MESSAGE_LEVEL_LSB;

  always @(negedge rst_n) detect_setting = DetectReset;

  task automatic reg_access(bit write, bit [15:0] address, bit [31:0] data,
                            output bit [31:0] read_data, output bit error, input bit check = 1'b1);
    int waited = 0;
    bit [31:0] expected_data;
    bit expected_error;
    @(posedge clk);
    sym_reg_request <= 1'b1;
    ureg_write <= write;
    ureg_address <= address;
    ureg_write_data <= data;
    @(posedge clk);
    sym_reg_request <= 1'b0;
    ureg_write_data <= '0;
    if (write && address == REG_SYM_CONFIG && own_reference) begin
      expected_error = !l1c_config_legal(model.select, data);
      pending_config = data;
    end else if (write && address == REG_SYM_CONFIG) begin
      automatic int select_band = int'(model.select[6:5]);
      expected_error = !model.select_valid() || !ml_sym_model::config_legal(select_band, data);
      pending_config = data;
    end else if (write) begin
      expected_error = model.reg_write(address, data);
      if (address == REG_SYM_DETECT) detect_setting = data;
    end else begin
      expected_error = model.reg_read(address, expected_data);
    end
    while (!sym_reg_done) begin
      @(posedge clk);
      waited++;
      if (waited > 64) begin
        fail($sformatf("register %h gave no done within 64 cycles", address));
        break;
      end
    end
    read_data = sym_reg_read_data;
    error = sym_reg_error;
    if (check) begin
      if (error != expected_error)
        fail($sformatf(
             "register %h %s error %0d, model %0d",
             address,
             write ? "write" : "read",
             error,
             expected_error
             ));
      if (!write && !error && read_data != expected_data && !own_reference)
        fail($sformatf("register %h read %h, model %h", address, read_data, expected_data));
    end
  endtask

  task automatic reg_write(bit [15:0] address, bit [31:0] data);
    bit [31:0] unused;
    bit error;
    reg_access(1'b1, address, data, unused, error);
  endtask

  task automatic reg_read(bit [15:0] address, output bit [31:0] data);
    bit error;
    reg_access(1'b0, address, 32'd0, data, error);
  endtask

  task automatic configure(int band, int channel, bit [2:0] mode, bit short_dumps, int shift);
    reg_write(REG_SYM_SELECT, {25'd0, 2'(band), 5'(channel)});
    reg_write(REG_SYM_CONFIG, {24'd0, 4'(shift), short_dumps, mode});
  endtask

  function automatic bit [7:0] status_of(int band, int channel);
    return model.status(band, channel);
  endfunction

  task automatic read_status(int band, int channel, output bit [7:0] status);
    bit [31:0] data;
    reg_write(REG_SYM_SELECT, {25'd0, 2'(band), 5'(channel)});
    reg_read(REG_SYM_STATUS, data);
    status = data[7:0];
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    soft_queue.delete();
    soft_paired.delete();
    tick(3);
    model.reset();
    l1c.reset();
    confirm.clear();
    got.delete();
    foreach (generation[b, c]) generation[b][c] = '0;
    detect_setting = DetectReset;
    rst_n <= 1'b1;
  endtask

  // The mode table of the specification, for the L1C tests
  function automatic bit l1c_config_legal(bit [6:0] select, bit [31:0] data);
    int band = int'(select[6:5]);
    bit [2:0] mode = data[2:0];
    bit short_dumps = data[3];
    if (band == 3 || select[4:0] >= 24 || data[31:8] != 0) return 1'b0;
    case (mode)
      SYM_MODE_OFF: return 1'b1;
      SYM_MODE_CA: return band == ML_BAND_L1 || band == ML_BAND_L2;
      SYM_MODE_CM, SYM_MODE_DETECT: return band == ML_BAND_L2 && !short_dumps;
      SYM_MODE_L5: return band == ML_BAND_L5;
      SYM_MODE_L1C: return band == ML_BAND_L1 && !short_dumps;
      default: return 1'b0;
    endcase
  endfunction

  // SIGNALS
  // One channel's values, in epoch order, before interleaving.
  typedef struct {bit [47:0] words[$];} stream_t;

  bit message_bits[3][24] [$];
  int first_epoch [3][24];

  // Coded stream: message bits, encoded, symbols of one value (20 or 10 ms dumps)
  // or ten 1 ms values with the secondary code. Lost values keep their epoch.
  function automatic void coded_stream(
      ref stream_t stream, input int band, int channel, int bits, int amplitude, int sigma,
      int lose_permille, int values_per_symbol, bit [9:0] code, bit [6:0] g1, bit [6:0] g2,
      int epoch_start, bit coded = 1'b1, int skip_symbols = 0);
    ml_sym_encoder encoder = new(g1, g2);
    int epoch = epoch_start;
    bit symbols[$];
    message_bits[band][channel].delete();
    first_epoch[band][channel] = epoch_start;
    for (int k = 0; k < bits; k++) begin
      bit u = 1'($urandom_range(0, 1));
      bit c1;
      bit c2;
      message_bits[band][channel].push_back(u);
      if (coded) begin
        encoder.encode(u, c1, c2);
        symbols.push_back(c1);
        symbols.push_back(c2);
      end else begin
        symbols.push_back(u);
        symbols.push_back(1'($urandom_range(0, 1)));
      end
    end
    for (int s = skip_symbols; s < symbols.size(); s++) begin
      for (int v = 0; v < values_per_symbol; v++) begin
        int chip = values_per_symbol == 10 ? code[v] : 0;
        int level = (symbols[s] ^ chip[0]) ? -amplitude : amplitude;
        int value = clip16(level + gauss(sigma));
        // The first pair is never lost, so the pair phase starts right.
        if (epoch - epoch_start < 2 || int'($urandom_range(0, 999)) >= lose_permille)
          stream.words.push_back(
              soft_word(
              value, 16'(epoch), generation[band][channel], band, channel, SOFT_KIND_PROMPT));
        epoch++;
      end
    end
  endfunction

  // C/A stream: 50 bps bits as 1 ms values starting offset values into a bit.
  function automatic void ca_stream(ref stream_t stream, input int band, int channel, int bits,
                                    int offset, int amplitude, int sigma, int epoch_start,
                                    int lose_at = -1);
    int epoch = epoch_start;
    message_bits[band][channel].delete();
    first_epoch[band][channel] = epoch_start - offset;
    for (int k = 0; k < bits; k++) begin
      bit u = 1'($urandom_range(0, 1));
      message_bits[band][channel].push_back(u);
      for (int v = (k == 0 ? offset : 0); v < 20; v++) begin
        int value = clip16((u ? -amplitude : amplitude) + gauss(sigma));
        if (epoch != lose_at)
          stream.words.push_back(
              soft_word(
              value, 16'(epoch), generation[band][channel], band, channel, SOFT_KIND_PROMPT));
        epoch++;
      end
    end
  endfunction

  task automatic play(ref stream_t streams[$]);
    int left = 1;
    while (left > 0) begin
      left = 0;
      foreach (streams[i]) begin
        if (streams[i].words.size() > 0) begin
          push_soft(streams[i].words.pop_front());
          left++;
        end
      end
    end
  endtask

  // Decoded bits of every record of one channel against the message sent.
  int bit_errors;
  int bits_checked;
  ml_sym_record_t history[$];

  always @(posedge clk) begin
    if (rst_n && sym_record_valid && sym_record_beat == 2'd3) begin
      history.push_back(assembling);
      if ($test$plusargs("trace_records")) $display("record %h", assembling[127:0]);
    end
  end

  // Records before the pair phase is found may sit off the bit grid, and
  // off_grid_allowed skips them. Bits before first_index are not checked.
  function automatic void check_bits(int band, int channel, int span, int max_errors,
                                     int min_records, bit off_grid_allowed = 1'b0,
                                     int first_index = 0);
    int records = 0;
    int errors_here = 0;
    foreach (history[i]) begin
      ml_sym_record_t r = history[i];
      if (r[3:0] == REC_DECODED && r[5:4] == band && r[10:6] == channel) begin
        int start = int'(16'(r[31:16] - 16'(first_epoch[band][channel])));
        if (start % span != 0 && off_grid_allowed) continue;
        records++;
        if (start % span != 0) begin
          fail($sformatf(
               "channel %0d/%0d record epoch %0d is off the bit grid", band, channel, r[31:16]));
          continue;
        end
        for (int k = 0; k < 32; k++) begin
          int index = start / span + k;
          if (index >= first_index && index < message_bits[band][channel].size()) begin
            bits_checked++;
            if (r[64+k] != message_bits[band][channel][index]) errors_here++;
          end
        end
      end
    end
    bit_errors += errors_here;
    if (errors_here > max_errors)
      fail($sformatf("channel %0d/%0d: %0d decoded bit errors", band, channel, errors_here));
    if (records < min_records)
      fail($sformatf(
           "channel %0d/%0d: %0d decoded records, expected at least %0d",
           band,
           channel,
           records,
           min_records
           ));
  endfunction

  // TESTS
  bit [6:0] g1 = 7'o171;
  bit [6:0] g2 = 7'o133;
  bit [9:0] nh10 = 10'b1010110000;

  function automatic int gf2_gcd(int a, int b);
    while (b != 0) begin
      int remainder = a;
      while ($clog2(
          remainder + 1
      ) >= $clog2(
          b + 1
      ))
      remainder ^= b << ($clog2(remainder + 1) - $clog2(b + 1));
      a = b;
      b = remainder;
    end
    return a;
  endfunction

  task automatic setup_common();
    reg_write(REG_SYM_POLY, {17'd0, g2, 1'b0, g1});
    reg_write(REG_SYM_SYNC, {6'd0, nh10, 10'd0, 6'd16});
  endtask

  task automatic test_viterbi(bit random_polynomials);
    stream_t streams[$];
    if (random_polynomials) begin
      // Both generators have odd weight and both end taps, and they share no factor,
      // so the code is not catastrophic.
      do begin
        g1 = 7'($urandom_range(0, 127)) | 7'h41;
        g2 = 7'($urandom_range(0, 127)) | 7'h41;
      end while (!(^g1) || !(^g2) || g1 == g2 || g1 == 7'o171 || gf2_gcd(
          g1, g2
      ) != 1);
    end
    setup_common();
    for (int c = 0; c < 6; c++) begin
      stream_t stream;
      channel_event(ML_BAND_L2, c);
      configure(ML_BAND_L2, c, SYM_MODE_CM, 1'b0, 7);
      coded_stream(stream, ML_BAND_L2, c, 400, 900, c < 3 ? 300 : 500, c == 5 ? 20 : 0, 1, '0, g1,
                   g2, 1);
      streams.push_back(stream);
      channel_event(ML_BAND_L5, c);
      configure(ML_BAND_L5, c, SYM_MODE_L5, 1'b0, 7);
      coded_stream(stream, ML_BAND_L5, c, 400, 900, 400, c == 4 ? 30 : 0, 1, '0, g1, g2, 1);
      streams.push_back(stream);
    end
    // weak channels with many erasures, where ties between paths are common
    for (int c = 6; c < 9; c++) begin
      stream_t stream;
      channel_event(ML_BAND_L2, c);
      configure(ML_BAND_L2, c, SYM_MODE_CM, 1'b0, 7);
      coded_stream(stream, ML_BAND_L2, c, 400, 300, 500, 150, 1, '0, g1, g2, 1);
      streams.push_back(stream);
    end
    play(streams);
    // new quantization shifts while the channels decode
    tick(30000);
    configure(ML_BAND_L2, 1, SYM_MODE_CM, 1'b0, 6);
    configure(ML_BAND_L5, 1, SYM_MODE_L5, 1'b0, 8);
    wait_idle();
    for (int c = 0; c < 6; c++) begin
      check_bits(ML_BAND_L2, c, 2, c == 5 ? 40 : 4, 8);
      check_bits(ML_BAND_L5, c, 2, c == 4 ? 40 : 4, 8);
    end
  endtask

  task automatic test_bit_sync();
    stream_t streams[$];
    bit [7:0] status;
    setup_common();
    for (int c = 0; c < 4; c++) begin
      stream_t stream;
      channel_event(c < 2 ? ML_BAND_L1 : ML_BAND_L2, c);
      configure(c < 2 ? ML_BAND_L1 : ML_BAND_L2, c, SYM_MODE_CA, 1'b1, 0);
      ca_stream(stream, c < 2 ? ML_BAND_L1 : ML_BAND_L2, c, 120, int'($urandom_range(0, 19)), 2000,
                c == 3 ? 1500 : 600, 1);
      streams.push_back(stream);
    end
    play(streams);
    wait_idle();
    for (int c = 0; c < 4; c++) begin
      read_status(c < 2 ? ML_BAND_L1 : ML_BAND_L2, c, status);
      if (!status[STATUS_SYNC_BIT]) fail($sformatf("C/A channel %0d not in bit sync", c));
      check_bits(c < 2 ? ML_BAND_L1 : ML_BAND_L2, c, 20, 2, 2);
    end
  endtask

  task automatic test_lost_value();
    stream_t streams[$];
    stream_t stream;
    bit [31:0] erased_before;
    bit [31:0] erased_after;
    setup_common();
    reg_read(REG_SYM_COUNTER_BASE + 4 * SYM_COUNT_ERASED, erased_before);

    // C/A after sync, one value lost in the middle of a bit
    channel_event(ML_BAND_L1, 3);
    configure(ML_BAND_L1, 3, SYM_MODE_CA, 1'b1, 0);
    ca_stream(stream, ML_BAND_L1, 3, 240, 7, 2000, 300, 1, 3407);
    streams.push_back(stream);

    // L5 with 1 ms dumps and the secondary code, one value lost after alignment
    stream.words.delete();
    channel_event(ML_BAND_L5, 7);
    configure(ML_BAND_L5, 7, SYM_MODE_L5, 1'b1, 10);
    reg_write(REG_SYM_DETECT, {13'd0, 3'd5, 8'd16, 8'd32});
    coded_stream(stream, ML_BAND_L5, 7, 200, 900, 200, 0, 10, nh10, g1, g2, 1);
    stream.words.delete(1200);
    streams.push_back(stream);

    // L2C CM, one symbol lost
    stream.words.delete();
    channel_event(ML_BAND_L2, 9);
    configure(ML_BAND_L2, 9, SYM_MODE_CM, 1'b0, 7);
    coded_stream(stream, ML_BAND_L2, 9, 200, 900, 250, 0, 1, '0, g1, g2, 1);
    stream.words.delete(150);
    streams.push_back(stream);

    play(streams);
    wait_idle();
    reg_read(REG_SYM_COUNTER_BASE + 4 * SYM_COUNT_ERASED, erased_after);
    if (erased_after - erased_before != 3)
      fail($sformatf("%0d zero values placed for three lost values", erased_after - erased_before));
    check_bits(ML_BAND_L1, 3, 20, 1, 5);
    check_bits(ML_BAND_L5, 7, 20, 0, 2, 1'b1, 64);
    check_bits(ML_BAND_L2, 9, 2, 2, 4);
  endtask

  task automatic test_detect_l2();
    bit [7:0] status;
    int epoch = 1;
    setup_common();
    reg_write(REG_SYM_DETECT, {13'd0, 3'd5, 8'd64, 8'd20});
    channel_event(ML_BAND_L2, 4);
    configure(ML_BAND_L2, 4, SYM_MODE_DETECT, 1'b0, 0);
    // L2C first, then C/A appears on L2 in the middle of the track
    for (int d = 0; d < 200; d++) begin
      bit ca = d >= 90;
      int data_power = ca ? 200 + int'($urandom_range(
          0, 200
      )) : 5000 + int'($urandom_range(
          0, 900
      ));
      int pilot_power = ca ? 6000 + int'($urandom_range(
          0, 900
      )) : 150 + int'($urandom_range(
          0, 250
      ));
      push_soft(
          soft_word(
          data_power, 16'(epoch), generation[ML_BAND_L2][4], ML_BAND_L2, 4, SOFT_KIND_DATA_POWER));
      push_soft(
          soft_word(
          pilot_power, 16'(epoch), generation[ML_BAND_L2][4], ML_BAND_L2, 4, SOFT_KIND_PILOT_POWER
          ));
      if (d % 7 == 0)
        push_soft(soft_word(
                  1000, 16'(epoch), generation[ML_BAND_L2][4], ML_BAND_L2, 4, SOFT_KIND_PROMPT));
      epoch++;
    end
    wait_idle();
    read_status(ML_BAND_L2, 4, status);
    if (status[STATUS_L2_LSB+:2] != SYM_L2_CA) fail("C/A on L2 was not detected");

    // windows exactly at the ratio of two, which stay undecided
    for (int w = 0; w < 2; w++) begin
      for (int d = 0; d < 20; d++) begin
        push_soft(soft_word(
                  w == 0 ? 1000 : 2000,
                  16'(epoch),
                  generation[ML_BAND_L2][4],
                  ML_BAND_L2,
                  4,
                  SOFT_KIND_DATA_POWER
                  ));
        push_soft(soft_word(
                  w == 0 ? 2000 : 1000,
                  16'(epoch),
                  generation[ML_BAND_L2][4],
                  ML_BAND_L2,
                  4,
                  SOFT_KIND_PILOT_POWER
                  ));
        epoch++;
      end
      wait_idle();
      read_status(ML_BAND_L2, 4, status);
      if (status[STATUS_L2_LSB+:2] != SYM_L2_UNDECIDED) fail("a ratio of exactly two was decided");
    end
    begin
      int l2c_windows = 0;
      int ca_windows = 0;
      foreach (history[i]) begin
        if (history[i][3:0] == REC_DETECTION && history[i][17:16] == SYM_DETECTION_L2) begin
          if (history[i][21:20] == SYM_L2_L2C) l2c_windows++;
          if (history[i][21:20] == SYM_L2_CA) ca_windows++;
        end
      end
      if (l2c_windows != 4 || ca_windows != 5)
        fail($sformatf("L2 detection windows: %0d L2C, %0d C/A", l2c_windows, ca_windows));
    end
  endtask

  task automatic test_coded_uncoded();
    stream_t streams[$];
    stream_t stream;
    bit [7:0] status;
    setup_common();
    reg_write(REG_SYM_DETECT, {13'd0, 3'd5, 8'd64, 8'd32});
    // uncoded NAV on CM
    channel_event(ML_BAND_L2, 1);
    configure(ML_BAND_L2, 1, SYM_MODE_CM, 1'b0, 7);
    coded_stream(stream, ML_BAND_L2, 1, 300, 900, 250, 0, 1, '0, g1, g2, 1, 1'b0);
    streams.push_back(stream);
    // coded, entered one symbol into a pair
    stream.words.delete();
    channel_event(ML_BAND_L2, 2);
    configure(ML_BAND_L2, 2, SYM_MODE_CM, 1'b0, 7);
    coded_stream(stream, ML_BAND_L2, 2, 400, 900, 250, 0, 1, '0, g1, g2, 1, 1'b1, 1);
    streams.push_back(stream);
    // coded, in phase
    stream.words.delete();
    channel_event(ML_BAND_L2, 3);
    configure(ML_BAND_L2, 3, SYM_MODE_CM, 1'b0, 7);
    coded_stream(stream, ML_BAND_L2, 3, 400, 900, 250, 0, 1, '0, g1, g2, 1);
    streams.push_back(stream);
    // no signal at all: every symbol is erased and no window can pass
    stream.words.delete();
    channel_event(ML_BAND_L2, 4);
    configure(ML_BAND_L2, 4, SYM_MODE_CM, 1'b0, 7);
    for (int e = 1; e <= 300; e++)
      stream.words.push_back(
          soft_word(0, 16'(e), generation[ML_BAND_L2][4], ML_BAND_L2, 4, SOFT_KIND_PROMPT));
    streams.push_back(stream);
    play(streams);
    wait_idle();
    read_status(ML_BAND_L2, 1, status);
    if (status[STATUS_MESSAGE_LSB+:2] != SYM_MESSAGE_UNCODED) fail("uncoded message not detected");
    read_status(ML_BAND_L2, 4, status);
    if (status[STATUS_MESSAGE_LSB+:2] != SYM_MESSAGE_UNCODED) fail("erased symbols taken as coded");
    read_status(ML_BAND_L2, 2, status);
    if (status[STATUS_MESSAGE_LSB+:2] != SYM_MESSAGE_CODED || !status[STATUS_PAIR_BIT])
      fail($sformatf("coded message off by one symbol: status %h", status));
    read_status(ML_BAND_L2, 3, status);
    if (status[STATUS_MESSAGE_LSB+:2] != SYM_MESSAGE_CODED || status[STATUS_PAIR_BIT])
      fail($sformatf("coded message in phase: status %h", status));
    check_bits(ML_BAND_L2, 3, 2, 2, 8);
  endtask

  task automatic test_stale();
    stream_t streams[$];
    stream_t stream;
    int stale_before = stale_seen;
    bit [31:0] value_word;
    setup_common();
    channel_event(ML_BAND_L2, 6);
    configure(ML_BAND_L2, 6, SYM_MODE_CM, 1'b0, 7);
    coded_stream(stream, ML_BAND_L2, 6, 60, 900, 200, 0, 1, '0, g1, g2, 1);
    streams.push_back(stream);
    play(streams);
    wait_idle();

    // values of the old generation after a disable
    channel_event(ML_BAND_L2, 6);
    for (int k = 0; k < 5; k++)
      push_soft(soft_word(
                700, 16'(200 + k), generation[ML_BAND_L2][6] - 4'd1, ML_BAND_L2, 6, SOFT_KIND_PROMPT
                ));
    wait_idle();

    begin
      bit [7:0] status;
      read_status(ML_BAND_L2, 6, status);
      if (status != 0) fail("status of a channel with stale state is not 0");
    end

    // a value and an event for its channel in the same cycle
    generation[ML_BAND_L2][6]++;
    paired_events.push_back('{ML_BAND_L2, 6, generation[ML_BAND_L2][6]});
    push_soft(soft_word(
              600, 16'd300, generation[ML_BAND_L2][6] - 4'd1, ML_BAND_L2, 6, SOFT_KIND_PROMPT),
              1'b1);
    wait_idle();

    // new generation: the old state counts as stale once, then decoding restarts
    stream.words.delete();
    streams.delete();
    coded_stream(stream, ML_BAND_L2, 6, 80, 900, 200, 0, 1, '0, g1, g2, 500);
    streams.push_back(stream);
    play(streams);

    // an event while a value of the channel is in process
    stream.words.delete();
    wait_idle();
    push_soft(soft_word(-800, 16'd660, generation[ML_BAND_L2][6], ML_BAND_L2, 6, SOFT_KIND_PROMPT));
    push_soft(soft_word(-800, 16'd661, generation[ML_BAND_L2][6], ML_BAND_L2, 6, SOFT_KIND_PROMPT));
    tick(3);
    channel_event(ML_BAND_L2, 6);
    wait_idle();
    push_soft(soft_word(800, 16'd662, generation[ML_BAND_L2][6], ML_BAND_L2, 6, SOFT_KIND_PROMPT));
    wait_idle();
    if (stale_seen - stale_before < 7)
      fail($sformatf("only %0d stale events", stale_seen - stale_before));
    reg_read(REG_SYM_COUNTER_BASE + 4 * SYM_COUNT_STALE, value_word);
  endtask

  task automatic test_registers();
    bit [31:0] data;
    bit error;
    // reset values and read-back
    reg_read(REG_SYM_POLY, data);
    reg_read(REG_SYM_SYNC, data);
    reg_read(REG_SYM_DETECT, data);
    if (data != DetectReset)
      fail($sformatf("SYM_DETECT after reset %h, expected %h", data, DetectReset));
    reg_write(REG_SYM_POLY, 32'hFFFF_FFFF);
    reg_read(REG_SYM_POLY, data);
    reg_write(REG_SYM_DETECT, 32'h0007_4020);
    reg_read(REG_SYM_DETECT, data);
    reg_write(REG_SYM_DETECT, 32'hFFFF_FFFF);
    reg_read(REG_SYM_DETECT, data);
    if (data != DetectFields)
      fail($sformatf("SYM_DETECT of all ones read %h, expected %h", data, DetectFields));
    reg_write(REG_SYM_DETECT, 32'h0095_4010);
    reg_read(REG_SYM_DETECT, data);
    if (data != 32'h0095_4010) fail($sformatf("SYM_DETECT read %h, expected 00954010", data));
    // undefined addresses
    begin
      bit [15:0] undefined[5] = '{16'h070C, 16'h071C, 16'h0740, 16'h07FC, 16'h0780};
      foreach (undefined[i]) begin
        reg_access(1'b0, undefined[i], 0, data, error);
        reg_access(1'b1, undefined[i], 32'h1234, data, error);
      end
    end
    // configurations that the mode table refuses
    for (int band = 0; band < 4; band++) begin
      for (int mode = 0; mode < 8; mode++) begin
        reg_write(REG_SYM_SELECT, {25'd0, 2'(band), 5'(band == 3 ? 1 : 5)});
        reg_access(1'b1, REG_SYM_CONFIG, {24'd0, 4'd3, 1'(mode & 1), 3'(mode)}, data, error);
        reg_access(1'b0, REG_SYM_CONFIG, 0, data, error);
        reg_access(1'b0, REG_SYM_STATUS, 0, data, error);
      end
    end
    reg_write(REG_SYM_SELECT, {25'd0, 2'd1, 5'd24});
    reg_access(1'b1, REG_SYM_CONFIG, 32'd1, data, error);
    reg_access(1'b0, REG_SYM_STATUS, 0, data, error);
    reg_access(1'b1, REG_SYM_STATUS, 32'd3, data, error);
    reg_write(REG_SYM_SELECT, {25'd0, 2'd1, 5'd2});
    reg_access(1'b1, REG_SYM_CONFIG, 32'h100, data, error);
    // read-only registers ignore writes
    reg_access(1'b1, REG_SYM_STATUS, 32'hFF, data, error);
    reg_access(1'b1, REG_SYM_COUNTER_BASE + 8, 32'hFF, data, error);
    for (int k = 0; k < SYM_COUNTERS; k++) reg_read(REG_SYM_COUNTER_BASE + 16'(4 * k), data);

    // reset in mid-traffic, then an access in the first cycle after it
    begin
      stream_t streams[$];
      stream_t stream;
      setup_common();
      channel_event(ML_BAND_L5, 2);
      configure(ML_BAND_L5, 2, SYM_MODE_L5, 1'b0, 7);
      coded_stream(stream, ML_BAND_L5, 2, 100, 900, 200, 0, 1, '0, g1, g2, 1);
      streams.push_back(stream);
      play(streams);
      tick(3000);
      rst_n <= 1'b0;
      soft_queue.delete();
      soft_paired.delete();
      tick(2);
      model.reset();
      confirm.clear();
      got.delete();
      foreach (generation[b, c]) generation[b][c] = '0;
      @(posedge clk);
      rst_n <= 1'b1;
      sym_reg_request <= 1'b1;
      ureg_write <= 1'b0;
      ureg_address <= REG_SYM_CONFIG;
      @(posedge clk);
      sym_reg_request <= 1'b0;
      begin
        int waited = 1;
        while (!sym_reg_done) begin
          @(posedge clk);
          waited++;
        end
        if (waited > 40 || sym_reg_error || sym_reg_read_data != 0)
          fail($sformatf(
               "config read after reset: %0d cycles, error %0d, data %h",
               waited,
               sym_reg_error,
               sym_reg_read_data
               ));
      end
      // soft values wait for the clear
      push_soft(soft_word(5, 16'd1, 4'd0, ML_BAND_L5, 2, SOFT_KIND_PROMPT));
      wait_idle();
      for (int k = 0; k < SYM_COUNTERS; k++) reg_read(REG_SYM_COUNTER_BASE + 16'(4 * k), data);
      setup_common();
      configure(ML_BAND_L5, 2, SYM_MODE_L5, 1'b0, 7);
      read_status(ML_BAND_L5, 2, data[7:0]);
    end
  endtask

  task automatic test_throughput();
    stream_t streams[$];
    longint start_cycle;
    longint cycles;
    int values_before;
    bit [31:0] steps_before;
    bit [31:0] steps_after;
    real cycles_per_value;
    real capacity;
    setup_common();
    for (int c = 0; c < 24; c++) begin
      stream_t stream;
      channel_event(ML_BAND_L2, c);
      configure(ML_BAND_L2, c, SYM_MODE_CM, 1'b0, 7);
      coded_stream(stream, ML_BAND_L2, c, 80, 900, 300, 0, 1, '0, g1, g2, 1);
      streams.push_back(stream);
      stream.words.delete();
      channel_event(ML_BAND_L5, c);
      configure(ML_BAND_L5, c, SYM_MODE_L5, 1'b0, 7);
      coded_stream(stream, ML_BAND_L5, c, 80, 900, 300, 0, 1, '0, g1, g2, 1);
      streams.push_back(stream);
    end
    reg_read(REG_SYM_COUNTER_BASE + 4 * SYM_COUNT_STEPS, steps_before);
    wait_idle();
    values_before = accepted_values;
    start_cycle   = cycle;
    play(streams);
    wait_idle();
    cycles = cycle - start_cycle - IdleCycles;
    reg_read(REG_SYM_COUNTER_BASE + 4 * SYM_COUNT_STEPS, steps_after);
    cycles_per_value = real'(cycles) / real'(accepted_values - values_before);
    capacity = ClockHz / cycles_per_value;
    $display(
        "THROUGHPUT: %0d symbols of 48 channels in %0d cycles, %.1f cycles a symbol, %0d steps",
        accepted_values - values_before, cycles, cycles_per_value, steps_after - steps_before);
    $display(
        "THROUGHPUT: %.0f symbols/s, figure %0d symbols/s (48 channels x 100 x 10), margin %.1f",
        capacity, SymbolFigure, capacity / SymbolFigure);
    $display("THROUGHPUT: decoder step %0d to %0d cycles, longest value %0d cycles", step_shortest,
             step_longest, value_longest);
    if (capacity < SymbolFigure) fail("decoder throughput below the figure");
    for (int c = 0; c < 24; c++) check_bits(ML_BAND_L2, c, 2, 3, 1);
  endtask

  // Decoder records of one channel and generation against the message sent. A bit
  // that the record does not mark unconfirmed must be right, and a record decoded in
  // the wrong pair phase must be unconfirmed throughout. Records from slip_epoch on
  // sit on a grid one symbol earlier.
  int wrong_phase_records = 0;
  int partial_records = 0;
  int confirmed_bits = 0;
  int unconfirmed_bits = 0;
  int unconfirmed_errors = 0;

  function automatic void check_confirmed(int band, int channel, bit [3:0] record_generation,
                                          int span, int min_records, int slip_epoch = -1);
    int records = 0;
    foreach (history[i]) begin
      ml_sym_record_t r = history[i];
      if (r[3:0] == REC_DECODED && r[5:4] == band && r[10:6] == channel &&
          r[14:11] == record_generation && r[DECODED_SOURCE_LSB+:2] == SYM_SOURCE_VITERBI) begin
        int unconfirmed = r[DECODED_UNCONFIRMED_LSB+:SYM_UNCONFIRMED_BITS];
        int origin = first_epoch[band][channel];
        int start;
        if (slip_epoch >= 0 && r[31:16] >= 16'(slip_epoch)) origin -= span / 2;
        start = int'(16'(r[31:16] - 16'(origin)));
        records++;
        if (unconfirmed > 0 && unconfirmed < SYM_RECORD_BITS) partial_records++;
        if (start % span != 0) begin
          wrong_phase_records++;
          if (unconfirmed != SYM_RECORD_BITS)
            fail($sformatf(
                 "channel %0d/%0d record at epoch %0d is out of pair phase with %0d unconfirmed bits",
                 band,
                 channel,
                 r[31:16],
                 unconfirmed
                 ));
          continue;
        end
        for (int k = 0; k < SYM_RECORD_BITS; k++) begin
          int index = start / span + k;
          bit right = index < message_bits[band][channel].size() &&
              r[64+k] == message_bits[band][channel][index];
          if (k < SYM_RECORD_BITS - unconfirmed) begin
            confirmed_bits++;
            if (!right)
              fail($sformatf(
                   "channel %0d/%0d record at epoch %0d: confirmed bit %0d is wrong",
                   band,
                   channel,
                   r[31:16],
                   k
                   ));
          end else begin
            unconfirmed_bits++;
            if (!right) unconfirmed_errors++;
          end
        end
      end
    end
    if (records < min_records)
      fail($sformatf(
           "channel %0d/%0d: %0d decoder records, expected at least %0d",
           band,
           channel,
           records,
           min_records
           ));
  endfunction

  // Coded channels started out of pair phase, slipping a symbol in mid-track and
  // disabled in mid-window. A window of 63 steps ends on the step that fills the
  // first record.
  task automatic test_unconfirmed();
    stream_t streams[$];
    stream_t stream;
    stream_t rest;
    bit [3:0] old_generation;
    int slip_epoch;
    setup_common();
    reg_write(REG_SYM_DETECT, {13'd0, 3'd5, 8'd63, 8'd32});

    // out of pair phase from the first symbol
    channel_event(ML_BAND_L2, 10);
    configure(ML_BAND_L2, 10, SYM_MODE_CM, 1'b0, 7);
    coded_stream(stream, ML_BAND_L2, 10, 300, 900, 150, 0, 1, '0, g1, g2, 1, 1'b1, 1);
    first_epoch[ML_BAND_L2][10] = 0;
    streams.push_back(stream);

    // L5 with 1 ms dumps, out of pair phase, so records span 640 values
    stream.words.delete();
    channel_event(ML_BAND_L5, 10);
    configure(ML_BAND_L5, 10, SYM_MODE_L5, 1'b1, 10);
    coded_stream(stream, ML_BAND_L5, 10, 200, 900, 150, 0, 10, nh10, g1, g2, 1, 1'b1, 1);
    first_epoch[ML_BAND_L5][10] = 1 - SYM_L5_VALUES;
    streams.push_back(stream);

    // one symbol lost without a gap in the epochs, just after the second window
    stream.words.delete();
    channel_event(ML_BAND_L2, 12);
    configure(ML_BAND_L2, 12, SYM_MODE_CM, 1'b0, 7);
    coded_stream(stream, ML_BAND_L2, 12, 400, 900, 150, 0, 1, '0, g1, g2, 1);
    slip_epoch = 1 + 2 * 126 + 1;
    stream.words.delete(slip_epoch - 1);
    for (int k = slip_epoch - 1; k < stream.words.size(); k++)
      stream.words[k][SOFT_EPOCH_LSB+:16] = stream.words[k][SOFT_EPOCH_LSB+:16] - 16'd1;
    streams.push_back(stream);

    // in phase, then disabled in the second window
    stream.words.delete();
    channel_event(ML_BAND_L2, 11);
    configure(ML_BAND_L2, 11, SYM_MODE_CM, 1'b0, 7);
    coded_stream(stream, ML_BAND_L2, 11, 300, 900, 150, 0, 1, '0, g1, g2, 1);
    while (stream.words.size() > 200) rest.words.push_front(stream.words.pop_back());
    streams.push_back(stream);

    play(streams);
    wait_idle();
    old_generation = generation[ML_BAND_L2][11];
    check_confirmed(ML_BAND_L2, 11, old_generation, 2, 2);
    channel_event(ML_BAND_L2, 11);
    streams.delete();
    streams.push_back(rest);
    stream.words.delete();
    coded_stream(stream, ML_BAND_L2, 11, 300, 900, 150, 0, 1, '0, g1, g2, 1000);
    streams.push_back(stream);
    play(streams);
    wait_idle();

    check_confirmed(ML_BAND_L2, 10, generation[ML_BAND_L2][10], 2, 6);
    check_confirmed(ML_BAND_L5, 10, generation[ML_BAND_L5][10], 2 * SYM_L5_VALUES, 3);
    check_confirmed(ML_BAND_L2, 12, generation[ML_BAND_L2][12], 2, 8, slip_epoch);
    check_confirmed(ML_BAND_L2, 11, generation[ML_BAND_L2][11], 2, 6);
    if (wrong_phase_records == 0) fail("no record out of pair phase");
    if (partial_records == 0) fail("no record with both confirmed and unconfirmed bits");
    // A record whose last bit leaves on the step that ends a passing window
    begin
      int boundaries = 0;
      for (int i = 0; i + 1 < history.size(); i++) begin
        ml_sym_record_t r = history[i];
        ml_sym_record_t next = history[i+1];
        if (r[3:0] == REC_DECODED && r[DECODED_SOURCE_LSB+:2] == SYM_SOURCE_VITERBI &&
            next[3:0] == REC_DETECTION && next[DETECTION_KIND_LSB+:2] == SYM_DETECTION_MESSAGE &&
            next[DETECTION_PASS_BIT] && next[10:4] == r[10:4] &&
            next[DETECTION_EPOCH_LSB+:16] == r[31:16] + 16'(2 * (SYM_RECORD_BITS + 31) - 1))
          boundaries++;
      end
      if (boundaries == 0) fail("no window ended on the step that filled a record");
      $display("UNCONFIRMED: %0d windows ended on the step that filled a record", boundaries);
    end
    $display("UNCONFIRMED: %0d records out of pair phase, %0d partly confirmed",
             wrong_phase_records, partial_records);
    $display("UNCONFIRMED: %0d confirmed bits right, %0d unconfirmed bits with %0d wrong",
             confirmed_bits, unconfirmed_bits, unconfirmed_errors);
  endtask

  // MESSAGE LEVEL
  // Clean coded messages in pair phase whose symbols quantize to known magnitudes, so
  // the first window of each channel has no growth and a magnitude sum set in advance.
  function automatic void set_magnitude(ref stream_t stream, input int index, int amplitude);
    bit negative = stream.words[index][SOFT_VALUE_LSB+15];
    stream.words[index][SOFT_VALUE_LSB+:16] = 16'(negative ? -amplitude : amplitude);
  endfunction

  function automatic bit first_window(int band, int channel, output ml_sym_record_t found);
    foreach (history[i]) begin
      ml_sym_record_t r = history[i];
      if (r[REC_TYPE_LSB+:4] == REC_DETECTION &&
          r[DETECTION_KIND_LSB+:2] == SYM_DETECTION_MESSAGE && r[REC_BAND_LSB+:2] == band &&
          r[REC_CHANNEL_LSB+:5] == channel) begin
        found = r;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void expect_window(int channel, int magnitude, bit pass, string what);
    ml_sym_record_t r;
    int growth;
    int have;
    if (!first_window(ML_BAND_L2, channel, r)) begin
      fail($sformatf("%s: no message record", what));
      return;
    end
    growth = r[DETECTION_FIRST_LSB+:32];
    have   = r[DETECTION_SECOND_LSB+:32];
    if (growth != 0 || have != magnitude || r[DETECTION_PASS_BIT] != pass)
      fail($sformatf(
           "%s: first window growth %0d, magnitude %0d, passed %0d, expected 0, %0d, %0d",
           what,
           growth,
           have,
           r[DETECTION_PASS_BIT],
           magnitude,
           pass
           ));
    $display("MESSAGE LEVEL: %s, growth %0d, magnitude %0d, limit %0d, passed %0d", what, growth,
             have, ml_sym_confirm::message_limit(detect_setting), r[DETECTION_PASS_BIT]);
  endfunction

  task automatic expect_message(int channel, bit [1:0] message, string what);
    bit [7:0] status;
    read_status(ML_BAND_L2, channel, status);
    if (status[STATUS_MESSAGE_LSB+:2] != message)
      fail($sformatf(
           "%s: message result %0d, expected %0d", what, status[STATUS_MESSAGE_LSB+:2], message));
  endtask

  task automatic level_channel(ref stream_t stream, input int channel, int bits, int amplitude);
    stream.words.delete();
    channel_event(ML_BAND_L2, channel);
    configure(ML_BAND_L2, channel, SYM_MODE_CM, 1'b0, 7);
    coded_stream(stream, ML_BAND_L2, channel, bits, amplitude, 0, 0, 1, '0, g1, g2, 1);
  endtask

  task automatic test_message_level();
    stream_t streams[$];
    stream_t stream;
    bit [31:0] data;
    setup_common();

    // level 4 over 32 steps, so a window needs a magnitude sum of 128
    reg_write(REG_SYM_DETECT, {8'd0, 4'd4, 1'b0, 3'd5, 8'd32, 8'd32});
    reg_read(REG_SYM_DETECT, data);
    level_channel(stream, 1, 100, 150);
    streams.push_back(stream);
    level_channel(stream, 2, 100, 300);
    streams.push_back(stream);
    level_channel(stream, 3, 100, 300);
    set_magnitude(stream, 10, 150);
    streams.push_back(stream);
    play(streams);
    wait_idle();
    expect_window(1, 64, 1'b0, "magnitude 1 a symbol at level 4");
    expect_window(2, 128, 1'b1, "magnitude 2 a symbol at level 4");
    expect_window(3, 127, 1'b0, "one symbol short of level 4");
    expect_message(1, SYM_MESSAGE_UNCODED, "magnitude 1 a symbol at level 4");
    expect_message(2, SYM_MESSAGE_CODED, "magnitude 2 a symbol at level 4");
    check_bits(ML_BAND_L2, 2, 2, 0, 2);

    // level 0 turns the condition off
    streams.delete();
    reg_write(REG_SYM_DETECT, {8'd0, 4'd0, 1'b0, 3'd5, 8'd32, 8'd32});
    level_channel(stream, 4, 100, 150);
    streams.push_back(stream);
    play(streams);
    wait_idle();
    expect_window(4, 64, 1'b1, "magnitude 1 a symbol at level 0");
    expect_message(4, SYM_MESSAGE_CODED, "magnitude 1 a symbol at level 0");

    // a window length of 0 is 256 steps, so level 1 needs a sum of 256
    streams.delete();
    reg_write(REG_SYM_DETECT, {8'd0, 4'd1, 1'b0, 3'd5, 8'd0, 8'd32});
    level_channel(stream, 5, 300, 150);
    for (int k = 255; k < stream.words.size(); k++) set_magnitude(stream, k, 60);
    streams.push_back(stream);
    level_channel(stream, 6, 300, 150);
    for (int k = 256; k < stream.words.size(); k++) set_magnitude(stream, k, 60);
    streams.push_back(stream);
    play(streams);
    wait_idle();
    expect_window(5, 255, 1'b0, "255 symbols of magnitude 1 in 256 steps at level 1");
    expect_window(6, 256, 1'b1, "256 symbols of magnitude 1 in 256 steps at level 1");
  endtask

  // L1C SOFT SYMBOLS
  // Data symbols of 10 ms with lost epochs, checked against the L1C reference
  // and, apart from it, by the sign of each symbol against the bit sent.
  typedef struct {
    int band;
    int channel;
    int first;
    int shift;
    bit bits[$];
    int values[$];
    bit lost[$];
  } l1c_sent_t;

  l1c_sent_t l1c_sent[$];
  int l1c_symbols_checked = 0;
  int l1c_erasures_seen = 0;

  // Symbols from epoch first on, lost_permille of them missing. Gaps stay within
  // SYM_GAP_MAX, and a few values are set to the ends of the value range.
  function automatic void l1c_stream(ref stream_t stream, input int band, int channel, int symbols,
                                     int amplitude, int sigma, int lose_permille, int first,
                                     int shift);
    l1c_sent_t sent;
    int run = 0;
    sent.band = band;
    sent.channel = channel;
    sent.first = first;
    sent.shift = shift;
    for (int k = 0; k < symbols; k++) begin
      bit u = 1'($urandom_range(0, 1));
      int value = clip16((u ? -amplitude : amplitude) + gauss(sigma));
      bit lose = k > 0 && k < symbols - 1 && run < SYM_GAP_MAX && int'($urandom_range(
          0, 999
      )) < lose_permille;
      if (k % 37 == 5) value = u ? -32768 : 32767;
      run = lose ? run + 1 : 0;
      sent.bits.push_back(u);
      sent.values.push_back(value);
      sent.lost.push_back(lose);
      if (!lose)
        stream.words.push_back(
            soft_word(
            value, 16'(first + k), generation[band][channel], band, channel, SOFT_KIND_PROMPT));
    end
    l1c_sent.push_back(sent);
  endfunction

  // Every symbol of the channel's records of one generation against the value sent
  // at its epoch, and its sign against the bit
  function automatic void l1c_check_signs(int index, bit [3:0] record_generation, int min_records);
    l1c_sent_t sent = l1c_sent[index];
    int records = 0;
    foreach (history[i]) begin
      ml_sym_record_t r = history[i];
      if (r[3:0] == REC_DECODED && r[5:4] == sent.band && r[10:6] == sent.channel &&
          r[14:11] == record_generation) begin
        int start = int'(16'(r[31:16] - 16'(sent.first)));
        records++;
        if (r[DECODED_SOURCE_LSB+:2] != SYM_SOURCE_SOFT || r[40:32] != 9'd8)
          fail($sformatf(
               "L1C record %0d/%0d: source %0d count %0d",
               sent.band,
               sent.channel,
               r[DECODED_SOURCE_LSB+:2],
               r[40:32]
               ));
        for (int k = 0; k < SYM_SOFT_SYMBOLS; k++) begin
          int symbol = int'($signed(r[64+8*k+:8]));
          int at = start + k;
          if (at < 0 || at >= sent.bits.size()) begin
            fail($sformatf(
                 "L1C record %0d/%0d at epoch %0d lies outside the symbols sent",
                 sent.band,
                 sent.channel,
                 r[31:16]
                 ));
            break;
          end
          l1c_symbols_checked++;
          if (sent.lost[at]) begin
            l1c_erasures_seen++;
            if (symbol != 0)
              fail($sformatf(
                   "L1C %0d/%0d symbol %0d was lost but reads %0d",
                   sent.band,
                   sent.channel,
                   at,
                   symbol
                   ));
          end else begin
            int magnitude = (sent.values[at] < 0 ? -sent.values[at] : sent.values[at]) >> sent.shift;
            int want = magnitude > 127 ? 127 : magnitude;
            if (sent.bits[at]) want = -want;
            if (symbol != want || (symbol != 0 && (symbol < 0) != sent.bits[at]))
              fail($sformatf(
                   "L1C %0d/%0d symbol %0d reads %0d for value %0d and bit %0d",
                   sent.band,
                   sent.channel,
                   at,
                   symbol,
                   sent.values[at],
                   sent.bits[at]
                   ));
          end
        end
      end
    end
    if (records < min_records)
      fail($sformatf(
           "L1C channel %0d/%0d: %0d records, expected at least %0d",
           sent.band,
           sent.channel,
           records,
           min_records
           ));
  endfunction

  task automatic expect_status(int band, int channel, bit [7:0] expected, string what);
    bit [7:0] status;
    read_status(band, channel, status);
    if (status != expected)
      fail($sformatf("%s: SYM_STATUS %h, expected %h", what, status, expected));
  endtask

  task automatic test_l1c();
    stream_t streams[$];
    stream_t stream;
    bit [31:0] data;
    bit error;
    int shifts[6] = '{0, 2, 4, 6, 8, 12};
    bit [3:0] old_generation;
    own_reference = 1'b1;

    // the mode exists on L1 with 10 ms dumps only
    for (int band = 0; band < 4; band++) begin
      for (int short_dumps = 0; short_dumps < 2; short_dumps++) begin
        reg_write(REG_SYM_SELECT, {25'd0, 2'(band), 5'd9});
        reg_access(1'b1, REG_SYM_CONFIG, {24'd0, 4'd2, 1'(short_dumps), SYM_MODE_L1C}, data, error);
        reg_access(1'b0, REG_SYM_CONFIG, 0, data, error);
        if (band == ML_BAND_L1 && short_dumps == 0 && data != {24'd0, 4'd2, 1'b0, SYM_MODE_L1C})
          fail($sformatf("SYM_CONFIG read %h after an L1C configuration", data));
      end
    end
    reg_write(REG_SYM_SELECT, {25'd0, 2'd0, 5'd9});
    reg_write(REG_SYM_CONFIG, 32'd0);

    // six channels at their own shifts, with lost values
    for (int c = 0; c < 6; c++) begin
      stream.words.delete();
      channel_event(ML_BAND_L1, c);
      configure(ML_BAND_L1, c, SYM_MODE_L1C, 1'b0, shifts[c]);
      begin
        int amplitude = c == 5 ? 20000 : 60 << shifts[c];
        l1c_stream(stream, ML_BAND_L1, c, 160, amplitude, amplitude / 6, c == 1 ? 0 : 80,
                   1 + 50 * c, shifts[c]);
      end
      // the other kinds are ignored on an L1C channel
      if (c == 2) begin
        stream.words.insert(
            10, soft_word(500, 16'(1 + 50 * c + 10), generation[0][c], 0, c, SOFT_KIND_DATA_POWER));
        stream.words.insert(20, soft_word(
                            500, 16'(1 + 50 * c + 20), generation[0][c], 0, c, SOFT_KIND_PILOT_POWER
                            ));
      end
      streams.push_back(stream);
    end
    play(streams);
    wait_idle();
    for (int c = 0; c < 6; c++) begin
      l1c_check_signs(c, generation[ML_BAND_L1][c], 15);
      expect_status(ML_BAND_L1, c, 8'h01, "L1C channel tracking");
    end

    // channel 1 ended at epoch 210: a repeated value, a late one, a gap of nine
    // epochs that resyncs, and a gap of exactly SYM_GAP_MAX
    push_soft(soft_word(-700, 16'd211, generation[0][1], 0, 1, SOFT_KIND_PROMPT));
    push_soft(soft_word(-700, 16'd211, generation[0][1], 0, 1, SOFT_KIND_PROMPT));
    push_soft(soft_word(900, 16'd205, generation[0][1], 0, 1, SOFT_KIND_PROMPT));
    push_soft(soft_word(-900, 16'd221, generation[0][1], 0, 1, SOFT_KIND_PROMPT));
    push_soft(soft_word(-900, 16'd222, generation[0][1], 0, 1, SOFT_KIND_PROMPT));
    for (int e = 231; e < 245; e++)
      push_soft(soft_word(e[0] ? 1500 : -1500, 16'(e), generation[0][1], 0, 1, SOFT_KIND_PROMPT));
    wait_idle();

    // a new generation in the middle of a record: the partial record is lost,
    // values of the old generation are stale, and the new track starts afresh
    stream.words.delete();
    streams.delete();
    l1c_stream(stream, ML_BAND_L1, 6, 13, 2000, 200, 0, 40, 6);
    channel_event(ML_BAND_L1, 6);
    configure(ML_BAND_L1, 6, SYM_MODE_L1C, 1'b0, 6);
    foreach (stream.words[i]) stream.words[i][SOFT_GENERATION_LSB+:4] = generation[0][6];
    streams.push_back(stream);
    play(streams);
    wait_idle();
    old_generation = generation[0][6];
    channel_event(ML_BAND_L1, 6);
    push_soft(soft_word(1000, 16'd53, old_generation, 0, 6, SOFT_KIND_PROMPT));
    push_soft(soft_word(1000, 16'd54, old_generation, 0, 6, SOFT_KIND_PROMPT));
    wait_idle();
    expect_status(ML_BAND_L1, 6, 8'h00, "L1C channel with state of an old generation");
    stream.words.delete();
    streams.delete();
    l1c_stream(stream, ML_BAND_L1, 6, 40, 2000, 200, 100, 7, 6);
    streams.push_back(stream);
    play(streams);
    wait_idle();
    l1c_check_signs(l1c_sent.size() - 2, old_generation, 1);
    l1c_check_signs(l1c_sent.size() - 1, generation[0][6], 4);
    expect_status(ML_BAND_L1, 6, 8'h01, "L1C channel after the new generation");

    // a value and an event for its channel in the same cycle, then the mode
    // switched off and on again, which keeps the state
    generation[0][6]++;
    paired_events.push_back('{ML_BAND_L1, 6, generation[0][6]});
    push_soft(soft_word(600, 16'd300, generation[0][6] - 4'd1, 0, 6, SOFT_KIND_PROMPT), 1'b1);
    wait_idle();
    for (int e = 0; e < 5; e++)
      push_soft(soft_word(-3000, 16'(400 + e), generation[0][6], 0, 6, SOFT_KIND_PROMPT));
    wait_idle();
    configure(ML_BAND_L1, 6, SYM_MODE_OFF, 1'b0, 6);
    push_soft(soft_word(-3000, 16'd405, generation[0][6], 0, 6, SOFT_KIND_PROMPT));
    wait_idle();
    configure(ML_BAND_L1, 6, SYM_MODE_L1C, 1'b0, 6);
    for (int e = 406; e < 420; e++)
      push_soft(soft_word(3000, 16'(e), generation[0][6], 0, 6, SOFT_KIND_PROMPT));
    wait_idle();

    $display("L1C: %0d symbols checked against the bits sent, %0d of them erasures",
             l1c_symbols_checked, l1c_erasures_seen);
    if (l1c_erasures_seen == 0) fail("no erasure was checked");
  endtask

  // FINAL CHECKS
  task automatic finish_checks();
    bit [31:0] data;
    wait_idle();
    tick(10);
    if (own_reference) begin
      for (int k = 0; k < SYM_COUNTERS; k++) begin
        reg_read(REG_SYM_COUNTER_BASE + 16'(4 * k), data);
        if (data != 32'(l1c.count[k] > 65535 ? 65535 : l1c.count[k]))
          fail($sformatf("counter %0d reads %0d, reference %0d", k, data, l1c.count[k]));
      end
      $display(
          "L1C counters: accepted %0d, stale %0d, erased %0d, late %0d, resyncs %0d, ignored %0d, records %0d",
          l1c.count[SYM_COUNT_ACCEPTED], l1c.count[SYM_COUNT_STALE], l1c.count[SYM_COUNT_ERASED],
          l1c.count[SYM_COUNT_LATE], l1c.count[SYM_COUNT_RESYNCS], l1c.count[SYM_COUNT_IGNORED],
          l1c.count[SYM_COUNT_RECORDS]);
      if (l1c.records.size() != 0)
        fail($sformatf("%0d reference records never sent", l1c.records.size()));
      if (got.size() != 0) fail($sformatf("%0d from_design records not matched", got.size()));
      if (irq_seen[0] != 0 || irq_seen[1] != 0) fail("interrupt event in L1C mode");
      if (stale_seen != l1c.stale_events)
        fail($sformatf("stale events %0d, reference %0d", stale_seen, l1c.stale_events));
      if (compared == 0) fail("no record was compared");
      return;
    end
    for (int k = 0; k < SYM_COUNTERS; k++) reg_read(REG_SYM_COUNTER_BASE + 16'(4 * k), data);
    if (model.records.size() != 0)
      fail($sformatf("%0d model records never sent", model.records.size()));
    if (got.size() != 0) fail($sformatf("%0d from_design records not matched", got.size()));
    if (irq_seen[0] != model.irq_count[0] || irq_seen[1] != model.irq_count[1])
      fail($sformatf(
           "interrupt events %0d/%0d, model %0d/%0d",
           irq_seen[0],
           irq_seen[1],
           model.irq_count[0],
           model.irq_count[1]
           ));
    if (stale_seen != model.stale_events)
      fail($sformatf("stale events %0d, model %0d", stale_seen, model.stale_events));
    if (compared == 0 && history.size() > 0) fail("no record was compared");
  endtask

  initial begin
    automatic string test = "viterbi";
    automatic int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("soft_gap=%d", soft_gap_percent));
    void'($value$plusargs("ready_low=%d", ready_low_percent));
    do_reset();
    // every page register is reachable at once, soft values after the clear
    case (test)
      "viterbi": test_viterbi(1'b0);
      "viterbi_poly": test_viterbi(1'b1);
      "bit_sync": test_bit_sync();
      "lost_value": test_lost_value();
      "detect_l2": test_detect_l2();
      "coded_uncoded": test_coded_uncoded();
      "stale": test_stale();
      "registers": test_registers();
      "throughput": test_throughput();
      "unconfirmed": test_unconfirmed();
      "message_level": test_message_level();
      "l1c": test_l1c();
      default: fail($sformatf("unknown test %s", test));
    endcase
    finish_checks();
    $display(
        "records compared %0d, dropped by the ring %0d, decoded bits checked %0d, bit errors %0d",
        compared, ring_drops, bits_checked, bit_errors);
    $display("interrupt events %0d detection, %0d sync, stale events %0d", irq_seen[0],
             irq_seen[1], stale_seen);
    $display("records with unconfirmed bits %0d, passed windows %0d", unconfirmed_records,
             passed_windows);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(64'd2_000_000_000_000);
    $display("TEST FAILED: time limit");
    $finish;
  end

endmodule
