module ml_acq_tb;
  import ml_model_pkg::*;
  import ml_acq_tb_pkg::*;

  localparam int TrackCycles = 26;
  localparam int TrackPerAcq = 10;
  localparam int AcqLatency = 5;  // after track_valid of tracking sample 10k+9
  localparam int SampleCycles = TrackCycles * TrackPerAcq;
  localparam int TrackArray = 4096;
  localparam int CaSearchLimit = 6_383_520;  // 12 ms of core clock
  localparam int CmSearchLimit = 1_595_880;  // 3 ms
  localparam int L5SearchLimit = 1_063_920;  // 2 ms
  localparam int RecordWait = 40_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic acq_reg_request = 1'b0;
  logic ureg_write = 1'b0;
  logic [15:0] ureg_address = '0;
  logic [31:0] ureg_write_data = '0;
  logic acq_reg_done;
  logic acq_reg_error;
  logic [31:0] acq_reg_read_data;
  logic [ML_PROFILES*PBUS_BITS-1:0] profile_bus;
  logic [ML_BANDS-1:0] track_valid = '0;
  logic [8*ML_BANDS-1:0] track_sample = '0;
  logic [32*ML_BANDS-1:0] track_index = '0;
  logic [ML_BANDS-1:0] acq_valid = '0;
  logic [8*ML_BANDS-1:0] acq_sample = '0;
  logic [32*ML_BANDS-1:0] acq_index = '0;
  logic loop_job_valid = 1'b0;
  logic loop_job_ready;
  logic [ML_ACQ_JOB_BITS-1:0] loop_job_data = '0;
  logic acq_loop_valid;
  logic [ML_ACQ_RESULT_BITS-1:0] acq_loop_data;
  logic acq_record_valid;
  logic [1:0] acq_record_beat;
  logic [127:0] acq_record_data;
  logic acq_record_ready = 1'b1;
  logic [ACQ_IRQ_BITS-1:0] acq_irq_event;

  ml_acq u_acq (
      .clk              (clk),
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

  // CHECKS
  int errors = 0;
  int checks = 0;

  function automatic int now_tick();
    return int'($time / 2);
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR tick %0d: %s", now_tick(), message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // SAMPLE STREAMS
  // Driven on the falling edge from precomputed arrays. Sample k of the
  // acquisition stream has index acq_base + k and tracking sample m has
  // index 10 acq_base + m.
  byte unsigned acq_data[ML_BANDS][];
  byte unsigned track_data[ML_BANDS][];
  int unsigned acq_base = 0;
  int unsigned acq_count = 0;
  int unsigned track_count = 0;
  int track_phase = 0;
  int acq_delay = -1;
  int stream_start_tick = 0;

  always @(negedge clk) begin
    track_valid = '0;
    acq_valid   = '0;
    if (!rst_n) begin
      acq_count = 0;
      track_count = 0;
      track_phase = 0;
      acq_delay = -1;
      stream_start_tick = now_tick() + 1;
    end else begin
      if (acq_delay > 0) acq_delay--;
      if (acq_delay == 0) begin
        acq_valid = '1;
        for (int b = 0; b < ML_BANDS; b++) begin
          acq_sample[8*b+:8]  = acq_data[b][acq_count%acq_data[b].size()];
          acq_index[32*b+:32] = acq_base + acq_count;
        end
        acq_count++;
        acq_delay = -1;
      end
      if (track_phase == 0) begin
        track_valid = '1;
        for (int b = 0; b < ML_BANDS; b++) begin
          track_sample[8*b+:8]  = track_data[b][track_count%track_data[b].size()];
          track_index[32*b+:32] = TrackPerAcq * acq_base + track_count;
        end
        if (track_count % TrackPerAcq == TrackPerAcq - 1) acq_delay = AcqLatency;
        track_count++;
      end
      track_phase = (track_phase == TrackCycles - 1) ? 0 : track_phase + 1;
    end
  end

  // Cycle in which acquisition sample k is presented
  function automatic longint sample_tick(longint k);
    return longint'(stream_start_tick) + longint'(SampleCycles) * k +
        longint'(TrackCycles * (TrackPerAcq - 1) + AcqLatency);
  endfunction

  function automatic longint track_tick(longint m);
    return longint'(stream_start_tick) + longint'(TrackCycles) * m;
  endfunction

  // SNAPSHOT STREAMS
  // Aided L5 jobs capture the tracking stream, every other mode the CIC stream.
  function automatic bit tracking_job(ml_acq_job job);
    return job.mode() == ACQ_MODE_L5;
  endfunction

  function automatic int unsigned stream_index(bit tracking, longint k);
    return tracking ? 32'(longint'(TrackPerAcq) * acq_base + k) : 32'(longint'(acq_base) + k);
  endfunction

  function automatic longint stream_tick(bit tracking, longint k);
    return tracking ? track_tick(k) : sample_tick(k);
  endfunction

  function automatic byte unsigned stream_sample(bit tracking, int band, longint k);
    if (tracking) return track_data[band][k%track_data[band].size()];
    return acq_data[band][k%acq_data[band].size()];
  endfunction

  // AIDED L5 MILLISECONDS
  function automatic int job_milliseconds(ml_acq_job job);
    return (job.mode() == ACQ_MODE_L5) ? job.noncoherent() : 1;
  endfunction

  function automatic int job_drift(ml_acq_job job);
    return int'($signed(job.word[3][ACQ_DRIFT_LSB+:ACQ_DRIFT_BITS]));
  endfunction

  // Start s(n) of millisecond n from s(0), by the rule of the specification
  function automatic int unsigned millisecond_start(ml_acq_job job, int unsigned first_start,
                                                    int n);
    longint carry = (longint'(n) * longint'(job_drift(job)) + 16) >>> 5;
    return 32'((longint'(first_start) + longint'(ACQ_L5_SPACING) * n + carry) & StartMask);
  endfunction

  // Checks of the job before its length. An aided L5 job of 2 to 10 milliseconds
  // passes the rules that a one-millisecond job passes.
  function automatic bit [3:0] expected_check(ml_acq_job job);
    ml_acq_job single;
    int count = job.noncoherent();
    if (job.mode() != ACQ_MODE_L5 || count < 2 || count > ACQ_L5_NONCOHERENT_MAX)
      return model.check(job);
    single = new();
    single.word = job.word;
    single.set(0, ACQ_NONCOHERENT_LSB, ACQ_NONCOHERENT_BITS, 1);
    return model.check(single);
  endfunction

  // CAPTURE STARTS
  // Index of the first sample of every snapshot the unit captures, probed inside the
  // snapshot unit because no port shows the starts of later milliseconds.
  int unsigned capture_starts[$];

  always @(posedge clk) begin
    if (rst_n && u_acq.u_snap.cap_take && u_acq.u_snap.cap_state == 2'd1)
      capture_starts.push_back(32'(u_acq.u_snap.in_index_s1));
  end

  // MONITOR
  // Samples inputs and outputs of each cycle at the rising edge that ends it.
  ml_acq_model model = new();
  ml_acq_seen_t seen[$];
  ml_acq_entry_t entered[$];
  bit [31:0] job_shadow[ML_ACQ_JOB_WORDS];
  bit slot_occupied = 0;
  bit post_pending = 0;
  bit cancel_pending = 0;
  bit post_expect_error = 0;
  bit request_pending = 0;
  bit request_was_post = 0;
  int expected_beat = 0;
  int last_beat_tick = 0;
  ml_acq_seen_t assembling;
  int records_dropped = 0;
  int loop_results = 0;
  int done_count = 0;
  int reject_count = 0;
  bit [3:0] last_status = 0;
  bit [7:0] last_job = 0;
  bit last_source = 0;
  int records_checked = 0;
  int jobs_ok = 0;
  int jobs_rejected = 0;
  longint search_cycles_max = 0;
  longint search_cycles_last = 0;
  longint job_cycles_last = 0;  // from the first sample of millisecond 0
  int unsigned millisecond_first[$];  // stream positions of the last job's milliseconds
  int unsigned snapshot_first_last = 0;
  ml_acq_record_t expected_last;
  bit first_after_reset = 1;

  always @(posedge clk) begin
    automatic int tick = now_tick();
    automatic bit post_now = post_pending;
    automatic bit cancel_now = cancel_pending;
    if (!rst_n) begin
      first_after_reset = 1;
      slot_occupied = 0;
      post_pending = 0;
      cancel_pending = 0;
      request_pending = 0;
      expected_beat = 0;
      entered.delete();
      for (int w = 0; w < ML_ACQ_JOB_WORDS; w++) job_shadow[w] = '0;
      done_count = 0;
      reject_count = 0;
      last_status = 0;
      last_job = 0;
      last_source = 0;
    end else begin
      // A POST acted on in this cycle meets the slot as the previous cycle left it
      if (post_now) post_expect_error = slot_occupied;

      // Register bus
      if (acq_reg_done) begin
        check(request_pending, "acq_reg_done without a request");
        if (request_was_post)
          check(acq_reg_error == post_expect_error, $sformatf(
                "POST answered error %b, expected %b", acq_reg_error, post_expect_error));
        request_pending  = 0;
        request_was_post = 0;
      end
      post_pending   = 0;
      cancel_pending = 0;
      if (cancel_now && entered.size() > 0 && entered[0].cancel_tick < 0)
        entered[0].cancel_tick = tick;
      else if (cancel_now && entered.size() > 0 && entered[0].cancel_tick2 < 0)
        entered[0].cancel_tick2 = tick;
      if (acq_reg_request) begin
        check(!request_pending, "second register request while one is open");
        request_pending = 1;
        if (ureg_write && ureg_address[7:0] < ACQ_REG_POST && ureg_address[1:0] == 0)
          job_shadow[ureg_address[7:2]] = ureg_write_data & job_mask(ureg_address[7:2]);
        if (ureg_write && ureg_address[7:0] == ACQ_REG_CANCEL) cancel_pending = 1;
        if (ureg_write && ureg_address[7:0] == ACQ_REG_POST) begin
          post_pending = 1;
          request_was_post = 1;
        end
      end

      // Loop job port and the slot. The port stays closed in the first cycle after
      // reset.
      if (loop_job_ready !== (!first_after_reset && !slot_occupied && !post_now))
        fail($sformatf(
             "loop_job_ready %b with slot %0s and POST %0s",
             loop_job_ready,
             slot_occupied ? "occupied" : "empty",
             post_now ? "acted on" : "idle"
             ));
      first_after_reset = 0;
      if (post_now) begin
        if (!slot_occupied) enter_job(0, job_shadow);
      end else if (loop_job_valid && loop_job_ready) begin
        bit [31:0] words[ML_ACQ_JOB_WORDS];
        for (int w = 0; w < ML_ACQ_JOB_WORDS; w++) words[w] = loop_job_data[32*w+:32];
        enter_job(1, words);
      end

      // Records
      if (acq_record_valid) begin
        check(acq_record_beat == 2'(expected_beat), $sformatf(
              "record beat %0d, expected %0d", acq_record_beat, expected_beat));
        if (expected_beat != 0)
          check(tick == last_beat_tick + 1, "record beats not on consecutive cycles");
        last_beat_tick = tick;
        assembling.bits[128*acq_record_beat+:128] = acq_record_data;
        if (acq_record_beat == 0) begin
          automatic bit [3:0] status = acq_record_data[ACQ_STATUS_LSB+:4];
          assembling.ready = acq_record_ready;
          assembling.loop_valid = acq_loop_valid;
          assembling.loop_data = acq_loop_data;
          assembling.tick = tick;
          check(acq_irq_event == ((status == 0) ? 2'b01 : 2'b10), $sformatf(
                "acq_irq_event %b in beat 0 of a record with status %0d", acq_irq_event, status));
        end else begin
          check(!acq_loop_valid && acq_irq_event == 0,
                "acq_loop_valid or an interrupt after beat 0");
        end
        expected_beat = (expected_beat + 1) % ML_RECORD_BEATS;
        if (acq_record_beat == 2'd3) begin
          slot_occupied = 0;
          finish_record(assembling);
        end
      end else if (acq_loop_valid || acq_irq_event != 0 || expected_beat != 0) begin
        fail("acq_loop_valid, an interrupt or a record beat missing outside a record");
      end
    end
  end

  function automatic void enter_job(bit from_loop, bit [31:0] words[ML_ACQ_JOB_WORDS]);
    ml_acq_entry_t entry;
    entry.job = new();
    entry.job.word = words;
    entry.job.from_loop = from_loop;
    entry.next_sample = acq_count;
    entry.next_track = track_count;
    entry.cancel_tick = -1;
    entry.cancel_tick2 = -1;
    entered.push_back(entry);
    slot_occupied = 1;
  endfunction

  // SCOREBOARD
  function automatic void finish_record(ml_acq_seen_t record);
    ml_acq_entry_t entry;
    ml_acq_record_t expected;
    bit [3:0] status;
    byte unsigned snapshot[];
    int unsigned first = 0;
    int unsigned next;
    bit tracking;

    seen.push_back(record);
    if (!record.ready) records_dropped++;
    if (entered.size() == 0) begin
      fail("record with no job in the slot");
      return;
    end
    entry = entered.pop_front();
    status = expected_check(entry.job);
    tracking = tracking_job(entry.job);
    next = tracking ? entry.next_track : entry.next_sample;

    if (status == ACQ_STATUS_OK) status = late_status(entry, first);

    // CANCEL ends a job that waits for its start or captures
    if (status == ACQ_STATUS_OK && entry.cancel_tick >= 0 && entry.cancel_tick <= stream_tick(
            tracking, longint'(first) + entry.job.snapshot_samples() - 1
        ))
      status = ACQ_STATUS_CANCELLED;
    if (status == ACQ_STATUS_OK && job_milliseconds(entry.job) > 1)
      status = later_cancel(entry, first);
    if (status == ACQ_STATUS_OK && entry.job.now()) begin
      int unsigned reported = ml_acq_model::record_start(record.bits);
      bit placed = 0;
      for (int unsigned k = next; k <= next + 1; k++) begin
        if ((stream_index(tracking, k) & StartMask) == reported) begin
          first  = k;
          placed = 1;
        end
      end
      check(placed, $sformatf(
            "start %0d of a job with now set is not the next sample %0d",
            reported,
            stream_index(
                tracking, next
            ) & StartMask
            ));
      if (!placed) first = next;
    end

    if (status != ACQ_STATUS_OK) begin
      expected = model.rejected(entry.job, status);
      jobs_rejected++;
    end else if (job_milliseconds(entry.job) > 1) begin
      expected = check_milliseconds(entry, record, first, snapshot);
      jobs_ok++;
    end else begin
      int samples = entry.job.snapshot_samples();
      snapshot = new[samples];
      for (int i = 0; i < samples; i++)
      snapshot[i] = stream_sample(tracking, entry.job.band(), longint'(first) + i);
      expected = model.search(entry.job, snapshot, stream_index(tracking, first) & StartMask);
      search_cycles_last = longint'(record.tick) -
          stream_tick(tracking, longint'(first) + samples - 1);
      job_cycles_last = longint'(record.tick) - stream_tick(tracking, longint'(first));
      millisecond_first = {first};
      if (search_cycles_last > search_cycles_max) search_cycles_max = search_cycles_last;
      snapshot_first_last = first;
      jobs_ok++;
    end
    expected_last = expected;

    checks++;
    if (record.bits !== expected) begin
      fail($sformatf(
           "record of job %0d from the %0s differs",
           entry.job.tag(),
           entry.job.from_loop ? "loop" : "host"
           ));
      $display("  got      %s", describe(record.bits));
      $display("  expected %s", describe(expected));
      $display("  header got 0x%h expected 0x%h", record.bits[63:0], expected[63:0]);
      if (status == ACQ_STATUS_OK)
        dump_case(entry.job, snapshot, stream_index(tracking, first) & StartMask, record.bits);
    end
    check(record.loop_valid == entry.job.from_loop,
          "acq_loop_valid does not follow the job source");
    if (record.loop_valid) begin
      check(record.loop_data == record.bits[ML_ACQ_RESULT_BITS-1:0],
            "acq_loop_data is not record bits 159:0");
      loop_results++;
    end
    records_checked++;

    last_status = record.bits[ACQ_STATUS_LSB+:4];
    last_job = record.bits[ACQ_JOB_LSB+:8];
    last_source = entry.job.from_loop;
    if (last_status == 0) done_count++;
    else reject_count++;
  endfunction

  // Job, snapshot and record of a mismatch for replay against the model
  int dumps = 0;

  function automatic void dump_case(ml_acq_job job, ref byte unsigned snapshot[],
                                    input int unsigned start, input ml_acq_record_t record);
    string path;
    int file;
    if (!$value$plusargs("dump=%s", path) || dumps > 0) return;
    file = $fopen(path, "w");
    if (file == 0) return;
    $fdisplay(file, "%0d %0d %0d", job.from_loop, start, snapshot.size());
    for (int w = 0; w < ML_ACQ_JOB_WORDS; w++) $fdisplay(file, "%h", job.word[w]);
    $fdisplay(file, "%h", record);
    foreach (snapshot[i]) $fdisplay(file, "%h", snapshot[i]);
    $fclose(file);
    $display("  case written to %s", path);
    dumps++;
  endfunction

  // LATE for a job waiting for its start index, and the snapshot position. An aided CM
  // job names its start in tracking samples, and acquisition sample k begins at tracking
  // sample 10 k.
  function automatic bit [3:0] late_status(ml_acq_entry_t entry, output int unsigned first);
    bit tracking = tracking_job(entry.job);
    bit tens = entry.job.mode() == ACQ_MODE_CM;
    int unsigned window = tens ? ACQ_CM_START_SPAN : 1;
    int unsigned count = tracking ? entry.next_track : entry.next_sample;
    int unsigned index = stream_index(tracking, count);
    int unsigned position = (tens ? ACQ_CM_START_SPAN * index : index) & StartMask;
    int unsigned distance = (position - entry.job.start()) & StartMask;
    first = count;
    if (entry.job.now() || distance < window) return ACQ_STATUS_OK;
    if (distance < (1 << 23)) return ACQ_STATUS_LATE;
    if (tens) first = count + ((1 << ACQ_START_BITS) - distance + window - 1) / window;
    else first = count + ((1 << ACQ_START_BITS) - distance);
    return ACQ_STATUS_OK;
  endfunction

  // A CANCEL in a later millisecond of an aided L5 job. The unit searches millisecond
  // n - 1 and then waits for millisecond n. The bench takes the search to last at least
  // MillisecondSearchMin and at most MillisecondSearchMax cycles after the last sample of
  // the capture, so a CANCEL between the two has no outcome it can name and is refused.
  localparam int MillisecondSearchMin = 400_000;
  localparam int MillisecondSearchMax = 700_000;

  function automatic bit [3:0] later_cancel(ml_acq_entry_t entry, int unsigned first);
    int samples = entry.job.snapshot_samples();
    int unsigned first_start = stream_index(1, first) & StartMask;
    int ticks[2] = '{entry.cancel_tick, entry.cancel_tick2};
    foreach (ticks[c]) begin
      if (ticks[c] < 0) continue;
      for (int n = 1; n < job_milliseconds(entry.job); n++) begin
        longint previous_end = stream_tick(1, longint'(first) + ((millisecond_start(
            entry.job, first_start, n - 1) - first_start) & StartMask) + samples - 1);
        longint this_end = stream_tick(1, longint'(first) + ((millisecond_start(
            entry.job, first_start, n) - first_start) & StartMask) + samples - 1);
        if (ticks[c] > previous_end && ticks[c] <= this_end) begin
          if (ticks[c] <= previous_end + MillisecondSearchMin) break;
          check(ticks[c] > previous_end + MillisecondSearchMax, $sformatf(
                "CANCEL %0d cycles after the capture of millisecond %0d, near the end of its search",
                ticks[c] - previous_end, n - 1));
          return ACQ_STATUS_CANCELLED;
        end
      end
    end
    return ACQ_STATUS_OK;
  endfunction

  // A completed aided L5 job of N milliseconds. The starts the unit captured are checked
  // against the specification, and the record is compared with the model run on the
  // stream from the first sample of millisecond 0.
  function automatic ml_acq_record_t check_milliseconds(ml_acq_entry_t entry,
                                                        ml_acq_seen_t record, int unsigned first,
                                                        ref byte unsigned snapshot[]);
    int count = job_milliseconds(entry.job);
    int samples = entry.job.snapshot_samples();
    int unsigned first_start = stream_index(1, first) & StartMask;
    ml_acq_record_t expected;

    millisecond_first.delete();
    check(capture_starts.size() >= count, $sformatf(
          "%0d captures seen for a job of %0d milliseconds", capture_starts.size(), count));
    for (int n = 0; n < count; n++) begin
      int unsigned start = millisecond_start(entry.job, first_start, n);
      millisecond_first.push_back(first + ((start - first_start) & StartMask));
      if (capture_starts.size() >= count)
        check(capture_starts[capture_starts.size()-count+n] == start, $sformatf(
              "millisecond %0d captured from index %0d, expected %0d",
              n, capture_starts[capture_starts.size()-count+n], start));
    end
    check(ml_acq_model::record_status(record.bits) == ACQ_STATUS_OK,
          "job of several milliseconds not completed");
    check(ml_acq_model::record_start(record.bits) == first_start, $sformatf(
          "record start %0d, millisecond 0 began at %0d",
          ml_acq_model::record_start(record.bits), first_start));
    check(record.bits[27:0] == model.header(entry.job, ACQ_STATUS_OK)[27:0],
          "record header differs from the job");
    check(record.bits[39:35] == 0 && record.bits[511:352] == 0, "reserved record bits set");
    search_cycles_last = longint'(record.tick) -
        stream_tick(1, longint'(millisecond_first[count-1]) + samples - 1);
    job_cycles_last = longint'(record.tick) - stream_tick(1, longint'(first));
    if (search_cycles_last > search_cycles_max) search_cycles_max = search_cycles_last;
    snapshot_first_last = first;
    snapshot = new[entry.job.span_samples()];
    foreach (snapshot[i]) snapshot[i] = stream_sample(1, entry.job.band(), longint'(first) + i);
    expected = model.search(entry.job, snapshot, first_start);
    return expected;
  endfunction

  // REGISTER BUS
  task automatic reg_access(bit write, bit [7:0] offset, bit [31:0] data,
                            output bit [31:0] read_data, output bit error);
    @(negedge clk);
    acq_reg_request = 1'b1;
    ureg_write = write;
    ureg_address = REG_ACQ_BASE + 16'(offset);
    ureg_write_data = data;
    @(negedge clk);
    acq_reg_request = 1'b0;
    ureg_write = 1'($urandom);
    ureg_address = 16'($urandom) & 16'hFFFC;
    ureg_write_data = $urandom;
    check(acq_reg_done === 1'b1, $sformatf(
          "no acq_reg_done one cycle after the request to 0x%h", offset));
    read_data = acq_reg_read_data;
    error = acq_reg_error;
    if (write) check(read_data == 0, "read data not 0 for a write");
    @(negedge clk);
  endtask

  task automatic reg_write(bit [7:0] offset, bit [31:0] data, bit expect_error = 0);
    bit [31:0] read_data;
    bit error;
    reg_access(1, offset, data, read_data, error);
    check(error == expect_error, $sformatf("write to 0x%h answered error %b", offset, error));
  endtask

  task automatic reg_read(bit [7:0] offset, output bit [31:0] data, input bit expect_error = 0);
    bit error;
    reg_access(0, offset, 0, data, error);
    check(error == expect_error, $sformatf("read of 0x%h answered error %b", offset, error));
  endtask

  task automatic post_host(ml_acq_job job, bit expect_error = 0);
    for (int w = 0; w < ML_ACQ_JOB_WORDS; w++) reg_write(8'(4 * w), job.word[w] | ~job_mask(w));
    reg_write(ACQ_REG_POST, $urandom, expect_error);
  endtask

  task automatic post_loop(ml_acq_job job);
    @(negedge clk);
    loop_job_valid = 1'b1;
    loop_job_data  = job.to_bits();
    for (int w = 0; w < ML_ACQ_JOB_WORDS; w++) loop_job_data[32*w+:32] |= $urandom & ~job_mask(w);
    while (loop_job_ready !== 1'b1) @(negedge clk);
    @(negedge clk);
    loop_job_valid = 1'b0;
    loop_job_data  = {6{$urandom}};
  endtask

  task automatic post(ml_acq_job job, bit from_loop);
    if (from_loop) post_loop(job);
    else post_host(job);
  endtask

  task automatic wait_records(int count, int limit = RecordWait);
    int begin_tick = now_tick();
    while (records_checked < count && now_tick() - begin_tick < limit) @(negedge clk);
    check(records_checked >= count, $sformatf(
          "only %0d of %0d records after %0d cycles", records_checked, count, limit));
  endtask

  task automatic reset_pulse();
    @(negedge clk);
    rst_n = 1'b0;
    loop_job_valid = 1'b0;
    acq_reg_request = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // STIMULUS
  ml_acq_signal signals[ML_BANDS];

  // Fill band b with one satellite and noise
  task automatic make_band(int band, int profile_index, int prn, real cn0, real doppler, real delay,
                           int unsigned samples);
    signals[band] = new(profile_index, prn, $urandom);
    signals[band].cn0_dbhz = cn0;
    signals[band].doppler = doppler;
    signals[band].code_delay = delay;
    signals[band].carrier_phase = real'($urandom % 1000) / 1000.0;
    signals[band].noise_sigma = 3.0;
    signals[band].fill(samples, acq_data[band]);
  endtask

  task automatic fill_track();
    for (int b = 0; b < ML_BANDS; b++) begin
      track_data[b] = new[TrackArray];
      foreach (track_data[b][i]) track_data[b][i] = 8'($urandom);
    end
  endtask

  // Mark samples at random, I code -8 with any Q code
  task automatic sprinkle_marks(int band, int count);
    for (int i = 0; i < count; i++)
      acq_data[band][$urandom%acq_data[band].size()] = {4'h8, 4'($urandom)};
  endtask

  // Tracking codes with I code -8 are blank or gap samples
  task automatic sprinkle_track_marks(int band, int count);
    for (int i = 0; i < count; i++)
      track_data[band][$urandom%track_data[band].size()] = {4'h8, 4'($urandom)};
  endtask

  function automatic int unsigned index_ahead(int samples);
    return (acq_base + acq_count + samples) & StartMask;
  endfunction

  function automatic int unsigned track_index_ahead(int samples);
    return stream_index(1, longint'(track_count) + samples) & StartMask;
  endfunction

  `include "ml_acq_tests.svh"
  `include "ml_acq_aided_tests.svh"
  `include "ml_acq_robust_tests.svh"
  `include "ml_acq_ms_tests.svh"

  initial begin
    int seed;
    string test_name;
    seed = 1;
    test_name = "trial";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("index_base=%d", acq_base));
    void'($urandom(seed));

    profile_bus = ml_test_profiles::bus();
    model.profile_bus = profile_bus;
    fill_track();
    for (int b = 0; b < ML_BANDS; b++) begin
      acq_data[b] = new[64];
      foreach (acq_data[b][i]) acq_data[b][i] = 8'($urandom);
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test_name)
      "trial": test_trial(seed);
      "jobs": test_jobs();
      "random": test_random();
      "reset": test_reset();
      "reject_arm": test_reject_arm();
      "aided_cm": test_aided_cm(seed);
      "aided_l5": test_aided_l5(seed);
      "aided_rejects": test_aided_rejects();
      "aided_saturation": test_aided_saturation();
      "aided_reset_cm": test_aided_reset(seed, ACQ_MODE_CM);
      "aided_reset_l5": test_aided_reset(seed, ACQ_MODE_L5);
      "aided_low_cm": test_aided_low(seed, ACQ_MODE_CM);
      "aided_low_l5": test_aided_low(seed, ACQ_MODE_L5);
      "reset_ready": test_reset_ready();
      "aided_l5_ms": test_aided_l5_ms(seed);
      "aided_ms_end": test_aided_ms_end(seed);
      "aided_cm_epoch": test_aided_cm_epoch(seed);
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (20) @(negedge clk);
    check(entered.size() == 0, $sformatf("%0d jobs still without a record", entered.size()));
    check(records_checked > 0, "no record was checked");
    $display(
        "acq: %0d records checked (%0d searched, %0d rejected), %0d loop results, %0d dropped by the ring, longest search %0d cycles",
        records_checked, jobs_ok, jobs_rejected, loop_results, records_dropped, search_cycles_max);
    if (errors == 0) $display("TEST PASSED: acq_%s, %0d checks", test_name, checks);
    else $display("TEST FAILED: acq_%s, %0d errors in %0d checks", test_name, errors, checks);
    $finish;
  end
endmodule
