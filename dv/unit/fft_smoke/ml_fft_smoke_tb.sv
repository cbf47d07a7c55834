// Bring-up testbench of ml_fft against a double-precision DFT.
module ml_fft_smoke_tb;

  `include "ml_fft.vh"

  localparam int N = FFT_POINTS;
  localparam int WORDS = N / FFT_WORD_POINTS;
  localparam int SAMPLE = FFT_SAMPLE_BITS;
  localparam int CYCLE_BUDGET = 6400;
  localparam int TIMEOUT_CYCLES = 2_000_000;
  localparam real PI = 3.14159265358979323846;

  // Largest new error of one pass at one point, in output LSB: shift rounding
  // and product rounding of at most half an LSB per component, and twiddles
  // off by at most half of 2^-14 per component on values of at most 23,171.
  localparam real PASS_ERROR = 0.5 * $sqrt(
      2.0
  ) * 1.0001 + 23171.0 * $sqrt(
      2.0
  ) * 0.5 / 16384.0 + 0.5 * $sqrt(
      2.0
  );

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("TEST FAILED (too many errors)");
      $finish;
    end
  endtask

  // DUT
  logic fft_start = 1'b0;
  logic fft_inverse = 1'b0;
  logic fft_busy;
  logic fft_done;
  logic [5:0] fft_exponent;
  logic fft_load_valid = 1'b0;
  logic [9:0] fft_load_address = '0;
  logic [127:0] fft_load_data = '0;
  logic fft_read_valid = 1'b0;
  logic [9:0] fft_read_address = '0;
  logic [127:0] fft_read_data;

  ml_fft u_dut (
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

  // DATA
  int input_i[N];  // next transform's input
  int input_q[N];
  int result_i[N];  // what the read port returned
  int result_q[N];
  real reference_i[N];  // DFT of the transform waiting to be read
  real reference_q[N];
  real table_cos[N];
  real table_sin[N];
  int pending_exponent;
  int pending_shift[FFT_PASSES];
  string pending_name;
  bit pending = 0;
  int reads_done = 0;
  real worst_error = 0.0;
  real worst_ratio = 0.0;
  int transforms = 0;

  // READ CAPTURE
  logic [FFT_READ_LATENCY:1] read_pipe = '0;
  logic [9:0] read_pipe_address[FFT_READ_LATENCY:1];

  always @(posedge clk) begin
    if (read_pipe[FFT_READ_LATENCY]) begin
      for (int point = 0; point < FFT_WORD_POINTS; point++) begin
        result_i[4*read_pipe_address[FFT_READ_LATENCY]+point] =
            int'($signed(fft_read_data[32*point+:SAMPLE]));
        result_q[4*read_pipe_address[FFT_READ_LATENCY]+point] =
            int'($signed(fft_read_data[32*point+SAMPLE+:SAMPLE]));
      end
      reads_done++;
    end
    read_pipe <= {read_pipe[FFT_READ_LATENCY-1:1], fft_read_valid};
    read_pipe_address[1] <= fft_read_address;
    for (int stage = 2; stage <= FFT_READ_LATENCY; stage++) begin
      read_pipe_address[stage] <= read_pipe_address[stage-1];
    end
  end

  // TIMING MONITOR
  // The shift of each pass is taken from the design only to size the error
  // bound. The exponent at the port must be their sum.
  longint start_cycle = 0;
  longint done_cycle = 0;
  int observed_shift[FFT_PASSES];

  always @(posedge clk) begin
    if (fft_start && !fft_busy) start_cycle <= cycle;
    if (fft_done) done_cycle <= cycle;
    if (u_dut.fft_running && u_dut.fft_count == 1) begin
      observed_shift[u_dut.fft_pass] <= int'(u_dut.fft_shift);
    end
  end

  // REFERENCE
  task automatic reference_dft(input bit inverse);
    real sum_i;
    real sum_q;
    real sign = inverse ? 1.0 : -1.0;
    for (int bin = 0; bin < N; bin++) begin
      sum_i = 0.0;
      sum_q = 0.0;
      for (int point = 0; point < N; point++) begin
        int  angle = (point * bin) % N;
        real c = table_cos[angle];
        real s = sign * table_sin[angle];
        sum_i += input_i[point] * c - input_q[point] * s;
        sum_q += input_i[point] * s + input_q[point] * c;
      end
      reference_i[bin] = sum_i;
      reference_q[bin] = sum_q;
    end
  endtask

  function automatic logic [127:0] pack_word(input int address);
    logic [127:0] word;
    for (int point = 0; point < FFT_WORD_POINTS; point++) begin
      word[32*point+:SAMPLE] = SAMPLE'(input_i[4*address+point]);
      word[32*point+SAMPLE+:SAMPLE] = SAMPLE'(input_q[4*address+point]);
    end
    return word;
  endfunction

  // PORT TRAFFIC
  // Loads the input and reads the last result in the same cycles, with
  // random idle cycles. The last load and the last read may be held back to
  // the fft_start cycle.
  task automatic load_and_read(input bit do_load, input bit do_read, input bit hold_last);
    int last = hold_last ? WORDS - 2 : WORDS - 1;
    for (int address = 0; address <= last; address++) begin
      while ($urandom_range(
          0, 7
      ) == 0) begin
        @(posedge clk);
        fft_load_valid <= 1'b0;
        fft_read_valid <= 1'b0;
      end
      @(posedge clk);
      fft_load_valid   <= do_load;
      fft_load_address <= 10'(address);
      fft_load_data    <= pack_word(address);
      fft_read_valid   <= do_read;
      fft_read_address <= 10'(address);
    end
    @(posedge clk);
    fft_load_valid <= 1'b0;
    fft_read_valid <= 1'b0;
  endtask

  task automatic start(input bit inverse, input bit last_with_start, input bit read_with_start);
    @(posedge clk);
    fft_start   <= 1'b1;
    fft_inverse <= inverse;
    if (last_with_start) begin
      fft_load_valid   <= 1'b1;
      fft_load_address <= 10'(WORDS - 1);
      fft_load_data    <= pack_word(WORDS - 1);
    end
    if (read_with_start) begin
      fft_read_valid   <= 1'b1;
      fft_read_address <= 10'(WORDS - 1);
    end
    @(posedge clk);
    fft_start      <= 1'b0;
    fft_inverse    <= 1'b0;
    fft_load_valid <= 1'b0;
    fft_read_valid <= 1'b0;
  endtask

  task automatic wait_done();
    longint limit = cycle + 2 * CYCLE_BUDGET;
    while (!fft_done) begin
      @(posedge clk);
      if (cycle > limit) begin
        fail("no fft_done");
        return;
      end
    end
    @(posedge clk);
    #0;
  endtask

  // CHECK
  task automatic check_result();
    int  shift_sum = 0;
    real bound_max = 0.0;
    real bound_rms = 0.0;
    real scale = 2.0 ** pending_exponent;
    real square_sum = 0.0;
    real largest = 0.0;
    real rms;
    int  bad = 0;

    // Error bounds in output LSB: a pass multiplies an earlier error by at
    // most 4 / 2^k at one point and by exactly 2 / 2^k in RMS over all points.
    for (int pass = 0; pass < FFT_PASSES; pass++) begin
      real gain_max = 1.0;
      real gain_rms = 1.0;
      for (int later = pass + 1; later < FFT_PASSES; later++) begin
        gain_max *= 4.0 / (2.0 ** pending_shift[later]);
        gain_rms *= 2.0 / (2.0 ** pending_shift[later]);
      end
      bound_max += PASS_ERROR * gain_max;
      bound_rms += PASS_ERROR * gain_rms;
      shift_sum += pending_shift[pass];
    end
    if (shift_sum != pending_exponent)
      fail($sformatf(
           "%s: exponent %0d, shifts add to %0d", pending_name, pending_exponent, shift_sum));

    for (int bin = 0; bin < N; bin++) begin
      real error_i;
      real error_q;
      real error;
      error_i = result_i[bin] - reference_i[bin] / scale;
      error_q = result_q[bin] - reference_q[bin] / scale;
      error   = $sqrt(error_i * error_i + error_q * error_q);
      square_sum += error * error;
      if (error > largest) largest = error;
      if (error > bound_max && bad++ < 5) begin
        fail($sformatf(
             "%s: bin %0d is (%0d, %0d), expected (%.2f, %.2f), error %.2f above %.2f",
             pending_name,
             bin,
             result_i[bin],
             result_q[bin],
             reference_i[bin] / scale,
             reference_q[bin] / scale,
             error,
             bound_max
             ));
      end
    end
    rms = $sqrt(square_sum / N);
    if (rms > bound_rms)
      fail($sformatf("%s: RMS error %.3f above %.3f", pending_name, rms, bound_rms));
    if (largest > worst_error) worst_error = largest;
    if (largest / bound_max > worst_ratio) worst_ratio = largest / bound_max;
    $display(
        "%0d: %s exponent %0d shifts %0d %0d %0d %0d %0d %0d, max error %.2f (bound %.1f), RMS %.3f (bound %.2f) LSB",
        cycle, pending_name, pending_exponent, pending_shift[0], pending_shift[1], pending_shift[2],
        pending_shift[3], pending_shift[4], pending_shift[5], largest, bound_max, rms, bound_rms);
  endtask

  // One transform. The previous result is read while this input is loaded,
  // or read on its own first when streaming is off.
  task automatic transform(input string name, input bit inverse, input bit stream);
    longint cycles;
    int reads_before = reads_done;
    bit read_previous = pending;
    bit hold_last = stream && $urandom_range(0, 1) == 1;

    if (read_previous && !stream) begin
      load_and_read(1'b0, 1'b1, 1'b0);
      repeat (FFT_READ_LATENCY + 1) @(posedge clk);
    end
    load_and_read(1'b1, read_previous && stream, hold_last);
    start(inverse, hold_last, read_previous && stream && hold_last);
    if (read_previous) begin
      repeat (FFT_READ_LATENCY + 1) @(posedge clk);
      if (reads_done - reads_before != WORDS)
        fail($sformatf("%0d reads returned, expected %0d", reads_done - reads_before, WORDS));
      check_result();
    end

    reference_dft(inverse);
    wait_done();
    cycles = done_cycle - start_cycle;
    if (cycles != longint'(FFT_CYCLES))
      fail($sformatf("%s: %0d cycles from start to done, expected %0d", name, cycles, FFT_CYCLES));
    if (cycles > longint'(CYCLE_BUDGET))
      fail($sformatf("%s: %0d cycles above the budget", name, cycles));
    pending_exponent = int'(fft_exponent);
    pending_shift = observed_shift;
    pending_name = name;
    pending = 1;
    transforms++;
  endtask

  task automatic finish_reads();
    int reads_before = reads_done;
    load_and_read(1'b0, 1'b1, 1'b0);
    repeat (FFT_READ_LATENCY + 1) @(posedge clk);
    if (reads_done - reads_before != WORDS) fail("reads missing");
    check_result();
    pending = 0;
  endtask

  // STIMULI
  task automatic clear_input();
    for (int point = 0; point < N; point++) begin
      input_i[point] = 0;
      input_q[point] = 0;
    end
  endtask

  task automatic random_input(input int amplitude);
    for (int point = 0; point < N; point++) begin
      input_i[point] = $urandom_range(0, 2 * amplitude) - amplitude;
      input_q[point] = $urandom_range(0, 2 * amplitude) - amplitude;
    end
  endtask

  task automatic tone_input(input real cycles, input real amplitude, input real phase);
    for (int point = 0; point < N; point++) begin
      real angle = 2.0 * PI * cycles * point / N + phase;
      input_i[point] = int'($floor(amplitude * $cos(angle) + 0.5));
      input_q[point] = int'($floor(amplitude * $sin(angle) + 0.5));
    end
  endtask

  task automatic impulse_tests();
    clear_input();
    input_i[0] = 32767;
    transform("impulse at 0", 1'b0, 1'b0);
    clear_input();
    input_i[1234] = -32768;
    input_q[1234] = 32767;
    transform("impulse at 1234", 1'b0, 1'b1);
    clear_input();
    input_q[4095] = 1;
    transform("unit impulse at 4095, inverse", 1'b1, 1'b1);
    clear_input();
    input_i[$urandom_range(0, N-1)] = -32768;
    input_i[$urandom_range(0, N-1)] = 5000;
    transform("two impulses", 1'b0, 1'b0);
  endtask

  task automatic tone_tests();
    tone_input(17.0, 30000.0, 0.3);
    transform("tone at bin 17", 1'b0, 1'b1);
    tone_input(-1000.0, 30000.0, 1.0);
    transform("tone at bin -1000", 1'b0, 1'b1);
    tone_input(333.37, 20000.0, 0.0);
    transform("tone between bins", 1'b0, 1'b0);
    tone_input(2048.0, 3000.0, 0.7);
    transform("tone at bin 2048, inverse", 1'b1, 1'b1);
  endtask

  task automatic random_tests();
    random_input(32767);
    input_i[7] = -32768;
    transform("random full scale", 1'b0, 1'b0);
    random_input(32767);
    transform("random full scale, inverse", 1'b1, 1'b1);
    random_input(3000);
    transform("random 12 bits", 1'b0, 1'b1);
    random_input(20000);
    transform("random 15 bits, inverse", 1'b1, 1'b1);
  endtask

  task automatic small_tests();
    random_input(7);
    transform("random 4 bits", 1'b0, 1'b1);
    random_input(1);
    transform("random 2 bits, inverse", 1'b1, 1'b1);
    clear_input();
    transform("zero input", 1'b0, 1'b1);
  endtask

  // MAIN
  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    for (int angle = 0; angle < N; angle++) begin
      table_cos[angle] = $cos(2.0 * PI * angle / N);
      table_sin[angle] = $sin(2.0 * PI * angle / N);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    case (test)
      "impulse": impulse_tests();
      "tone": tone_tests();
      "random": random_tests();
      "small": small_tests();
      default: fail($sformatf("unknown test %s", test));
    endcase
    if (pending) finish_reads();

    $display("%0d transforms of %0d cycles each, worst error %.2f LSB, %.0f%% of its bound",
             transforms, FFT_CYCLES, worst_error, 100.0 * worst_ratio);
    if (transforms == 0) fail("no transform ran");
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
