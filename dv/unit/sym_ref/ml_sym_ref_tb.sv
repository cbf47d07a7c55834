module ml_sym_ref_tb;
  import ml_sym_ref_tb_pkg::*;

  `include "ml_sizes.vh"

  localparam int RegTimeout = 64;
  localparam int ClearCycles = 136;
  localparam int QuietCycles = 300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic sym_reg_request = 1'b0;
  logic ureg_write = 1'b0;
  logic [ML_AXIL_ADDR_BITS-1:0] ureg_address = '0;
  logic [ML_AXIL_DATA_BITS-1:0] ureg_write_data = '0;
  logic sym_reg_done;
  logic sym_reg_error;
  logic [ML_AXIL_DATA_BITS-1:0] sym_reg_read_data;
  logic soft_valid = 1'b0;
  logic soft_ready;
  logic [SOFT_BITS-1:0] soft_data = '0;
  logic [ML_BANDS-1:0] chan_event_valid = '0;
  logic [ML_BANDS*ML_CHANNEL_BITS-1:0] chan_event_channel = '0;
  logic [ML_BANDS*ML_GENERATION_BITS-1:0] chan_event_generation = '0;
  logic sym_record_valid;
  logic [ML_RECORD_BEAT_BITS-1:0] sym_record_beat;
  logic [ML_BEAT_BITS-1:0] sym_record_data;
  logic sym_record_ready = 1'b1;
  logic [1:0] sym_irq_event;
  logic sym_stale_event;

  ml_sym u_sym (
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

  // TEST STATE
  ml_sym_ref model = new();
  sym_stream streams[$];
  soft_item_t soft_queue[$];
  string test_name;
  int seed;
  int soft_gap;  // percent of idle cycles before a value
  int ready_low;  // percent of cycles with sym_record_ready low
  int event_rate;  // events in 100,000 cycles
  int errors = 0;
  int checks = 0;
  int bench_generation[128];
  bit reg_hold = 1'b0;
  bit pause = 1'b0;
  bit accepted = 1'b0;
  int since_accept = 0;
  int irq_seen[2];
  int stale_seen = 0;
  int records_seen = 0;
  int record_beats = 0;
  bit [511:0] record_words;
  bit reg_answered = 1'b0;
  bit reg_answer_error;
  logic [31:0] reg_answer_data;
  int cycle = 0;
  bit trace_records;
  int trace_index = -1;
  bit [511:0] first_window[int];  // first message record the design sent, by index

  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $display("[%0d] MISMATCH %s", cycle, text);
  endfunction

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  function automatic string describe(bit [511:0] record);
    if (record[3:0] == 4'd3 && record[42:41] == 2'd3)
      return $sformatf(
          "soft b%0d c%0d g%0d epoch %0d count %0d unconfirmed %0d symbols %016h tail %0d",
          record[5:4],
          record[10:6],
          record[14:11],
          record[31:16],
          record[40:32],
          record[53:48],
          record[127:64],
          |record[511:128] || |record[63:54] || |record[47:43] || record[15]
      );
    if (record[3:0] == 4'd3)
      return $sformatf(
          "decoded b%0d c%0d g%0d epoch %0d count %0d source %0d bits %08h tail %0d",
          record[5:4],
          record[10:6],
          record[14:11],
          record[31:16],
          record[40:32],
          record[42:41],
          record[95:64],
          |record[511:96] || |record[63:43] || record[15]
      );
    return $sformatf(
        "type %0d b%0d c%0d g%0d kind %0d result %0d pair %0d epoch %0d first %0d second %0d",
        record[3:0],
        record[5:4],
        record[10:6],
        record[14:11],
        record[17:16],
        record[21:20],
        record[24],
        record[47:32],
        record[95:64],
        record[127:96]
    );
  endfunction

  // A record missing from the design or the model is reported once, and the
  // comparison continues from the next record both agree on.
  function automatic void compare_record(bit [511:0] observed);
    int found = -1;
    checks++;
    foreach (model.records[i]) if (found < 0 && model.records[i] == observed) found = i;
    if (found == 0) begin
      void'(model.records.pop_front());
      return;
    end
    if (found < 0) begin
      if (model.records.size() == 0) fail({"unexpected record ", describe(observed)});
      else
        fail({"record\n  expected ", describe(model.records[0]), "\n  observed ", describe(observed)
             });
      return;
    end
    for (int i = 0; i < found; i++) fail({"record not sent ", describe(model.records[i])});
    for (int i = 0; i <= found; i++) void'(model.records.pop_front());
  endfunction

  // MONITOR
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int b = 0; b < ML_BANDS; b++)
      if (chan_event_valid[b])
        model.generation_event(b, chan_event_channel[5*b+:5], chan_event_generation[4*b+:4]);

      if (soft_valid && soft_ready) begin
        automatic int queued = model.records.size();
        model.error_note = "";
        model.soft_value(soft_data);
        if (32 * soft_data[42:41] + soft_data[40:36] == trace_index) begin
          automatic ml_sym_ref_state st = model.state[trace_index];
          $display(
              "[%0d] value %0d epoch %0d kind %0d gen %0d: taken %0d E %0d held %0d steps %0d window %0d G %0d A %0d message %0d pair %0d sync %0d",
              cycle, int'($signed(soft_data[15:0])), soft_data[31:16], soft_data[44:43],
              soft_data[35:32], st.taken, st.expected_epoch, st.held, st.stored_steps,
              st.window_steps, st.growth, st.magnitude, st.message, st.pair, st.sync);
        end
        if (trace_records)
          for (int i = queued; i < model.records.size(); i++)
          $display("[%0d] expected %s", cycle, describe(model.records[i]));
        if (model.error_note != "") fail({"model: ", model.error_note});
        accepted <= 1'b1;
        since_accept <= 0;
      end else begin
        accepted <= 1'b0;
        since_accept <= since_accept + 1;
      end

      if (sym_record_valid) begin
        check(sym_record_beat == record_beats[1:0], $sformatf(
              "record beat %0d where %0d was due", sym_record_beat, record_beats));
        record_words[128*record_beats[1:0]+:128] = sym_record_data;
        record_beats = (record_beats + 1) % 4;
        if (record_beats == 0) begin
          records_seen++;
          if (trace_records) $display("[%0d] observed %s", cycle, describe(record_words));
          compare_record(record_words);
          if (record_words[3:0] == 4'd7 && record_words[17:16] == 2'd2 &&
              !first_window.exists(32 * record_words[5:4] + record_words[10:6]))
            first_window[32*record_words[5:4]+record_words[10:6]] = record_words;
        end
      end

      irq_seen[0] += int'(sym_irq_event[0]);
      irq_seen[1] += int'(sym_irq_event[1]);
      stale_seen += int'(sym_stale_event);

      if (sym_reg_done) begin
        reg_answered <= 1'b1;
        reg_answer_error <= sym_reg_error;
        reg_answer_data <= sym_reg_read_data;
      end
    end
  end

  // DRIVER
  always @(negedge clk) begin
    chan_event_valid <= '0;
    sym_record_ready <= $urandom_range(99) >= ready_low;
    if (rst_n && !reg_hold && !pause && $urandom_range(
            99999
        ) < event_rate && streams.size() > 0) begin
      automatic sym_stream stream = streams[$urandom_range(streams.size()-1)];
      automatic int index = 32 * stream.band + stream.channel;
      bench_generation[index] = (bench_generation[index] + 1) & 15;
      chan_event_valid[stream.band] <= 1'b1;
      chan_event_channel[5*stream.band+:5] <= stream.channel[4:0];
      chan_event_generation[4*stream.band+:4] <= bench_generation[index][3:0];
    end

    if (soft_valid && !accepted) begin
    end else begin
      soft_valid <= 1'b0;
      if (rst_n && !reg_hold && !pause && soft_queue.size() > 0 && $urandom_range(
              99
          ) >= soft_gap) begin
        automatic soft_item_t item = soft_queue.pop_front();
        automatic int index = 32 * item.band + item.channel;
        automatic int generation = item.band < 3 ? bench_generation[index] : $urandom_range(15);
        if (item.stale) generation = (generation + 1 + $urandom_range(14)) & 15;
        soft_data <= {
          3'b000,
          item.kind[1:0],
          item.band[1:0],
          item.channel[4:0],
          generation[3:0],
          item.epoch[15:0],
          item.value[15:0]
        };
        soft_valid <= 1'b1;
      end
    end
  end

  // REGISTER ACCESS
  task automatic register(bit write, int address, int data, output bit error,
                          output logic [31:0] read_data);
    int waited = 0;
    bit model_error;
    int model_data;
    int mask;
    reg_hold = 1'b1;
    do @(posedge clk); while (soft_valid && !(soft_valid && soft_ready));
    @(negedge clk);
    sym_reg_request <= 1'b1;
    ureg_write <= write;
    ureg_address <= address[15:0];
    ureg_write_data <= write ? data : $urandom;
    reg_answered = 1'b0;
    @(negedge clk);
    sym_reg_request <= 1'b0;
    while (!reg_answered && waited < RegTimeout) begin
      @(negedge clk);
      waited++;
    end
    check(reg_answered, $sformatf("no answer to %s of %04h", write ? "write" : "read", address));
    error = reg_answer_error;
    read_data = reg_answer_data;
    reg_answered = 1'b0;
    model.register_access(write, address, data, error, model_error, model_data, mask);
    if (trace_records && write)
      $display("[%0d] write %04h %08h error %0d", cycle, address, data, error);
    check(error == model_error, $sformatf(
          "%s %04h: SLVERR %0d, expected %0d", write ? "write" : "read", address, error, model_error
          ));
    if (!write && !error && !model_error)
      check((read_data & mask) == (model_data & mask), $sformatf(
            "read %04h: %08h, expected %08h under mask %08h", address, read_data, model_data, mask
            ));
    if (write && !error) check(read_data == 0, $sformatf("write %04h returned data", address));
    reg_hold = 1'b0;
  endtask

  task automatic write_register(int address, int data);
    bit error;
    logic [31:0] read_data;
    register(1'b1, address, data, error, read_data);
  endtask

  task automatic read_register(int address);
    bit error;
    logic [31:0] read_data;
    register(1'b0, address, 0, error, read_data);
  endtask

  task automatic configure(int band, int channel, int config_word);
    write_register(16'h0710, (band << 5) | channel);
    write_register(16'h0714, config_word);
  endtask

  function automatic int status_of(int band, int channel);
    int mask;
    int saved = model.select;
    int word;
    model.select = (band << 5) | channel;
    word = model.status_word(32 * band + channel, mask);
    model.select = saved;
    return word;
  endfunction

  // QUIET CHECKPOINT
  task automatic quiet_check(bit statuses);
    pause = 1'b1;
    do @(posedge clk); while (soft_valid || since_accept < QuietCycles || record_beats != 0);
    check(model.records.size() == 0, $sformatf("%0d expected records not seen", model.records.size()
          ));
    model.records.delete();
    check(irq_seen[0] == model.irq_count[0], $sformatf(
          "detection events %0d, expected %0d", irq_seen[0], model.irq_count[0]));
    check(irq_seen[1] == model.irq_count[1], $sformatf(
          "sync events %0d, expected %0d", irq_seen[1], model.irq_count[1]));
    check(stale_seen == model.stale_pulses, $sformatf(
          "stale events %0d, expected %0d", stale_seen, model.stale_pulses));
    for (int address = 16'h0720; address <= 16'h073C; address += 4) read_register(address);
    read_register(16'h0700);
    read_register(16'h0704);
    read_register(16'h0708);
    if (statuses)
      foreach (streams[i]) begin
        write_register(16'h0710, (streams[i].band << 5) | streams[i].channel);
        read_register(16'h0714);
        read_register(16'h0718);
      end
    pause = 1'b0;
  endtask

  // RESET
  task automatic reset_dut();
    int wait_cycles = 0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    model.reset();
    foreach (bench_generation[i]) bench_generation[i] = 0;
    soft_queue.delete();
    irq_seen[0] = 0;
    irq_seen[1] = 0;
    stale_seen = 0;
    record_beats = 0;
    first_window.delete();
    rst_n = 1'b1;
    while (!soft_ready && wait_cycles < 1000) begin
      @(negedge clk);
      wait_cycles++;
    end
    check(wait_cycles <= ClearCycles, $sformatf(
          "soft_ready low for %0d cycles after reset", wait_cycles));
  endtask

  // STIMULUS
  task automatic run_ticks(int ticks, int register_rate);
    for (int ms = 0; ms < ticks; ms++) begin
      foreach (streams[i]) streams[i].tick(ms, soft_queue);
      while (soft_queue.size() > 0) @(negedge clk);
      if (chance(register_rate)) random_register_write();
    end
  endtask

  task automatic random_register_write();
    case ($urandom_range(
        5
    ))
      0: write_register(16'h0700, $urandom);
      // Window lengths and the threshold only grow, because the specification
      // leaves open what a count already past a lowered limit does.
      1: begin
        int limit = model.threshold == 0 ? 1 : model.threshold;
        int code = chance(50) ? $urandom_range(1023) : model.secondary;
        write_register(16'h0704, (code << 16) | (limit < 20 ? limit + 1 : limit));
      end
      2: begin
        int dumps = model.power_dumps == 0 ? 256 : model.power_dumps;
        int steps = model.message_steps == 0 ? 256 : model.message_steps;
        dumps = $urandom_range(dumps, 256);
        steps = $urandom_range(steps, 256);
        write_register(16'h0708, ($urandom_range(6) << 20) | ($urandom_range(7) << 16) |
                       ((steps & 255) << 8) | (dumps & 255));
      end
      3: begin
        sym_stream stream = streams[$urandom_range(streams.size()-1)];
        stream.shift = $urandom_range(15);
        configure(stream.band, stream.channel, stream.config_word());
      end
      4: begin
        // a refused configuration, or an invalid selection
        int select = $urandom_range(127);
        int word = $urandom_range(255);
        foreach (streams[i])
        if (select == 32 * streams[i].band + streams[i].channel && ml_sym_ref::legal_config(
                select >> 5, word & 7, word[3]
            ))
          word = streams[i].config_word();
        write_register(16'h0710, select);
        write_register(16'h0714, word);
        read_register(16'h0714);
      end
      default: begin
        // Counters and status move with the values, so only settings are read here.
        int undefined[] = '{16'h070C, 16'h071C, 16'h0740, 16'h077C, 16'h07FC};
        read_register(16'h0700 + 4 * $urandom_range(5));
        write_register(undefined[$urandom_range(4)], $urandom);
        write_register(16'h0718 + 4 * $urandom_range(9), $urandom);
      end
    endcase
  endtask

  // Values for channels that are off or invalid and kinds that no mode uses
  task automatic junk_values(int count);
    repeat (count) begin
      soft_item_t item;
      item.band = $urandom_range(3);
      item.channel = $urandom_range(31);
      item.kind = $urandom_range(3);
      item.value = $urandom_range(65535);
      item.epoch = $urandom_range(65535);
      item.stale = chance(200);
      soft_queue.push_back(item);
    end
    while (soft_queue.size() > 0) @(negedge clk);
  endtask

  task automatic setup_streams();
    write_register(16'h0700, streams[0].g1 | (streams[0].g2 << 8));
    foreach (streams[i]) configure(streams[i].band, streams[i].channel, streams[i].config_word());
  endtask

  function automatic sym_stream add_stream(int band, int channel, int mode, bit short_dumps);
    sym_stream stream = new(band, channel, mode, short_dumps);
    streams.push_back(stream);
    return stream;
  endfunction

  // TESTS
  task automatic test_random(bit heavy);
    bit error;
    logic [31:0] data;
    sym_stream stream;

    // an early access waits for the configuration clear
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    model.reset();
    @(negedge clk);
    begin
      int start = cycle;
      register(1'b0, 16'h0718, 0, error, data);
      check(cycle - start <= 42, $sformatf(
            "early status read answered after %0d cycles", cycle - start));
    end
    reset_dut();

    // reset values and the page
    for (int address = 16'h0700; address < 16'h0800; address += 4) read_register(address);

    for (int c = 0; c < 4; c++) begin
      stream = add_stream(0, c, 1, 1);
      stream.lost_rate = 20;
      stream.sigma = 900;
    end
    stream = add_stream(0, 9, 1, 0);
    stream.lost_rate = 30;
    for (int c = 0; c < 3; c++) begin
      stream = add_stream(1, 2 * c + 1, 2, 0);
      stream.lost_rate = 30;
      stream.flip_rate = 30;
      stream.shift = 7;
      stream.sigma = 500;
    end
    stream = add_stream(1, 10, 1, 1);
    stream = add_stream(1, 23, 4, 1'b0);
    stream.data_power = 3000;
    stream.pilot_power = 800;
    for (int c = 0; c < 2; c++) begin
      stream = add_stream(2, c, 3, 1);
      stream.shift = 9;
      stream.lost_rate = 10;
    end
    for (int c = 2; c < 4; c++) begin
      stream = add_stream(2, 20 + c, 3, 0);
      stream.shift = 7;
      stream.flip_rate = 50;
    end
    foreach (streams[i]) begin
      streams[i].secondary = 10'h1C9;
      if (heavy) begin
        streams[i].stale_rate  = 10;
        streams[i].repeat_rate = 5;
        streams[i].jump_rate   = i % 4 == 0 ? 2 : 0;
      end
    end
    write_register(16'h0704, (10'h1C9 << 16) | 12);
    write_register(16'h0708, (4 << 20) | (3 << 16) | (40 << 8) | 24);
    setup_streams();

    for (int round = 0; round < 6; round++) begin
      run_ticks(heavy ? 500 : 700, heavy ? 40 : 15);
      junk_values(30);
      quiet_check(1'b1);
    end
  endtask

  task automatic test_coded();
    sym_stream stream;
    for (int c = 0; c < 4; c++) begin
      stream = add_stream(1, c, 2, 0);
      stream.shift = 8;
      stream.sigma = c == 3 ? 1000 : 700;
      stream.flip_rate = c == 2 ? 40 : 0;
      stream.lost_rate = c == 1 ? 40 : 0;
    end
    // one symbol ahead so the pair phase starts wrong
    streams[1].symbols.push_back(1'b0);
    stream = add_stream(1, 4, 2, 0);
    stream.coded = 0;
    for (int c = 0; c < 3; c++) begin
      stream = add_stream(2, c, 3, 0);
      stream.shift = 8;
      stream.flip_rate = 20;
    end
    stream = add_stream(2, 3, 3, 0);
    stream.coded = 0;
    for (int c = 4; c < 6; c++) begin
      stream = add_stream(2, c, 3, 1);
      stream.shift = 10;
      stream.sigma = 500;
      stream.lost_rate = 10;
    end
    foreach (streams[i]) streams[i].secondary = 10'h0B5;
    write_register(16'h0704, 10'h0B5 << 16);
    write_register(16'h0708, (4 << 20) | (4 << 16) | (64 << 8) | 32);
    setup_streams();
    for (int round = 0; round < 4; round++) begin
      run_ticks(2000, 0);
      streams[2].shift = 7 + round % 2;
      configure(streams[2].band, streams[2].channel, streams[2].config_word());
      quiet_check(1'b1);
    end

    // intended results, independent of the model
    foreach (streams[i]) begin
      int status = status_of(streams[i].band, streams[i].channel);
      int intended = streams[i].coded ? 1 : 2;
      check(status[5:4] == intended, $sformatf(
            "b%0d c%0d message result %0d, stream is %s",
            streams[i].band,
            streams[i].channel,
            status[5:4],
            streams[i].coded ? "coded" : "uncoded"
            ));
    end

    // random polynomials and a window of 256 steps
    foreach (streams[i]) begin
      streams[i].g1 = 7'h40 | $urandom_range(63);
      streams[i].g2 = 7'h40 | $urandom_range(63);
      if (i > 0) begin
        streams[i].g1 = streams[0].g1;
        streams[i].g2 = streams[0].g2;
      end
    end
    write_register(16'h0700, streams[0].g1 | (streams[0].g2 << 8));
    write_register(16'h0708, (4 << 20) | (2 << 16) | (0 << 8) | 32);
    for (int round = 0; round < 3; round++) begin
      run_ticks(3000, 0);
      quiet_check(1'b1);
    end
  endtask

  // Status as the design reads it
  task automatic design_status(int band, int channel, output int status);
    bit error;
    logic [31:0] data;
    write_register(16'h0710, (band << 5) | channel);
    register(1'b0, 16'h0718, 0, error, data);
    status = error ? -1 : int'(data);
  endtask

  task automatic expect_message(sym_stream stream, bit coded);
    int status;
    design_status(stream.band, stream.channel, status);
    check(status >= 0 && status[5:4] == (coded ? 1 : 2), $sformatf(
          "b%0d c%0d message result %0d, %s intended",
          stream.band,
          stream.channel,
          status[5:4],
          coded ? "coded" : "uncoded"
          ));
  endtask

  // Growth, magnitude and outcome of the first message window of a clean coded stream
  function automatic void expect_first_window(sym_stream stream, int magnitude, bit pass);
    int index = 32 * stream.band + stream.channel;
    if (!first_window.exists(index)) begin
      fail($sformatf("b%0d c%0d sent no message record", stream.band, stream.channel));
      return;
    end
    check(first_window[index][95:64] == 0 && first_window[index][127:96] == magnitude &&
          first_window[index][25] == pass, $sformatf(
          "b%0d c%0d first window G %0d A %0d pass %0d, intended 0, %0d and %0d",
          stream.band,
          stream.channel,
          first_window[index][95:64],
          first_window[index][127:96],
          first_window[index][25],
          magnitude,
          pass
          ));
  endfunction

  function automatic sym_stream level_stream(int band, int channel, int magnitude, int faint = -1,
                                             int period = 0);
    sym_stream stream = add_stream(band, channel, band == 1 ? 2 : 3, 1'b0);
    stream.shift = 8;
    stream.sigma = 0;
    stream.amplitude = magnitude == 0 ? 100 : 256 * magnitude + 128;
    if (faint >= 0) begin
      stream.weak_period = period;
      stream.weak_amplitude = faint == 0 ? 100 : 256 * faint + 128;
    end
    return stream;
  endfunction

  // Clean coded streams of constant magnitude have no growth, so only the level decides.
  // A weak symbol in every window's worth of symbols puts A one below a limit.
  task automatic test_level();
    bit error;
    logic [31:0] data;
    sym_stream faint, exact, below, loud, faint_l5, exact_l5, silent;

    // reset value and read-back of the field
    register(1'b0, 16'h0708, 0, error, data);
    check(data == 32'h0044_4020, $sformatf("SYM_DETECT %08h after reset", data));
    for (int level = 0; level < 16; level++) begin
      int word = (level << 20) | ($urandom_range(7) << 16) | $urandom_range(65535);
      write_register(16'h0708, word | 32'hFF08_0000);
      register(1'b0, 16'h0708, 0, error, data);
      check(data == word, $sformatf("SYM_DETECT %08h after writing %08h", data, word | 32'hFF08_0000));
    end

    // level 4 with windows of 24 steps
    reset_dut();
    faint = level_stream(1, 0, 1);
    exact = level_stream(1, 1, 2);
    below = level_stream(1, 2, 2, 1, 48);
    loud = level_stream(1, 3, 7);
    faint_l5 = level_stream(2, 0, 1);
    exact_l5 = level_stream(2, 1, 2);
    silent = level_stream(2, 2, 0);
    write_register(16'h0708, (4 << 20) | (4 << 16) | (24 << 8) | 32);
    setup_streams();
    run_ticks(3000, 0);
    quiet_check(1'b1);
    expect_first_window(faint, 48, 0);
    expect_first_window(exact, 96, 1);
    expect_first_window(below, 95, 0);
    expect_first_window(loud, 336, 1);
    expect_first_window(faint_l5, 48, 0);
    expect_first_window(exact_l5, 96, 1);
    expect_first_window(silent, 0, 0);
    expect_message(faint, 0);
    expect_message(exact, 1);
    expect_message(below, 0);
    expect_message(loud, 1);
    expect_message(faint_l5, 0);
    expect_message(exact_l5, 1);
    expect_message(silent, 0);

    // level 0 turns the limit off, and the weak channels come back
    write_register(16'h0708, (0 << 20) | (4 << 16) | (24 << 8) | 32);
    run_ticks(4000, 0);
    quiet_check(1'b1);
    expect_message(faint, 1);
    expect_message(below, 1);
    expect_message(faint_l5, 1);
    expect_message(silent, 0);

    // top of the field
    reset_dut();
    streams.delete();
    exact = level_stream(1, 4, 7);
    below = level_stream(1, 5, 7, 6, 48);
    write_register(16'h0708, (14 << 20) | (4 << 16) | (24 << 8) | 32);
    setup_streams();
    run_ticks(3000, 0);
    quiet_check(1'b1);
    expect_first_window(exact, 336, 1);
    expect_first_window(below, 335, 0);
    expect_message(exact, 1);
    expect_message(below, 0);
    write_register(16'h0708, (15 << 20) | (4 << 16) | (24 << 8) | 32);
    run_ticks(3000, 0);
    quiet_check(1'b1);
    expect_message(exact, 0);

    // a window length of 0 stands for 256 steps in the limit too
    reset_dut();
    streams.delete();
    exact = level_stream(1, 6, 1);
    exact_l5 = level_stream(2, 3, 1);
    below = level_stream(2, 4, 1, 0, 512);
    write_register(16'h0708, (2 << 20) | (4 << 16) | (0 << 8) | 32);
    setup_streams();
    run_ticks(11000, 0);
    quiet_check(1'b1);
    expect_first_window(exact, 512, 1);
    expect_first_window(exact_l5, 512, 1);
    expect_first_window(below, 511, 0);
    expect_message(exact, 1);
    expect_message(exact_l5, 1);
    expect_message(below, 0);
  endtask

  task automatic test_bit_sync();
    sym_stream stream;
    for (int c = 0; c < 12; c++) begin
      stream = add_stream(c < 8 ? 0 : 1, 2 * c % 24, 1, 1);
      stream.sigma = 300 + 150 * c;
      stream.lost_rate = c % 3 == 0 ? 30 : 0;
      stream.jump_rate = c == 5 ? 2 : 0;
    end
    write_register(16'h0704, 16);
    setup_streams();
    run_ticks(1500, 0);
    quiet_check(1'b1);
    foreach (streams[i]) begin
      int status = status_of(streams[i].band, streams[i].channel);
      if (streams[i].jump_rate == 0)
        check(status[1], $sformatf("b%0d c%0d not in bit sync", streams[i].band, streams[i].channel
              ));
    end

    // a threshold of 0 acts as 1, and the largest threshold
    for (int round = 0; round < 3; round++) begin
      write_register(16'h0704, round == 0 ? 0 : round == 1 ? 5 : 63);
      foreach (streams[i]) begin
        streams[i].bit_offset = $urandom_range(19);
        streams[i].epoch = (streams[i].epoch + 1000) & 16'hFFFF;
        streams[i].first_edge_epoch = (streams[i].epoch + streams[i].bit_offset) & 16'hFFFF;
        streams[i].data_bits.delete();
      end
      run_ticks(round == 2 ? 3000 : 800, 0);
      quiet_check(1'b1);
    end
  endtask

  task automatic test_detect();
    sym_stream stream;
    for (int c = 0; c < 8; c++) begin
      stream = add_stream(1, 3 * c, 4, 1'b0);
      stream.power_sigma = 200;
      case (c % 4)
        0: begin
          stream.data_power  = 4000;
          stream.pilot_power = 500;
        end
        1: begin
          stream.data_power  = 500;
          stream.pilot_power = 4000;
        end
        2: begin
          stream.data_power  = 2000;
          stream.pilot_power = 4000;
          stream.power_sigma = 0;
        end
        default: begin
          stream.data_power  = 1500;
          stream.pilot_power = 1500;
        end
      endcase
    end
    // kind 0 on a detect channel is ignored
    stream = add_stream(1, 22, 1, 1);
    write_register(16'h0708, 7);
    setup_streams();
    run_ticks(600, 0);
    quiet_check(1'b1);

    // C/A appears on L2 halfway
    foreach (streams[i])
      if (streams[i].mode == 4) begin
        streams[i].pilot_power = 6000;
        streams[i].data_power  = 300;
      end
    write_register(16'h0708, 16);
    run_ticks(1200, 5);
    quiet_check(1'b1);

    // exactly at the ratio of two
    foreach (streams[i])
      if (streams[i].mode == 4) begin
        streams[i].power_sigma = 0;
        streams[i].pilot_power = i % 2 ? 2000 : 1000;
        streams[i].data_power  = i % 2 ? 1000 : 2000;
      end
    write_register(16'h0708, 0);
    run_ticks(1200, 0);
    junk_values(40);
    quiet_check(1'b1);

    // data-arm powers pile up while pilot powers are missing
    if ($test$plusargs("overflow")) begin
      sym_stream target = streams[0];
      int epoch = target.epoch;
      repeat (300) begin
        soft_item_t item;
        item.band = target.band;
        item.channel = target.channel;
        item.kind = 1;
        item.value = 65535;
        item.epoch = epoch;
        item.stale = 0;
        soft_queue.push_back(item);
        epoch++;
      end
      repeat (256) begin
        soft_item_t item;
        item.band = target.band;
        item.channel = target.channel;
        item.kind = 2;
        item.value = 0;
        item.epoch = epoch;
        item.stale = 0;
        soft_queue.push_back(item);
        epoch++;
      end
      while (soft_queue.size() > 0) @(negedge clk);
      quiet_check(1'b1);
    end
  endtask

  // L1C soft symbols on band 0: shifts from 0 to 15, values that saturate at
  // 127 and values that shift to 0, lost, repeated, stale and jumped epochs,
  // refused configurations, and mode changes that drop a part-filled record
  task automatic test_l1c();
    sym_stream stream;
    int shifts[6] = '{0, 3, 5, 8, 12, 15};
    for (int c = 0; c < 12; c++) begin
      stream = add_stream(0, 2 * c, 5, 0);
      stream.shift = shifts[c%6];
      stream.amplitude = c % 3 == 0 ? 20000 : c % 3 == 1 ? 3000 : 150;
      stream.sigma = c % 3 == 2 ? 200 : 1500;
      stream.lost_rate = c % 4 == 1 ? 60 : 0;
      stream.jump_rate = c == 7 ? 4 : 0;
      stream.repeat_rate = c == 5 ? 30 : 0;
      stream.stale_rate = c == 9 ? 30 : 0;
    end
    stream = add_stream(0, 1, 1, 1);
    setup_streams();
    configure(1, 3, 5 | (4 << 4));
    configure(2, 3, 5);
    configure(0, 3, 5 | 8);
    configure(0, 5, 5 | (7 << 4));
    run_ticks(2000, 10);
    junk_values(30);
    quiet_check(1'b1);

    // Mode changes part-way through a record, then back to soft symbols
    for (int i = 0; i < 4; i++) begin
      configure(streams[i].band, streams[i].channel, 1);
      run_ticks(15 + 10 * i, 0);
      configure(streams[i].band, streams[i].channel, streams[i].config_word());
    end
    run_ticks(1500, 20);
    quiet_check(1'b1);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("soft_gap=%d", soft_gap)) soft_gap = 20;
    if (!$value$plusargs("ready_low=%d", ready_low)) ready_low = 20;
    if (!$value$plusargs("event_rate=%d", event_rate)) event_rate = 0;
    trace_records = $test$plusargs("trace_records");
    void'($value$plusargs("trace_index=%d", trace_index));
    void'($urandom(seed));
    irq_seen[0] = 0;
    irq_seen[1] = 0;
    if (test_name != "random" && test_name != "random_heavy") reset_dut();

    case (test_name)
      "random": test_random(1'b0);
      "random_heavy": test_random(1'b1);
      "coded": test_coded();
      "bit_sync": test_bit_sync();
      "detect": test_detect();
      "level": test_level();
      "l1c": test_l1c();
      default: fail({"unknown test ", test_name});
    endcase

    quiet_check(1'b1);
    $display("%0d checks, %0d records, %0d mismatches", checks, records_seen, errors);
    if (errors == 0 && checks > 0 && records_seen > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
