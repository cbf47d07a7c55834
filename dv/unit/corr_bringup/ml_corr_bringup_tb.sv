// Plays generated engine slots into ml_corr and compares dumps and stores.
module ml_corr_bringup_tb;

  localparam int Band = 1;
  localparam int DrainTimeout = 200;
  localparam int MinRecords = 10;
  localparam int BlockSamples = 512;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  // The stimulus packs the LFSR-mode fields of four profiles at 216 bits
  // each. The engine's profile bus carries 289 bits a profile.
  localparam int StimulusProfileBits = 216;
  localparam int ProfileBits = 289;
  logic [4*ProfileBits-1:0] profile_bus = '0;
  logic         eng_slot_start = 1'b0;
  logic [  4:0] eng_channel = '0;
  logic [ 31:0] eng_block = '0;
  logic [  3:0] eng_generation = '0;
  logic         eng_activate = 1'b0;
  logic         eng_pending = 1'b0;
  logic         eng_replaced = 1'b0;
  logic         eng_overrun = 1'b0;
  logic         eng_load_valid = 1'b0;
  logic [  3:0] eng_load_index = '0;
  logic [127:0] eng_load_data = '0;
  logic         eng_sample_valid = 1'b0;
  logic [  7:0] eng_sample_data = '0;
  logic [  8:0] eng_sample_index = '0;
  logic         eng_sample_last = 1'b0;
  logic         eng_drained;
  logic         eng_store_request = 1'b0;
  logic [  3:0] eng_store_index = '0;
  logic [127:0] eng_store_data;
  logic         eng_promoted;
  logic         dump_valid;
  logic [  1:0] dump_beat;
  logic [127:0] dump_data;
  logic         dump_raw_log;

  always #1 clk = ~clk;

  ml_corr #(
      .BAND(Band)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .profile_bus      (profile_bus),
      .eng_slot_start   (eng_slot_start),
      .eng_channel      (eng_channel),
      .eng_block        (eng_block),
      .eng_generation   (eng_generation),
      .eng_activate     (eng_activate),
      .eng_pending      (eng_pending),
      .eng_replaced     (eng_replaced),
      .eng_overrun      (eng_overrun),
      .eng_load_valid   (eng_load_valid),
      .eng_load_index   (eng_load_index),
      .eng_load_data    (eng_load_data),
      .eng_sample_valid (eng_sample_valid),
      .eng_sample_data  (eng_sample_data),
      .eng_sample_index (eng_sample_index),
      .eng_sample_last  (eng_sample_last),
      .eng_drained      (eng_drained),
      .eng_store_request(eng_store_request),
      .eng_store_index  (eng_store_index),
      .eng_store_data   (eng_store_data),
      .eng_promoted     (eng_promoted),
      .dump_valid       (dump_valid),
      .dump_beat        (dump_beat),
      .dump_data        (dump_data),
      .dump_raw_log     (dump_raw_log),
      .latch_armed      (1'b0),
      .latch_block      (32'd0),
      .latch_position   (9'd0),
      .capture_valid    (),
      .capture_channel  (),
      .capture_generation(),
      .capture_data     (),
      .table_reg_request  (1'b0),
      .ureg_write         (1'b0),
      .ureg_address       ('0),
      .ureg_write_data    ('0),
      .table_reg_done     (),
      .table_reg_error    (),
      .table_reg_read_data(),
      .table_busy         (1'b0)
  );

  // DUMP MONITOR
  logic [511:0] record_shift;
  logic [511:0] records[$];
  bit records_log[$];
  int promoted_count;
  int errors;

  always @(posedge clk) begin
    if (rst_n && dump_valid) begin
      record_shift[dump_beat*128+:128] <= dump_data;
      if (dump_beat == 2'd3) begin
        records.push_back({dump_data, record_shift[383:0]});
        records_log.push_back(dump_raw_log);
      end
    end
    if (rst_n && eng_promoted) promoted_count <= promoted_count + 1;
  end

  // Beats must come as 0, 1, 2, 3 on consecutive cycles.
  logic [1:0] beat_expected = 2'd0;
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_expected <= 2'd0;
    end else if (dump_valid) begin
      if (dump_beat != beat_expected) begin
        $display("ERROR: dump beat %0d where %0d was due", dump_beat, beat_expected);
        errors++;
      end
      beat_expected <= dump_beat + 2'd1;
    end else if (beat_expected != 2'd0) begin
      $display("ERROR: dump record stopped after beat %0d", beat_expected - 2'd1);
      errors++;
      beat_expected <= 2'd0;
    end
  end

  // STIMULUS AND COMPARE
  int stimulus_file;
  int expect_file;
  int idle_percent;
  int records_compared;
  int stores_compared;
  int slots;
  string line;

  task automatic idle_cycles();
    while ($urandom_range(99) < idle_percent) @(negedge clk);
  endtask

  task automatic next_expect(output string text);
    text = "";
    while (!$feof(
        expect_file
    )) begin
      void'($fgets(text, expect_file));
      if (text.len() > 0 && text[0] != "#") return;
    end
  endtask

  task automatic finish_slot();
    string text;
    int count;
    int index;
    int log_value;
    logic [511:0] record;
    logic [127:0] word;
    logic [127:0] stored[3:9];

    repeat (DrainTimeout) begin
      if (eng_drained) break;
      @(negedge clk);
    end
    if (!eng_drained) begin
      $display("ERROR: slot %0d never drained", slots);
      errors++;
    end

    // Words 3 to 9 are requested on consecutive cycles.
    @(negedge clk);
    for (int w = 3; w <= 10; w++) begin
      if (w > 3) stored[w-1] = eng_store_data;
      eng_store_request = w <= 9;
      eng_store_index   = 4'(w);
      @(negedge clk);
    end
    eng_store_request = 1'b0;

    repeat (12) @(negedge clk);

    next_expect(text);
    if ($sscanf(text, "P %d", count) != 1) begin
      $display("ERROR: expected file out of step at promotion: %s", text);
      errors++;
    end else if (promoted_count != count) begin
      $display("ERROR: slot %0d promoted %0d times, want %0d", slots, promoted_count, count);
      errors++;
    end
    promoted_count = 0;

    next_expect(text);
    void'($sscanf(text, "N %d", count));
    for (int d = 0; d < count; d++) begin
      next_expect(text);
      void'($sscanf(text, "D %d %h", log_value, record));
      if (records.size() == 0) begin
        $display("ERROR: slot %0d missing dump\n  want %0128h", slots, record);
        errors++;
      end else begin
        if (records[0] !== record || records_log[0] != 1'(log_value)) begin
          $display("ERROR: slot %0d dump\n  got  %0128h log %0d\n  want %0128h log %0d", slots,
                   records[0], records_log[0], record, log_value);
          errors++;
        end
        void'(records.pop_front());
        void'(records_log.pop_front());
        records_compared++;
      end
    end
    if (records.size() != 0) begin
      $display("ERROR: slot %0d emitted %0d unexpected dumps", slots, records.size());
      errors += records.size();
      records.delete();
      records_log.delete();
    end

    for (int w = 3; w <= 9; w++) begin
      next_expect(text);
      if ($sscanf(text, "W %d %h", index, word) != 2 || index != w) begin
        $display("ERROR: expected file out of step at store %0d: %s", w, text);
        errors++;
      end else if (stored[w] !== word) begin
        $display("ERROR: slot %0d word %0d\n  got  %032h\n  want %032h", slots, w, stored[w], word);
        errors++;
      end
      stores_compared++;
    end
    slots++;
  endtask

  initial begin
    string path;
    int seed;
    int index;
    int channel;
    int generation;
    int activate;
    int pending;
    int replaced;
    int overrun;
    logic [31:0] block;
    logic [127:0] word;
    logic [863:0] bus;
    logic [8*BlockSamples-1:0] block_samples;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("idle=%d", idle_percent)) idle_percent = 20;
    void'($urandom(seed));
    if (!$value$plusargs("stimulus=%s", path)) path = "dv/tests/cases/corr_bringup_seed1.stim";
    stimulus_file = $fopen(path, "r");
    if (!$value$plusargs("expect=%s", path)) path = "dv/tests/cases/corr_bringup_seed1.expect";
    expect_file = $fopen(path, "r");
    if (stimulus_file == 0 || expect_file == 0) begin
      $display("TEST FAILED: vector files missing");
      $finish;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    while (!$feof(
        stimulus_file
    )) begin
      void'($fgets(line, stimulus_file));
      if (line.len() == 0 || line[0] == "#") continue;
      case (line[0])
        "B": begin
          void'($sscanf(line, "B %h", bus));
          for (int k = 0; k < 4; k++)
            profile_bus[k*ProfileBits+:ProfileBits] =
                ProfileBits'(bus[k*StimulusProfileBits+:StimulusProfileBits]);
          @(negedge clk);
        end
        "S": begin
          void'($sscanf(
              line,
              "S %d %h %d %d %d %d %d",
              channel,
              block,
              generation,
              activate,
              pending,
              replaced,
              overrun
          ));
          eng_slot_start = 1'b1;
          eng_channel    = 5'(channel);
          eng_block      = block;
          eng_generation = 4'(generation);
          eng_activate   = 1'(activate);
          eng_pending    = 1'(pending);
          eng_replaced   = 1'(replaced);
          eng_overrun    = 1'(overrun);
          @(negedge clk);
          eng_slot_start = 1'b0;
          eng_generation = 4'($urandom);
        end
        "L": begin
          void'($sscanf(line, "L %d %h", index, word));
          idle_cycles();
          eng_load_valid = 1'b1;
          eng_load_index = 4'(index);
          eng_load_data  = word;
          @(negedge clk);
          eng_load_valid = 1'b0;
          eng_load_data  = {4{$urandom}};
        end
        "X": begin
          void'($sscanf(line, "X %h", block_samples));
          for (int position = 0; position < BlockSamples; position++) begin
            idle_cycles();
            eng_sample_valid = 1'b1;
            eng_sample_data  = block_samples[8*position+:8];
            eng_sample_index = 9'(position);
            eng_sample_last  = position == BlockSamples - 1;
            @(negedge clk);
            eng_sample_valid = 1'b0;
            eng_sample_data  = 8'($urandom);
          end
        end
        "E": finish_slot();
        default: ;
      endcase
    end

    $display("%0d slots, %0d dumps and %0d stored words compared", slots, records_compared,
             stores_compared);
    if (records_compared < MinRecords) begin
      $display("ERROR: only %0d dumps compared", records_compared);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
