// Drives ml_loop as the host, engines, scheduler and receivers would, and checks
// every routine against the instruction-set model
class ml_loop_rtl_processor extends ml_loop_processor;
  virtual ml_loop_if vif;

  // Receiver readiness, held constant while a routine runs
  bit cmd_ready[ML_BANDS];
  bit job_ready;
  bit soft_ready;
  bit record_ready;

  // Seen at the ports
  bit [CMD_BITS-1:0] cmds_seen[ML_BANDS][$];
  longint cmd_cycles[ML_BANDS][$];
  bit [191:0] jobs_seen[$];
  bit [SOFT_BITS-1:0] softs_seen[$];
  longint last_soft_cycle;
  longint soft_gap_min;  // fewest cycles between two soft values of one routine
  bit [ML_RECORD_BITS-1:0] records_seen[$];
  int irq_count[LOOP_IRQ_BITS];
  int stale_events;
  int result_errors_expected;
  longint cycle;

  int present_generation[ML_BANDS][ML_CHANNELS];
  int errors;
  bit check_cycles;
  int max_rtl_cycles;
  int routines_checked;
  int data_address;

  function new(virtual ml_loop_if v);
    super.new();
    vif = v;
    foreach (cmd_ready[b]) cmd_ready[b] = 1'b1;
    job_ready = 1'b1;
    soft_ready = 1'b1;
    record_ready = 1'b1;
    foreach (present_generation[b, c]) present_generation[b][c] = 0;
    errors = 0;
    check_cycles = 1'b1;
    max_rtl_cycles = 0;
    routines_checked = 0;
    data_address = -1;
    stale_events = 0;
    result_errors_expected = 0;
    soft_gap_min = 64'd1 << 40;
    foreach (irq_count[i]) irq_count[i] = 0;
  endfunction

  function void error(string message);
    errors++;
    $display("error: %s", message);
  endfunction

  // IDLE INPUTS
  task init_ports();
    vif.loop_reg_request = 1'b0;
    vif.ureg_write = 1'b0;
    vif.ureg_address = '0;
    vif.ureg_write_data = '0;
    vif.dump_valid = '0;
    vif.dump_beat = '0;
    vif.dump_data = '0;
    vif.chan_event_valid = '0;
    vif.chan_event_channel = '0;
    vif.chan_event_generation = '0;
    vif.loop_cmd_ready = '1;
    vif.loop_result_valid = '0;
    vif.loop_result_data = '0;
    vif.loop_job_ready = 1'b1;
    vif.acq_loop_valid = 1'b0;
    vif.acq_loop_data = '0;
    vif.soft_ready = 1'b1;
    vif.loop_record_ready = 1'b1;
  endtask

  function void drive_ready();
    vif.loop_cmd_ready = {cmd_ready[2], cmd_ready[1], cmd_ready[0]};
    vif.loop_job_ready = job_ready;
    vif.soft_ready = soft_ready;
    vif.loop_record_ready = record_ready;
  endfunction

  // MONITORS AND THE SCHEDULER'S RESULTS
  task start_monitors();
    fork
      monitor();
    join_none
  endtask

  // A word offered to a receiver that is not ready must stay on the port
  // unchanged until it is taken.
  task monitor();
    bit [ML_RECORD_BITS-1:0] record;
    int next_beat = 0;
    int pending_result[ML_BANDS][$];
    bit [CMD_BITS-1:0] pending_word[ML_BANDS][$];
    bit cmd_waiting[ML_BANDS] = '{default: 1'b0};
    bit [CMD_BITS-1:0] cmd_waiting_word[ML_BANDS];
    bit job_waiting = 1'b0, soft_waiting = 1'b0;
    bit [191:0] job_waiting_word;
    bit [SOFT_BITS-1:0] soft_waiting_word;
    cycle = 0;
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        cmd_waiting = '{default: 1'b0};
        job_waiting = 1'b0;
        soft_waiting = 1'b0;
        continue;
      end
      for (int b = 0; b < ML_BANDS; b++) begin
        bit [CMD_BITS-1:0] w = vif.loop_cmd_data[CMD_BITS*b+:CMD_BITS];
        if (cmd_waiting[b] && !(vif.loop_cmd_valid[b] && w == cmd_waiting_word[b]))
          error($sformatf("command on band %0d withdrawn or changed before it was taken", b));
        cmd_waiting[b] = vif.loop_cmd_valid[b] && !vif.loop_cmd_ready[b];
        cmd_waiting_word[b] = w;
        if (vif.loop_cmd_valid[b] && vif.loop_cmd_ready[b]) begin
          cmds_seen[b].push_back(w);
          cmd_cycles[b].push_back(cycle);
          pending_result[b].push_back(3);
          pending_word[b].push_back(w);
        end
      end
      if (job_waiting && !(vif.loop_job_valid && vif.loop_job_data == job_waiting_word))
        error("job withdrawn or changed before it was taken");
      job_waiting = vif.loop_job_valid && !vif.loop_job_ready;
      job_waiting_word = vif.loop_job_data;
      if (vif.loop_job_valid && vif.loop_job_ready) jobs_seen.push_back(vif.loop_job_data);
      if (soft_waiting && !(vif.soft_valid && vif.soft_data == soft_waiting_word))
        error("soft value withdrawn or changed before it was taken");
      soft_waiting = vif.soft_valid && !vif.soft_ready;
      soft_waiting_word = vif.soft_data;
      if (vif.soft_valid && vif.soft_ready) begin
        if (softs_seen.size() > 0 && cycle - last_soft_cycle < soft_gap_min)
          soft_gap_min = cycle - last_soft_cycle;
        last_soft_cycle = cycle;
        softs_seen.push_back(vif.soft_data);
      end
      if (vif.loop_record_valid) begin
        if (int'(vif.loop_record_beat) != next_beat)
          error($sformatf("record beat %0d, expected %0d", vif.loop_record_beat, next_beat));
        if (next_beat == 0 && !vif.loop_record_ready) error("record beat 0 while not ready");
        record[128*int'(vif.loop_record_beat)+:128] = vif.loop_record_data;
        next_beat = (int'(vif.loop_record_beat) + 1) % 4;
        if (vif.loop_record_beat == 2'd3) records_seen.push_back(record);
      end
      for (int i = 0; i < LOOP_IRQ_BITS; i++) if (vif.loop_irq_event[i]) irq_count[i]++;
      if (vif.loop_stale_event) stale_events++;

      // One result per command, three cycles later, in order
      vif.loop_result_valid <= '0;
      for (int b = 0; b < ML_BANDS; b++) begin
        foreach (pending_result[b][i]) pending_result[b][i]--;
        if (pending_result[b].size() > 0 && pending_result[b][0] <= 0) begin
          bit [CMD_BITS-1:0] w = pending_word[b].pop_front();
          bit [RESULT_BITS-1:0] r = '0;
          int ch = int'(w[CMD_CHANNEL_LSB+:ML_CHANNEL_BITS]);
          void'(pending_result[b].pop_front());
          r[RESULT_STATUS_LSB+:CMD_STATUS_BITS] =
              (int'(w[CMD_GENERATION_LSB+:4]) == present_generation[b][ch]) ? CMD_OK : CMD_STALE;
          r[RESULT_OP_LSB+:CMD_OP_BITS] = w[CMD_OP_LSB+:CMD_OP_BITS];
          r[RESULT_CHANNEL_LSB+:ML_CHANNEL_BITS] = w[CMD_CHANNEL_LSB+:ML_CHANNEL_BITS];
          r[RESULT_SOURCE_BIT] = 1'b1;
          vif.loop_result_valid[b] <= 1'b1;
          vif.loop_result_data[RESULT_BITS*b+:RESULT_BITS] <= r;
        end
      end
    end
  endtask

  // REGISTER PORT
  task reg_access(bit write, bit [15:0] address, bit [31:0] data, output bit [31:0] read_data,
                  output bit failed);
    int waited = 0;
    @(negedge vif.clk);
    vif.loop_reg_request = 1'b1;
    vif.ureg_write = write;
    vif.ureg_address = address;
    vif.ureg_write_data = data;
    @(negedge vif.clk);
    vif.loop_reg_request = 1'b0;
    vif.ureg_write = 1'b0;
    vif.ureg_write_data = 'x;
    forever begin
      if (vif.loop_reg_done) break;
      @(negedge vif.clk);
      waited++;
      if (waited > ML_UREG_TIMEOUT) begin
        error($sformatf("no done for register 0x%04x", address));
        break;
      end
    end
    read_data = vif.loop_reg_read_data;
    failed = vif.loop_reg_error;
    if (write && failed) error($sformatf("SLVERR on write of 0x%04x", address));
  endtask

  task reg_write(bit [15:0] address, bit [31:0] data);
    bit [31:0] ignored;
    bit failed;
    reg_access(1'b1, address, data, ignored, failed);
  endtask

  task reg_read(bit [15:0] address, output bit [31:0] data);
    bit failed;
    reg_access(1'b0, address, '0, data, failed);
    if (failed) error($sformatf("SLVERR on read of 0x%04x", address));
  endtask

  task write_ram(int address, bit [31:0] value);
    if (address != data_address) reg_write(REG_LOOP_DATA_ADDR, 32'(address));
    reg_write(REG_LOOP_DATA_DATA, value);
    data_address = (address + 1) % LOOP_DATA_WORDS;
    model.ram[address] = value;
  endtask

  task read_ram(int address, output bit [31:0] value);
    if (address != data_address) reg_write(REG_LOOP_DATA_ADDR, 32'(address));
    reg_read(REG_LOOP_DATA_DATA, value);
    data_address = (address + 1) % LOOP_DATA_WORDS;
  endtask

  // The control store is written and read back while the processor is stopped.
  task load_program(bit [31:0] words[$]);
    bit [31:0] status, value;
    reg_read(REG_LOOP_STATUS, status);
    if (!status[LOOP_STATUS_STOPPED_BIT]) error("processor not stopped before the load");
    reg_write(REG_LOOP_CS_ADDR, '0);
    foreach (words[i]) reg_write(REG_LOOP_CS_DATA, words[i]);
    reg_write(REG_LOOP_CS_ADDR, '0);
    foreach (words[i]) begin
      reg_read(REG_LOOP_CS_DATA, value);
      if (value != words[i]) error($sformatf("control store word %0d reads %08x", i, value));
    end
    reg_write(REG_LOOP_PROG_SIZE, 32'(words.size()));
    model.load_program(words);
  endtask

  task run_processor();
    reg_write(REG_LOOP_CTRL, 32'd1);
  endtask

  // GENERATIONS
  task generation_event(int band, int channel, int generation);
    @(negedge vif.clk);
    vif.chan_event_valid = 3'b001 << band;
    vif.chan_event_channel[5*band+:5] = 5'(channel);
    vif.chan_event_generation[4*band+:4] = 4'(generation);
    @(negedge vif.clk);
    vif.chan_event_valid = '0;
    present_generation[band][channel] = generation;
  endtask

  // ACQUISITION RESULTS
  task send_acq_result(bit [159:0] data);
    @(negedge vif.clk);
    vif.acq_loop_valid = 1'b1;
    vif.acq_loop_data  = data;
    @(negedge vif.clk);
    vif.acq_loop_valid = 1'b0;
    model.acq_result(data);
    repeat (64) @(negedge vif.clk);
  endtask

  task deliver_acq_result(bit [159:0] data);
    send_acq_result(data);
  endtask

  // DUMP PORT
  task send_beats(int band, bit [ML_RECORD_BITS-1:0] record);
    for (int j = 0; j < ML_RECORD_BEATS; j++) begin
      @(negedge vif.clk);
      vif.dump_valid[band] = 1'b1;
      vif.dump_beat[2*band+:2] = 2'(j);
      vif.dump_data[128*band+:128] = record[128*j+:128];
    end
    @(negedge vif.clk);
    vif.dump_valid[band] = 1'b0;
  endtask

  // Waits until the processor has started the given number of routines and is idle
  task wait_idle(int dispatches, int quiet_cycles = 8);
    bit [31:0] status, count, queued;
    int polls = 0;
    repeat (quiet_cycles) @(negedge vif.clk);
    forever begin
      reg_read(REG_LOOP_DISPATCHES, count);
      reg_read(REG_LOOP_STATUS, status);
      reg_read(REG_LOOP_QUEUE, queued);
      if (int'(count) >= dispatches && !status[LOOP_STATUS_BUSY_BIT] && queued == 0) break;
      if (status[LOOP_STATUS_HALTED_BIT]) break;
      polls++;
      if (polls > 4000) begin
        error($sformatf("processor not idle, %0d of %0d dispatches", count, dispatches));
        break;
      end
      repeat (24) @(negedge vif.clk);
    end
  endtask

  // COMPARISON
  function void compare(ml_loop_outputs expected, int band, string where);
    for (int b = 0; b < ML_BANDS; b++) begin
      if (b == band) continue;
      if (cmds_seen[b].size() != expected.other_cmds[b].size())
        error($sformatf("%s: %0d commands on band %0d, expected %0d", where, cmds_seen[b].size(), b,
                        expected.other_cmds[b].size()));
      else
        foreach (expected.other_cmds[b][i])
        if (cmds_seen[b][i] != expected.other_cmds[b][i])
          error($sformatf("%s: command %0d on band %0d is %h, expected %h", where, i, b,
                          cmds_seen[b][i], expected.other_cmds[b][i]));
    end
    if (cmds_seen[band].size() != expected.cmds.size())
      error($sformatf(
            "%s: %0d commands, expected %0d", where, cmds_seen[band].size(), expected.cmds.size()));
    else
      foreach (expected.cmds[i])
      if (cmds_seen[band][i] != expected.cmds[i])
        error($sformatf(
              "%s: command %0d is %h, expected %h", where, i, cmds_seen[band][i], expected.cmds[i]
              ));
    if (softs_seen.size() != expected.softs.size())
      error($sformatf(
            "%s: %0d soft values, expected %0d", where, softs_seen.size(), expected.softs.size()));
    else
      foreach (expected.softs[i])
      if (softs_seen[i] != expected.softs[i])
        error($sformatf("%s: soft %h, expected %h", where, softs_seen[i], expected.softs[i]));
    if (jobs_seen.size() != expected.jobs.size())
      error($sformatf("%s: %0d jobs, expected %0d", where, jobs_seen.size(), expected.jobs.size()));
    else
      foreach (expected.jobs[i])
      if (jobs_seen[i] != expected.jobs[i])
        error($sformatf("%s: job %h, expected %h", where, jobs_seen[i], expected.jobs[i]));
    if (records_seen.size() != expected.records.size())
      error($sformatf(
            "%s: %0d records, expected %0d", where, records_seen.size(), expected.records.size()));
    else
      foreach (expected.records[i])
      if (records_seen[i] != expected.records[i])
        error($sformatf("%s: record %h, expected %h", where, records_seen[i], expected.records[i]));
  endfunction

  function void clear_seen();
    foreach (cmds_seen[b]) begin
      cmds_seen[b].delete();
      cmd_cycles[b].delete();
    end
    softs_seen.delete();
    jobs_seen.delete();
    records_seen.delete();
  endfunction

  // Builds the outputs from what the RTL sent, for the closed loop
  function ml_loop_outputs seen(int band);
    ml_loop_outputs out = new();
    foreach (cmds_seen[band][i]) out.cmds.push_back(cmds_seen[band][i]);
    foreach (softs_seen[i]) out.softs.push_back(softs_seen[i]);
    foreach (jobs_seen[i]) out.jobs.push_back(jobs_seen[i]);
    foreach (records_seen[i]) out.records.push_back(records_seen[i]);
    return out;
  endfunction

  // ONE DUMP, SERIALLY
  task process(ml_loop_dump dump, output ml_loop_outputs out);
    ml_loop_outputs expected;
    bit [31:0] value;
    int band = dump.band;
    string where = $sformatf("band %0d channel %0d block %0d", band, dump.channel, dump.block);

    ready.cmd = cmd_ready;
    ready.job = job_ready;
    ready.symbol = soft_ready;
    ready.rec = record_ready;
    drive_ready();
    clear_seen();
    if (dump.generation == present_generation[band][dump.channel])
      expected = model.run(dump.record, ready);
    else begin
      expected = new();
      model.release_slots(band, ready, expected);
      model.stale++;
    end
    send_beats(band, dump.record);
    wait_idle(model.dispatches, expected.cycles + 24);
    repeat (6) @(negedge vif.clk);
    compare(expected, band, where);
    if (!expected.aborted && !expected.halted && dump.generation == present_generation[band][dump.channel]) begin
      reg_read(REG_LOOP_LAST_CYCLES, value);
      if (int'(value) > max_rtl_cycles) max_rtl_cycles = int'(value);
      if (int'(value) > LOOP_LIMIT_RESET)
        error($sformatf("%s: routine took %0d cycles", where, value));
      if (check_cycles && int'(value) != expected.cycles)
        error($sformatf("%s: routine took %0d cycles, the model %0d", where, value, expected.cycles
              ));
      routines_checked++;
    end
    out = seen(band);
    out.cycles = expected.cycles;
  endtask

  // Counters of the register page against the model
  task check_counters();
    bit [31:0] value;
    reg_read(REG_LOOP_DISPATCHES, value);
    if (int'(value) != model.dispatches)
      error($sformatf("LOOP_DISPATCHES %0d, model %0d", value, model.dispatches));
    reg_read(REG_LOOP_REFUSALS, value);
    if (int'(value) != model.refusals)
      error($sformatf("LOOP_REFUSALS %0d, model %0d", value, model.refusals));
    reg_read(REG_LOOP_STALE, value);
    if (int'(value) != model.stale)
      error($sformatf("LOOP_STALE %0d, model %0d", value, model.stale));
    if (stale_events != model.stale)
      error($sformatf("%0d stale events, model %0d", stale_events, model.stale));
    reg_read(REG_LOOP_ABORTS, value);
    if (int'(value) != model.aborts)
      error($sformatf("LOOP_ABORTS %0d, model %0d", value, model.aborts));
    reg_read(REG_LOOP_RESULT_ERRORS, value);
    if (int'(value) != result_errors_expected)
      error($sformatf("LOOP_RESULT_ERRORS %0d, expected %0d", value, result_errors_expected));
  endtask

  // Every channel word and global the model holds, read back through the port
  task check_ram(int first, int count);
    bit [31:0] value;
    int mismatches = 0;
    for (int a = first; a < first + count; a++) begin
      read_ram(a, value);
      if (value != model.ram[a]) begin
        mismatches++;
        if (mismatches <= 8)
          error($sformatf("data RAM %03x reads %08x, model %08x", a, value, model.ram[a]));
      end
    end
    if (mismatches > 8) error($sformatf("%0d data RAM words differ", mismatches));
  endtask
endclass
