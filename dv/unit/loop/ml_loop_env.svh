// What runs the loop program for the scenario
virtual class ml_loop_processor;
  ml_loop_model model;
  ml_loop_ready ready;

  function new();
    model = new();
    ready = new();
  endfunction

  pure virtual task write_ram(int address, bit [31:0] value);
  pure virtual task load_program(bit [31:0] words[$]);
  pure virtual task process(ml_loop_dump dump, output ml_loop_outputs out);

  virtual task deliver_acq_result(bit [159:0] data);
    model.acq_result(data);
  endtask
endclass

// Acquisition result waiting for its block
class ml_loop_acq_result;
  int unsigned due_block;
  bit [159:0] data;
  real lag_error;  // lags, reported minus true
  int bin_error;  // bins, reported minus nearest
endclass

// Tracking statistics of one channel
class ml_loop_stats;
  real settle_s;
  real slip_unit;  // cycles between lock points, 1 for a PLL, 0.5 for Costas
  int  dumps;
  int  slips;
  real sum_square;
  real code_sum_square;
  real lock_point;
  bit  locked;
  real max_error;
  real phase_offset;  // cycles from the carrier to the tracked arm

  function new(real settle = 1.0, real unit = 1.0);
    phase_offset = 0.0;
    settle_s = settle;
    slip_unit = unit;
    dumps = 0;
    slips = 0;
    sum_square = 0.0;
    code_sum_square = 0.0;
    locked = 1'b0;
    max_error = 0.0;
  endfunction

  function void add(ml_loop_dump d, real t);
    real e;
    real phase = d.phase_error + phase_offset;
    if (t < settle_s) return;
    if (!locked) begin
      lock_point = slip_unit * $floor(phase / slip_unit + 0.5);
      locked = 1'b1;
    end
    e = phase - lock_point;
    if (e > slip_unit / 2.0 || e < -slip_unit / 2.0) begin
      slips++;
      lock_point = slip_unit * $floor(phase / slip_unit + 0.5);
      e = phase - lock_point;
    end
    if ((e < 0 ? -e : e) > max_error) max_error = (e < 0 ? -e : e);
    sum_square += e * e;
    code_sum_square += d.code_error * d.code_error;
    dumps++;
  endfunction

  function real rms_degrees();
    return (dumps == 0) ? 0.0 : 360.0 * $sqrt(sum_square / dumps);
  endfunction

  function real code_rms();
    return (dumps == 0) ? 0.0 : $sqrt(code_sum_square / dumps);
  endfunction
endclass

// Closed loop of correlation-domain channels and the program
class ml_loop_scenario;
  localparam real BlockSeconds = 512.0 / 20.46e6;
  ml_loop_processor proc;
  ml_loop_corr_channel channels[$];
  ml_loop_stats stats[$];
  ml_loop_outputs history[$];  // kept only when keep_history is set
  ml_loop_dump dump_history[$];
  bit keep_history;

  // Routine changes and status records of every channel, by dump block
  typedef struct {
    int band;
    int channel;
    int routine;
    int unsigned block;
  } routine_event_t;
  routine_event_t routine_changes[$];
  routine_event_t status_records[$];
  routine_event_t move_records[$];  // code move field of each status record in routine
  int trace;
  int unsigned block;
  int longest[16];  // cycles of the longest routine of each routine number

  // Aided jobs answered from the truth
  ml_loop_acq_result acq_results[$];
  ml_loop_acq_result acq_delivered[$];
  real acq_lag_spread;  // uniform error added to the lag, in lags
  real acq_peak_ratio;  // peak power over the noise mean
  int acq_jobs;
  int acq_lost;  // results still to be lost, as if another channel overwrote its slot

  function new(ml_loop_processor p);
    proc = p;
    block = 0;
    keep_history = 1'b0;
    acq_lag_spread = 0.3;
    acq_peak_ratio = 200.0;
    acq_jobs = 0;
    acq_lost = 0;
    foreach (longest[i]) longest[i] = 0;
    if (!$value$plusargs("trace=%d", trace)) trace = 0;
  endfunction

  task setup_globals();
    bit [31:0] w  [16];
    bit [31:0] job[ 6];
    ml_loop_firmware::param_words(ml_loop_firmware::cl_settings(), w);
    foreach (w[i])
      proc.write_ram(ml_loop_firmware::ParamBase + 16 * ml_loop_firmware::SetCl + i, w[i]);
    ml_loop_firmware::param_words(ml_loop_firmware::ca_settings(), w);
    foreach (w[i])
      proc.write_ram(ml_loop_firmware::ParamBase + 16 * ml_loop_firmware::SetCa + i, w[i]);
    ml_loop_firmware::param_words(ml_loop_firmware::pull_in_settings(), w);
    foreach (w[i])
      proc.write_ram(ml_loop_firmware::ParamBase + 16 * ml_loop_firmware::SetPilotPullIn + i, w[i]);
    // Every channel starts idle, because the cross-correlation scan reads the
    // mode words of all channels of a band.
    for (int b = 0; b < ML_BANDS; b++)
      for (int c = 0; c < ML_CHANNELS; c++)
        proc.write_ram(ml_loop_firmware::address(b, c, ml_loop_firmware::WordMode),
                       ml_loop_firmware::RoutineIdle);
    for (int b = 0; b < ML_BANDS; b++) begin
      ml_loop_firmware::job_words(b, job);
      foreach (job[i]) proc.write_ram(ml_loop_firmware::JobBase + 8 * b + i, job[i]);
    end
  endtask

  // Aided job settings and the CL layout, used by the handover routines
  task setup_handover();
    bit [31:0] w[16];
    bit [31:0] lanes[4];
    for (int b = ML_BAND_L2; b <= ML_BAND_L5; b++) begin
      ml_loop_firmware::aided_words(b, w);
      foreach (w[i]) proc.write_ram(ml_loop_firmware::AidedBase + 16 * b + i, w[i]);
    end
    ml_loop_firmware::cl_layout_words(lanes);
    foreach (lanes[i]) proc.write_ram(ml_loop_firmware::ClLayout + i, lanes[i]);
  endtask

  // L1C settings: parameter set 3 and the side-peak count
  task setup_l1c();
    bit [31:0] w[16];
    ml_loop_firmware::param_words(ml_loop_firmware::l1c_settings(), w);
    foreach (w[i])
      proc.write_ram(ml_loop_firmware::ParamBase + 16 * ml_loop_firmware::SetL1c + i, w[i]);
    proc.write_ram(ml_loop_firmware::L1cBase, ml_loop_firmware::SideDumps);
  endtask

  // Adds a channel, writes its words and starts its model at the present block
  task add_channel(ml_loop_corr_channel c, int routine, int param_set, int flags, real carrier_hz,
                   real dll_bandwidth, real code_error, real phase_error, ml_loop_stats s);
    bit [31:0] w[16];
    ml_loop_firmware::channel_words(c, routine, param_set, flags, carrier_hz, dll_bandwidth, w);
    foreach (w[i]) proc.write_ram(ml_loop_firmware::address(c.band, c.channel, i), w[i]);
    c.activate(block, code_error, phase_error, ml_loop_corr_channel::hz_to_rate(carrier_hz),
               c.nominal_code_rate());
    channels.push_back(c);
    stats.push_back(s);
  endtask

  function ml_loop_corr_channel find(int band, int channel);
    foreach (channels[i])
    if (channels[i].band == band && channels[i].channel == channel) return channels[i];
    return null;
  endfunction

  // Applies the commands a routine sent to the channel they name: NCO updates,
  // CL phase requests and correlator lane writes
  function void apply(ml_loop_dump d, ml_loop_outputs out);
    foreach (out.cmds[i]) begin
      bit [CMD_BITS-1:0] w = out.cmds[i];
      ml_loop_corr_channel c = find(d.band, int'(w[CMD_CHANNEL_LSB+:ML_CHANNEL_BITS]));
      bit [3:0] op = w[CMD_OP_LSB+:CMD_OP_BITS];
      int lane = int'(w[CMD_LANE_LSB+:CMD_LANE_BITS]);
      if (c == null || w[CMD_GENERATION_LSB+:ML_GENERATION_BITS] != 4'(c.generation)) continue;
      if (op == CMD_NCO)
        c.nco_update(int'(w[CMD_ARG0_LSB+:32]), w[CMD_ARG1_LSB+:32], w[CMD_DATA_LSB+:16],
                     int'(w[CMD_DATA_LSB+16+:2]));
      else if (op == CMD_CL_PHASE)
        c.cl_request(int'(w[CMD_DATA_LSB+:7]), w[CMD_DATA_LSB+16+:16]);
      else if (op == CMD_WRITE && lane >= 4 && lane <= 7) c.write_lane(lane, w[CMD_DATA_LSB+:32]);
    end
    foreach (out.jobs[i]) answer_job(out.jobs[i]);
  endfunction

  // AIDED SEARCH FROM THE TRUTH
  // The record carries the lag at which the replica's first chip arrives, off by
  // up to acq_lag_spread lags, and the bin nearest the true Doppler. The record
  // is due when the snapshot and the search would have ended.
  function void answer_job(bit [191:0] job);
    bit [31:0] w[6];
    ml_loop_corr_channel c;
    ml_loop_acq_result result = new();
    bit [159:0] r = '0;
    int band, mode, tag, channel, generation, bin_count, status, lag, bin, ratio;
    bit now;
    int unsigned q;
    int first, spacing;
    longint earliest, snapshot_sample, snapshot_index, period, arrival;
    real fs, x0, x1, chips, lag_exact, rate, noise, power;
    real t, p, f, a;
    for (int k = 0; k < 6; k++) w[k] = job[32*k+:32];
    band = int'(w[0][1:0]);
    mode = int'(w[0][3:2]);
    now = w[0][7];
    tag = int'(w[0][15:8]);
    channel = int'(w[0][20:16]);
    generation = int'(w[0][24:21]);
    q = int'(w[3][26:13]);
    first = int'($signed(w[4][19:0]));
    spacing = int'($signed(w[4][31:20]));
    bin_count = int'(w[5][30:24]);
    c = find(band, channel);
    acq_jobs++;
    if (c == null || mode == 0) return;
    ratio = (mode == 1) ? 10 : 1;
    fs = 20.46e6 / ratio;
    period = (mode == 1) ? 20460 : 10230;
    status = 0;

    // The routine ran in the pass over the next block, and the job starts a block later.
    earliest = longint'(block + 2) * ML_BLOCK_SAMPLES;
    if (now) begin
      snapshot_index = (earliest + ratio - 1) / ratio;
    end else begin
      longint distance = (longint'(w[5][23:0]) - earliest) % (64'd1 << 24);
      if (distance < 0) distance += 64'd1 << 24;
      if (distance >= (64'd1 << 23)) status = 7;
      snapshot_index = earliest + distance;
    end
    if (mode == 1 && !now) snapshot_index = (snapshot_index + ratio - 1) / ratio;
    snapshot_sample = snapshot_index * ratio;

    // True chip position at the snapshot start, then the arrival of chip q
    t = real'(snapshot_sample) / 20.46e6;
    c.motion.at(t, p, f, a);
    x0 = c.true_code(t, p);
    c.motion.at(t + 1.0e-3, p, f, a);
    x1 = c.true_code(t + 1.0e-3, p);
    rate = (x1 - x0) / 20460.0;
    chips = real'(q) - x0;
    chips = chips - real'(period) * $floor(chips / real'(period));
    lag_exact = chips / rate / ratio;
    lag = int'($floor(lag_exact + acq_lag_spread * (2.0 * real'($urandom) / 4294967296.0 - 1.0) + 0.5));

    // Doppler at the middle of the coherent sum, in units of the first bin field
    c.motion.at(t + 0.5e-3 * ((mode == 1) ? 20.0 : 1.0), p, f, a);
    bin = int'($floor((f / fs * 16777216.0 - real'(first)) / (16.0 * spacing) + 0.5));
    noise = 2000.0 + real'($urandom_range(500));
    power = noise * acq_peak_ratio;
    if (lag < 0 || lag > 2047 || bin < 0 || bin >= bin_count) begin
      lag = $urandom_range(2047);
      bin = $urandom_range(bin_count - 1);
      power = 3.0 * noise;
    end
    result.lag_error = real'(lag) - lag_exact;
    result.bin_error = bin - int'($floor((f / fs * 16777216.0 - real'(first)) / (16.0 * spacing) + 0.5));

    r[3:0] = REC_ACQUISITION;
    r[5:4] = 2'(band);
    r[10:6] = 5'(channel);
    r[14:11] = 4'(generation);
    r[15] = 1'b1;
    r[23:16] = 8'(tag);
    r[27:24] = 4'(status);
    r[33:28] = 6'd5;
    if (status == 0) begin
      r[63:40] = snapshot_index[23:0];
      r[95:64] = 32'(longint'(noise));
      r[111:96] = 16'(lag);
      r[127:112] = 16'(bin);
      r[159:128] = 32'(longint'(power));
    end
    result.data = r;
    arrival = snapshot_sample + ((mode == 1) ? 429700 + 61380 :
        61380 * (int'(w[0][29:25]) - 1) + 22510 + 40920);
    // A job whose start has passed ends as soon as it waits for it.
    if (status != 0) arrival = earliest;
    result.due_block = int'(arrival / ML_BLOCK_SAMPLES) + 1;
    acq_results.push_back(result);
  endfunction

  task deliver_results();
    while (acq_results.size() > 0 && acq_results[0].due_block <= block) begin
      ml_loop_acq_result result = acq_results.pop_front();
      if (acq_lost > 0) begin
        acq_lost--;
        continue;
      end
      proc.deliver_acq_result(result.data);
      acq_delivered.push_back(result);
    end
  endtask

  // Runs blocks until the given time, one routine per dump in emission order
  task run_until(real seconds);
    ml_loop_dump dumps[$];
    while (real'(block) * BlockSeconds < seconds) begin
      deliver_results();
      foreach (channels[i]) channels[i].run_block(block, dumps);
      while (dumps.size() > 0) begin
        ml_loop_dump d = dumps.pop_front();
        ml_loop_outputs out;
        int mode_address = ml_loop_firmware::address(d.band, d.channel, 0);
        int routine_before = int'(proc.model.ram[mode_address] & 15);
        proc.process(d, out);
        if (out.cycles > longest[routine_before]) longest[routine_before] = out.cycles;
        if (int'(proc.model.ram[mode_address] & 15) != routine_before)
          routine_changes.push_back('{d.band, d.channel, int'(proc.model.ram[mode_address] & 15),
                                      d.block});
        foreach (out.records[i]) begin
          status_records.push_back('{d.band, d.channel, int'(out.records[i][LREC_STATUS_LSB+:4]),
                                     d.block});
          move_records.push_back('{d.band, d.channel, int'(out.records[i][LREC_STATUS_LSB+4+:2]),
                                   d.block});
        end
        if (trace > 0) begin
          trace--;
          $display(
              "trace ch %0d block %0d phase %.4f freq %.2f code %.4f cmds %0d rate %0d code %0d",
              d.channel, d.block, d.phase_error, d.freq_error, d.code_error, out.cmds.size(),
              (out.cmds.size() > 0) ? int'(out.cmds[0][31:0]) : 0,
              (out.cmds.size() > 0) ? int'(out.cmds[0][63:32]) : 0);
        end
        apply(d, out);
        foreach (channels[i])
        if (channels[i].band == d.band && channels[i].channel == d.channel)
          stats[i].add(d, real'(d.block) * BlockSeconds);
        if (keep_history) begin
          history.push_back(out);
          dump_history.push_back(d);
        end
      end
      block++;
    end
  endtask
endclass
