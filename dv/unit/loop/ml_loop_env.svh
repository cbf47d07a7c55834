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
  int trace;
  int unsigned block;

  function new(ml_loop_processor p);
    proc = p;
    block = 0;
    keep_history = 1'b0;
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

  // Applies the NCO commands a routine sent to the channel they name
  function void apply(ml_loop_dump d, ml_loop_outputs out);
    foreach (out.cmds[i]) begin
      bit [CMD_BITS-1:0] w = out.cmds[i];
      if (w[CMD_OP_LSB+:CMD_OP_BITS] == CMD_NCO) begin
        ml_loop_corr_channel c = find(d.band, int'(w[CMD_CHANNEL_LSB+:ML_CHANNEL_BITS]));
        if (c != null && w[CMD_GENERATION_LSB+:ML_GENERATION_BITS] == 4'(c.generation)) begin
          c.nco_update(int'(w[CMD_ARG0_LSB+:32]), w[CMD_ARG1_LSB+:32], w[CMD_DATA_LSB+:16]);
        end
      end
    end
  endfunction

  // Runs blocks until the given time, one routine per dump in emission order
  task run_until(real seconds);
    ml_loop_dump dumps[$];
    while (real'(block) * BlockSeconds < seconds) begin
      foreach (channels[i]) channels[i].run_block(block, dumps);
      while (dumps.size() > 0) begin
        ml_loop_dump d = dumps.pop_front();
        ml_loop_outputs out;
        proc.process(d, out);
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
