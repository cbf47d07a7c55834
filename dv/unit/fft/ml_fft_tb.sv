module ml_fft_tb;
  import ml_fft_tb_pkg::*;

  localparam int Words = FFT_POINTS / FFT_WORD_POINTS;
  localparam int CycleLimit = 6400;
  localparam int ReferenceChecks = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic fft_start = 1'b0;
  logic fft_inverse = 1'b0;
  logic fft_busy;
  logic fft_done;
  logic [FFT_EXPONENT_BITS-1:0] fft_exponent;
  logic fft_load_valid = 1'b0;
  logic [FFT_ADDRESS_BITS-1:0] fft_load_address = '0;
  logic [FFT_WORD_BITS-1:0] fft_load_data = '0;
  logic fft_read_valid = 1'b0;
  logic [FFT_ADDRESS_BITS-1:0] fft_read_address = '0;
  logic [FFT_WORD_BITS-1:0] fft_read_data;

  ml_fft u_fft (
      .clk             (clk),
      .rst_n           (rst_n),
      .fft_start       (fft_start),
      .fft_inverse     (fft_inverse),
      .fft_busy        (fft_busy),
      .fft_done        (fft_done),
      .fft_exponent    (fft_exponent),
      .fft_load_valid  (fft_load_valid),
      .fft_load_address(fft_load_address),
      .fft_load_data   (fft_load_data),
      .fft_read_valid  (fft_read_valid),
      .fft_read_address(fft_read_address),
      .fft_read_data   (fft_read_data)
  );

  // CHECKS
  int errors = 0;
  int checks = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR tick %0d: %s", tick, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // CYCLE STATE
  int tick = 0;
  int start_tick = -1;  // tick of the last fft_start, -1 since reset
  bit result_known = 0;  // a transform finished since reset
  bit expect_exponent = 0;
  int expected_exponent;
  int result_re[FFT_POINTS];
  int result_im[FFT_POINTS];
  int load_peak = 0;
  int max_cycles = 0;
  int transforms = 0;
  int result_words_checked = 0;
  int read_tick[$];
  int read_word[$];
  bit [FFT_WORD_BITS-1:0] read_expected[$];

  function automatic bit [FFT_WORD_BITS-1:0] pack_word(ref int re[FFT_POINTS],
                                                       ref int im[FFT_POINTS], input int word);
    bit [FFT_WORD_BITS-1:0] data;
    for (int j = 0; j < FFT_WORD_POINTS; j++) begin
      data[FFT_POINT_BITS*j+:16] = 16'(re[FFT_WORD_POINTS*word+j]);
      data[FFT_POINT_BITS*j+16+:16] = 16'(im[FFT_WORD_POINTS*word+j]);
    end
    return data;
  endfunction

  function automatic int part(bit [FFT_WORD_BITS-1:0] data, int index);
    bit [15:0] value = data[16*index+:16];
    return int'($signed(value));
  endfunction

  // Inputs set after this task returns are seen at the next rising edge
  task automatic step();
    @(negedge clk);
    tick++;
    fft_start = 1'b0;
    fft_load_valid = 1'b0;
    fft_read_valid = 1'b0;

    if (start_tick >= 0) begin
      bit busy_expected = (tick > start_tick) && (tick <= start_tick + FFT_CYCLES);
      checks++;
      if (fft_busy !== busy_expected)
        fail($sformatf(
             "fft_busy %b, expected %b, %0d cycles after start",
             fft_busy,
             busy_expected,
             tick - start_tick
             ));
      if (fft_done !== (tick == start_tick + FFT_CYCLES))
        fail($sformatf("fft_done %b, %0d cycles after start", fft_done, tick - start_tick));
    end else if (fft_busy !== 1'b0 || fft_done !== 1'b0) begin
      fail("fft_busy or fft_done without a start");
    end

    if (expect_exponent && fft_exponent !== 6'(expected_exponent))
      fail($sformatf("fft_exponent %0d, expected %0d", fft_exponent, expected_exponent));

    while (read_tick.size() > 0 && read_tick[0] == tick) begin
      bit [FFT_WORD_BITS-1:0] expected = read_expected[0];
      checks++;
      if (fft_read_data !== expected) begin
        for (int j = 0; j < FFT_WORD_POINTS; j++) begin
          if (fft_read_data[FFT_POINT_BITS*j+:FFT_POINT_BITS] !== expected[FFT_POINT_BITS*j+:FFT_POINT_BITS]) begin
            fail($sformatf(
                 "transform %0d bin %0d: got (%0d, %0d), expected (%0d, %0d)",
                 transforms,
                 FFT_WORD_POINTS * read_word[0] + j,
                 part(
                     fft_read_data, 2 * j
                 ),
                 part(
                     fft_read_data, 2 * j + 1
                 ),
                 part(
                     expected, 2 * j
                 ),
                 part(
                     expected, 2 * j + 1
                 )
                 ));
            break;
          end
        end
      end
      result_words_checked++;
      void'(read_tick.pop_front());
      void'(read_word.pop_front());
      void'(read_expected.pop_front());
    end
  endtask

  task automatic drive_load(int word, bit [FFT_WORD_BITS-1:0] data);
    fft_load_valid = 1'b1;
    fft_load_address = FFT_ADDRESS_BITS'(word);
    fft_load_data = data;
    if (!fft_busy) begin
      for (int j = 0; j < FFT_WORD_POINTS; j++) begin
        int point_re = int'($signed(data[FFT_POINT_BITS*j+:16]));
        int point_im = int'($signed(data[FFT_POINT_BITS*j+16+:16]));
        if (ml_fft_model::magnitude(point_re) > load_peak)
          load_peak = ml_fft_model::magnitude(point_re);
        if (ml_fft_model::magnitude(point_im) > load_peak)
          load_peak = ml_fft_model::magnitude(point_im);
      end
    end
  endtask

  task automatic drive_read(int word);
    fft_read_valid   = 1'b1;
    fft_read_address = FFT_ADDRESS_BITS'(word);
    if (!fft_busy && result_known) begin
      read_tick.push_back(tick + FFT_READ_LATENCY);
      read_word.push_back(word);
      read_expected.push_back(pack_word(result_re, result_im, word));
    end
  endtask

  // LOAD, READ AND START
  // Loads the next input in a random word order while the previous result
  // is read in a random order, then starts the transform. The last load can
  // share the start cycle.
  int input_re[FFT_POINTS];
  int input_im[FFT_POINTS];

  task automatic load_and_start(bit inverse, int decoy, int idle_percent);
    int load_order[Words];
    int read_order[Words];
    int loads = 0;
    int reads = result_known ? 0 : Words;
    bit start_with_load = ($urandom % 3) == 0;
    ml_fft_model model = new();

    for (int w = 0; w < Words; w++) begin
      load_order[w] = w;
      read_order[w] = w;
    end
    load_order.shuffle();
    if ($urandom % 2 != 0) read_order.shuffle();

    if (decoy != 0) begin
      bit [FFT_WORD_BITS-1:0] data = {$urandom, $urandom, $urandom, $urandom};
      data[FFT_POINT_BITS*($urandom%FFT_WORD_POINTS)+:16] = 16'(-decoy);
      step();
      drive_load($urandom % Words, data);
    end

    while (loads < Words || reads < Words) begin
      step();
      if ($urandom % 100 < idle_percent) continue;
      if (loads < Words && !(start_with_load && loads == Words - 1) && ($urandom % 4 != 0)) begin
        drive_load(load_order[loads], pack_word(input_re, input_im, load_order[loads]));
        loads++;
      end
      if (reads < Words && ($urandom % 4 != 0)) begin
        drive_read(read_order[reads]);
        reads++;
      end
      if (start_with_load && loads == Words - 1 && reads == Words) break;
    end

    step();
    if (start_with_load) begin
      drive_load(load_order[Words-1], pack_word(input_re, input_im, load_order[Words-1]));
      if ($urandom % 2 != 0) drive_read($urandom % Words);
    end
    fft_start = 1'b1;
    fft_inverse = inverse;
    start_tick = tick;
    expect_exponent = 0;

    // Expected result, from the words as loaded
    model.re = input_re;
    model.im = input_im;
    model.transform(inverse, load_peak);
    result_re = model.re;
    result_im = model.im;
    expected_exponent = model.exponent;
  endtask

  // Wait for fft_done, with port traffic that must be ignored if noisy
  task automatic finish(bit noisy);
    int begin_tick = start_tick;
    while (tick < begin_tick + FFT_CYCLES + 2000) begin
      step();
      if (fft_done) break;
      if (noisy && ($urandom % 8 == 0)) begin
        drive_load($urandom % Words, {$urandom, $urandom, $urandom, $urandom});
        drive_read($urandom % Words);
      end
    end
    check(fft_done === 1'b1, "no fft_done");
    if (tick - begin_tick > max_cycles) max_cycles = tick - begin_tick;
    check(tick - begin_tick <= CycleLimit, $sformatf("transform took %0d cycles", tick - begin_tick
          ));
    if (noisy && ($urandom % 2 != 0)) drive_load($urandom % Words, {4{32'h8000_8000}});
    check(fft_exponent === 6'(expected_exponent), $sformatf(
          "exponent %0d, expected %0d", fft_exponent, expected_exponent));
    expect_exponent = 1;
    result_known = 1;
    load_peak = 0;
    transforms++;
  endtask

  // Read the whole last result with no loads
  task automatic drain_result();
    for (int w = 0; w < Words; w++) begin
      step();
      drive_read(w);
    end
    repeat (FFT_READ_LATENCY + 1) step();
  endtask

  // MODEL AGAINST A FLOATING TRANSFORM
  int reference_checks = 0;

  function automatic void check_reference(ref int re[FFT_POINTS], ref int im[FFT_POINTS],
                                          input bit inverse);
    real x_re[FFT_POINTS], x_im[FFT_POINTS];
    real error = 0.0, energy = 0.0, scale;
    ml_fft_model model = new();
    model.re = re;
    model.im = im;
    model.transform(inverse, model.peak());
    for (int n = 0; n < FFT_POINTS; n++) begin
      x_re[n] = real'(re[n]);
      x_im[n] = real'(im[n]);
    end
    ml_fft_model::reference(inverse, x_re, x_im);
    scale = 2.0 ** model.exponent;
    for (int n = 0; n < FFT_POINTS; n++) begin
      error += (real'(model.re[n]) * scale - x_re[n]) ** 2 + (real'(model.im[n]) * scale - x_im[n]) ** 2;
      energy += x_re[n] ** 2 + x_im[n] ** 2;
    end
    check(error <= 1.0e-6 * energy, $sformatf(
          "model differs from a floating transform, error to signal %g", error / energy));
    reference_checks++;
  endfunction

  // TESTS
  bit busy_traffic = 0;  // loads and reads while busy, which must be ignored
  int pattern_count[PATTERN_COUNT];
  int inverse_count[2];

  task automatic run_one(ml_fft_pattern_e pattern, bit inverse, int idle_percent, bit noisy);
    int decoy;
    fill_pattern(pattern, input_re, input_im, decoy);
    if (reference_checks < ReferenceChecks && (pattern == PATTERN_RANDOM_FULL || pattern == PATTERN_TONE))
      check_reference(input_re, input_im, inverse);
    load_and_start(inverse, decoy, idle_percent);
    finish(noisy);
    pattern_count[pattern]++;
    inverse_count[inverse]++;
  endtask

  task automatic reset_cycle();
    step();
    rst_n = 1'b0;
    start_tick = -1;
    result_known = 0;
    expect_exponent = 0;
    load_peak = 0;
    read_tick.delete();
    read_word.delete();
    read_expected.delete();
    repeat (3) step();
    rst_n = 1'b1;
    step();
  endtask

  task automatic test_random(int count);
    for (int t = 0; t < count; t++) begin
      ml_fft_pattern_e pattern = ml_fft_pattern_e'($urandom % PATTERN_COUNT);
      run_one(pattern, $urandom % 2 != 0, ($urandom % 2 != 0) ? 0 : 30,
              busy_traffic && ($urandom % 2 != 0));
    end
    drain_result();
  endtask

  task automatic test_directed();
    int decoy;

    for (int p = 0; p < PATTERN_COUNT; p++) begin
      for (int inverse = 0; inverse < 2; inverse++) begin
        run_one(ml_fft_pattern_e'(p), inverse[0], 0, busy_traffic);
      end
    end
    drain_result();

    // Reset in the middle of a transform, then a clean one
    fill_pattern(PATTERN_RANDOM_FULL, input_re, input_im, decoy);
    load_and_start(1'b0, 0, 0);
    repeat (FFT_CYCLES / 2) step();
    reset_cycle();
    check(fft_busy === 1'b0 && fft_done === 1'b0, "busy or done after reset");
    run_one(PATTERN_TONE, 1'b1, 0, 0);

    // Inverse of a forward result
    fill_pattern(PATTERN_RANDOM_MEDIUM, input_re, input_im, decoy);
    begin
      ml_fft_model model = new();
      model.re = input_re;
      model.im = input_im;
      model.transform(1'b0, model.peak());
      input_re = model.re;
      input_im = model.im;
      load_and_start(1'b1, 0, 0);
      finish(0);
    end
    drain_result();
  endtask

  initial begin
    int seed;
    int count;
    string test_name;
    seed = 1;
    count = 60;
    test_name = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("transforms=%d", count));
    busy_traffic = $test$plusargs("busy_traffic");
    void'($urandom(seed));

    repeat (3) step();
    rst_n = 1'b1;
    step();

    case (test_name)
      "random": test_random(count);
      "directed": test_directed();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    check(transforms > 0 && result_words_checked > 0, "no transform was checked");
    check(reference_checks > 0, "the model was never checked against a floating transform");
    for (int p = 0; p < PATTERN_COUNT; p++)
    if (pattern_count[p] == 0 && test_name == "directed")
      fail($sformatf("pattern %s never ran", pattern_name(ml_fft_pattern_e'(p))));
    $display(
        "fft: %0d transforms (%0d forward, %0d inverse), %0d result words, longest %0d cycles (limit %0d)",
        transforms, inverse_count[0], inverse_count[1], result_words_checked, max_cycles,
        CycleLimit);
    if (errors == 0) $display("TEST PASSED: fft_%s, %0d checks", test_name, checks);
    else $display("TEST FAILED: fft_%s, %0d errors in %0d checks", test_name, errors, checks);
    $finish;
  end

  initial begin
    #(64'd400_000_000);
    $display("TEST FAILED: time limit");
    $finish;
  end
endmodule
