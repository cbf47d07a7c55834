// Unit test of blanking, notch, histograms, CIC stream and unit page of three ml_fe.
module ml_fe_unit_tb;

  import ml_model_pkg::ml_fe_band_model;

  `include "ml_sizes.vh"
  `include "ml_fe.vh"
  /* verilator lint_off WIDTHEXPAND */
  `include "ml_regs.vh"
  /* verilator lint_on WIDTHEXPAND */

  localparam int CorePeriod = 1880;
  localparam int BlockInputs = 1024;
  localparam int Bands = ML_BANDS;
  localparam int HistDataLatencyMax = 15;
  localparam real TwoPi = 2.0 * 3.141592653589793;
  localparam logic [7:0] GapCode = 8'h81;
  localparam logic [7:0] BlankCode = 8'h80;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [3:0] fe_slot_phase = '0;
  logic fe_input_valid = 1'b0;
  logic fe_input_gap = 1'b1;
  logic [31:0] fe_input_index = '0;
  logic [7:0] fe_input_sample[Bands];
  logic [7:0] cfg_gain[Bands];
  logic [Bands-1:0] fe_reg_request = '0;
  logic ureg_write = 1'b0;
  logic [15:0] ureg_address = '0;
  logic [31:0] ureg_write_data = '0;
  logic cfg_apply = 1'b0;
  logic [Bands-1:0] fe_reg_done;
  logic [Bands-1:0] fe_reg_error;
  logic [31:0] fe_reg_read_data[Bands];
  logic [Bands-1:0] track_valid;
  logic [7:0] track_sample[Bands];
  logic [31:0] track_index[Bands];
  logic [Bands-1:0] acq_valid;
  logic [7:0] acq_sample[Bands];
  logic [31:0] acq_index[Bands];
  logic [Bands-1:0] fe_irq_event;

  always #(CorePeriod / 2) clk = ~clk;

  for (genvar band = 0; band < Bands; band++) begin : g_band
    ml_fe u_fe (
        .clk             (clk),
        .rst_n           (rst_n),
        .fe_slot_phase   (fe_slot_phase),
        .fe_input_valid  (fe_input_valid),
        .fe_input_gap    (fe_input_gap),
        .fe_input_index  (fe_input_index),
        .fe_input_sample (fe_input_sample[band]),
        .cfg_dc_enable   (1'b1),
        .cfg_dc_shift    (4'(FE_DC_SHIFT_RESET)),
        .cfg_gain        (cfg_gain[band]),
        .track_valid     (track_valid[band]),
        .track_sample    (track_sample[band]),
        .track_index     (track_index[band]),
        .fe_reg_request  (fe_reg_request[band]),
        .ureg_write      (ureg_write),
        .ureg_address    (ureg_address),
        .ureg_write_data (ureg_write_data),
        .fe_reg_done     (fe_reg_done[band]),
        .fe_reg_error    (fe_reg_error[band]),
        .fe_reg_read_data(fe_reg_read_data[band]),
        .cfg_apply       (cfg_apply),
        .acq_valid       (acq_valid[band]),
        .acq_sample      (acq_sample[band]),
        .acq_index       (acq_index[band]),
        .fe_irq_event    (fe_irq_event[band])
    );
  end

  // ERRORS AND COVERAGE
  string test_name;
  int errors = 0;
  int checks = 0;
  int tracked[Bands];
  int blank_codes = 0;
  int gap_codes = 0;
  int acq_samples = 0;
  int acq_limited = 0;
  int acq_marked = 0;
  int hist_events = 0;
  int hist_bins_read = 0;
  int notch_reads = 0;
  int register_errors_seen = 0;
  int commits = 0;
  int apply_writes = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR at %0t: %s", $time, what);
  endfunction

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  // STIMULUS
  // Each band is noise plus up to two tones plus pulses. Tone frequencies are
  // in cycles per input sample and amplitudes in input levels.
  real noise_sigma[Bands];
  real tone_frequency[Bands][2];
  real tone_amplitude[Bands][2];
  real tone_phase[Bands][2];
  real tone_sweep[Bands];  // frequency change per input sample
  int pulse_per_mille = 0;
  int pulse_left[Bands];
  int pulse_level[Bands];
  int gap_per_mille = 0;

  function automatic real gaussian();
    real sum = 0.0;
    for (int k = 0; k < 4; k++) sum += real'($urandom_range(65535)) / 65536.0 - 0.5;
    return sum * 1.7320508;
  endfunction

  function automatic logic [3:0] quantize(real value);
    int code = int'($floor(value));
    if (code > 7) code = 7;
    if (code < -8) code = -8;
    return 4'(code);
  endfunction

  function automatic logic [7:0] next_sample(int band);
    real value[2];
    for (int part = 0; part < 2; part++) value[part] = noise_sigma[band] * gaussian();
    for (int tone = 0; tone < 2; tone++) begin
      value[0] += tone_amplitude[band][tone] * $cos(TwoPi * tone_phase[band][tone]);
      value[1] += tone_amplitude[band][tone] * $sin(TwoPi * tone_phase[band][tone]);
      tone_phase[band][tone] += tone_frequency[band][tone];
      tone_phase[band][tone] -= $floor(tone_phase[band][tone]);
    end
    tone_frequency[band][0] += tone_sweep[band];
    if (pulse_left[band] == 0 && $urandom_range(999) < pulse_per_mille) begin
      pulse_left[band]  = 2 + $urandom_range(40);
      pulse_level[band] = 0;
    end
    if (pulse_left[band] > 0) begin
      // Rising edge over a few samples, so the leading edge is below threshold
      if (pulse_level[band] < 8) pulse_level[band] += 2;
      value[0] += real'(pulse_level[band]) * ($urandom_range(1) != 0 ? 1.0 : -1.0);
      value[1] += real'(pulse_level[band]) * ($urandom_range(1) != 0 ? 1.0 : -1.0);
      pulse_left[band]--;
    end
    return {quantize(value[0]), quantize(value[1])};
  endfunction

  // MODEL AND EXPECTED OUTPUTS
  ml_fe_band_model model[Bands];
  bit [31:0] shadow[Bands][4];  // BLANK_CTRL, NOTCH0_CTRL, NOTCH1_CTRL, HIST_CTRL
  int hist_index_copy[Bands];

  typedef struct {
    longint cycle;
    logic [7:0] sample;
    longint unsigned index;
  } expect_t;

  expect_t expect_track[Bands][$];
  expect_t expect_acq[Bands][$];
  longint expect_event[Bands][$];
  longint core_cycle = -1;
  longint unsigned slot = 0;

  function automatic void reset_models();
    for (int band = 0; band < Bands; band++) begin
      model[band] = new();
      model[band].gain = cfg_gain[band];
      foreach (shadow[band][k]) shadow[band][k] = '0;
      hist_index_copy[band] = 0;
      expect_track[band].delete();
      expect_acq[band].delete();
      expect_event[band].delete();
      pulse_left[band] = 0;
    end
  endfunction

  // REGISTER BUS
  typedef struct {
    int band;
    bit write;
    bit [5:0] offset;
    bit [31:0] data;
    bit at_apply;  // issue in the cfg_apply cycle
  } reg_op_t;

  reg_op_t reg_queue[$];
  bit reg_busy = 1'b0;
  reg_op_t reg_current;
  longint reg_issue_cycle;
  bit [31:0] reg_expect_data;
  bit reg_expect_error;
  bit reg_result_ready = 1'b0;
  bit [31:0] reg_result;
  bit commit_request = 1'b0;

  function automatic bit defined_offset(bit [5:0] offset);
    return offset <= FE_HIST_DATA_OFFSET;
  endfunction

  function automatic bit [31:0] register_mask(bit [5:0] offset);
    case (offset)
      FE_BLANK_CTRL_OFFSET: return 32'h03FF_01F1;
      FE_NOTCH0_CTRL_OFFSET, FE_NOTCH1_CTRL_OFFSET: return 32'h03FF_00F1;
      FE_HIST_CTRL_OFFSET: return 32'h0000_0F01;
      default: return 32'h0;
    endcase
  endfunction

  // Value a read returns now, from the model and the shadow copy
  function automatic bit [31:0] register_value(int band, bit [5:0] offset);
    case (offset)
      FE_BLANK_CTRL_OFFSET, FE_NOTCH0_CTRL_OFFSET, FE_NOTCH1_CTRL_OFFSET, FE_HIST_CTRL_OFFSET:
      return shadow[band][offset[3:2]] & register_mask(offset);
      FE_NOTCH0_FREQ_OFFSET: return 32'(model[band].notch[0].theta);
      FE_NOTCH0_DEPTH_OFFSET: return 32'(model[band].notch[0].depth);
      FE_NOTCH1_FREQ_OFFSET: return 32'(model[band].notch[1].theta);
      FE_NOTCH1_DEPTH_OFFSET: return 32'(model[band].notch[1].depth);
      FE_HIST_STATUS_OFFSET: return 32'(model[band].hist_windows);
      FE_HIST_INDEX_OFFSET: return 32'(hist_index_copy[band]);
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit [31:0] hist_bin(int band, int index);
    return 32'(model[band].hist_snapshot[index>>4][index&15]);
  endfunction

  // Reads of the notch status wait for phases where both sections have
  // finished the slot's input
  function automatic bit issue_allowed(reg_op_t op, bit apply_now);
    if (op.at_apply) return apply_now;
    if (!op.write && op.offset >= FE_NOTCH0_FREQ_OFFSET && op.offset <= FE_NOTCH1_DEPTH_OFFSET)
      return fe_slot_phase >= 9 && fe_slot_phase <= 11;
    if (!op.write && op.offset == FE_HIST_STATUS_OFFSET)
      return fe_slot_phase > 4'(FE_HIST_PHASE_SWAP) && fe_slot_phase <= 11;
    return 1'b1;
  endfunction

  task automatic reg_access(int band, bit write, bit [5:0] offset, bit [31:0] data,
                            output bit [31:0] read_data, input bit at_apply = 1'b0);
    reg_queue.push_back('{band, write, offset, data, at_apply});
    reg_result_ready = 1'b0;
    wait (reg_result_ready);
    read_data = reg_result;
    reg_result_ready = 1'b0;
  endtask

  task automatic reg_write(int band, bit [5:0] offset, bit [31:0] data, bit at_apply = 1'b0);
    bit [31:0] unused;
    reg_access(band, 1'b1, offset, data, unused, at_apply);
  endtask

  task automatic reg_read(int band, bit [5:0] offset, output bit [31:0] data);
    reg_access(band, 1'b0, offset, 32'h0, data);
  endtask

  task automatic commit();
    commit_request = 1'b1;
    wait (!commit_request);
  endtask

  // CYCLE LOOP
  // Inputs change at the falling edge. The models take input n in the cycle
  // of its fe_input_valid, so every expected output gets its exact cycle.
  always @(negedge clk) begin
    bit apply_now;
    int answered_band;
    if (!rst_n) begin
      core_cycle = -1;
      slot = 0;
      fe_input_valid = 1'b0;
      fe_reg_request = '0;
      cfg_apply = 1'b0;
    end else begin
      core_cycle++;

      // Outputs of the edge that just passed
      for (int band = 0; band < Bands; band++) begin
        if (track_valid[band]) begin
          if (expect_track[band].size() == 0) begin
            fail($sformatf("band %0d: unexpected tracking sample", band));
          end else begin
            automatic expect_t want = expect_track[band].pop_front();
            check(want.cycle == core_cycle, $sformatf(
                  "band %0d tracking sample %0d at cycle %0d, expected %0d",
                  band,
                  want.index,
                  core_cycle,
                  want.cycle
                  ));
            check(track_index[band] == 32'(want.index), $sformatf(
                  "band %0d track_index %0d, expected %0d", band, track_index[band], want.index));
            check(track_sample[band] == want.sample, $sformatf(
                  "band %0d tracking sample %0d is %h, expected %h",
                  band,
                  want.index,
                  track_sample[band],
                  want.sample
                  ));
            tracked[band]++;
            if (want.sample == BlankCode) blank_codes++;
            if (want.sample == GapCode) gap_codes++;
          end
        end
        if (acq_valid[band]) begin
          if (expect_acq[band].size() == 0) begin
            fail($sformatf("band %0d: unexpected acquisition sample", band));
          end else begin
            automatic expect_t want = expect_acq[band].pop_front();
            check(want.cycle == core_cycle, $sformatf(
                  "band %0d acquisition sample %0d at cycle %0d, expected %0d",
                  band,
                  want.index,
                  core_cycle,
                  want.cycle
                  ));
            check(acq_index[band] == 32'(want.index), $sformatf(
                  "band %0d acq_index %0d, expected %0d", band, acq_index[band], want.index));
            check(acq_sample[band] == want.sample, $sformatf(
                  "band %0d acquisition sample %0d is %h, expected %h",
                  band,
                  want.index,
                  acq_sample[band],
                  want.sample
                  ));
            acq_samples++;
            if (want.sample[7:4] == 4'h8) acq_marked++;
            else if (want.sample[7:4] == 4'h7 || want.sample[7:4] == 4'h9) acq_limited++;
          end
        end
        if (fe_irq_event[band]) begin
          if (expect_event[band].size() == 0) fail($sformatf("band %0d: unexpected event", band));
          else
            check(expect_event[band].pop_front() == core_cycle, $sformatf(
                  "band %0d histogram event at the wrong cycle", band));
          hist_events++;
        end
        if (expect_track[band].size() != 0 && expect_track[band][0].cycle < core_cycle)
          fail($sformatf("band %0d tracking sample %0d missing", band, expect_track[band][0].index
               ));
        if (expect_acq[band].size() != 0 && expect_acq[band][0].cycle < core_cycle) begin
          fail($sformatf("band %0d acquisition sample missing", band));
          void'(expect_acq[band].pop_front());
        end
        if (expect_event[band].size() != 0 && expect_event[band][0] < core_cycle) begin
          fail($sformatf("band %0d histogram event missing", band));
          void'(expect_event[band].pop_front());
        end
      end

      // Register answers
      fe_reg_request = '0;
      answered_band  = -1;
      if (reg_busy && fe_reg_done[reg_current.band]) begin
        automatic longint latency = core_cycle - reg_issue_cycle;
        automatic bit [31:0] want = reg_expect_data;
        if (!reg_current.write && reg_current.offset == FE_HIST_DATA_OFFSET) begin
          want = hist_bin(reg_current.band, hist_index_copy[reg_current.band]);
          hist_index_copy[reg_current.band] = (hist_index_copy[reg_current.band] + 1) % 32;
          check(latency >= 1 && latency <= longint'(HistDataLatencyMax), $sformatf(
                "HIST_DATA answered after %0d cycles", latency));
          hist_bins_read++;
        end else begin
          check(latency == 1, $sformatf("register answered after %0d cycles", latency));
        end
        check(fe_reg_error[reg_current.band] == reg_expect_error, $sformatf(
              "band %0d offset %h error %b",
              reg_current.band,
              reg_current.offset,
              fe_reg_error[reg_current.band]
              ));
        check(fe_reg_read_data[reg_current.band] == want, $sformatf(
              "band %0d offset %h %s data %h, expected %h",
              reg_current.band,
              reg_current.offset,
              reg_current.write ? "write" : "read",
              fe_reg_read_data[reg_current.band],
              want
              ));
        if (reg_expect_error) register_errors_seen++;
        reg_result = fe_reg_read_data[reg_current.band];
        reg_result_ready = 1'b1;
        reg_busy = 1'b0;
        answered_band = reg_current.band;
      end
      for (int band = 0; band < Bands; band++)
      if (fe_reg_done[band] && band != answered_band)
        fail($sformatf("band %0d: done without a request", band));

      // Slot signals of this cycle
      fe_slot_phase = 4'(core_cycle % ML_SLOT_CYCLES);
      fe_input_valid = fe_slot_phase == 0;
      slot = longint'(core_cycle / longint'(ML_SLOT_CYCLES));
      fe_input_index = 32'(slot);

      // Commit in the block boundary cycle, phase 12 of slot 1024 B - 1
      apply_now = commit_request && fe_slot_phase == 4'(ML_SLOT_CYCLES - 1) &&
          (slot + 1) % longint'(BlockInputs) == 0;
      cfg_apply = apply_now;
      if (apply_now) begin
        for (int band = 0; band < Bands; band++) model[band].set_unit_at(slot + 1, shadow[band]);
        commit_request = 1'b0;
        commits++;
      end

      // New request, after the commit took its copy of the shadow
      if (!reg_busy && reg_queue.size() != 0 && issue_allowed(reg_queue[0], apply_now)) begin
        reg_current = reg_queue.pop_front();
        reg_busy = 1'b1;
        reg_issue_cycle = core_cycle;
        fe_reg_request[reg_current.band] = 1'b1;
        ureg_write = reg_current.write;
        ureg_address = REG_FE_UNIT_BASE + 16'(FE_UNIT_STRIDE * reg_current.band) +
            16'(reg_current.offset);
        ureg_write_data = reg_current.write ? reg_current.data : $urandom;
        reg_expect_error = !defined_offset(reg_current.offset);
        reg_expect_data = reg_current.write || reg_expect_error ? 32'h0 :
            register_value(reg_current.band, reg_current.offset);
        if (reg_current.write && reg_current.offset <= FE_HIST_CTRL_OFFSET)
          shadow[reg_current.band][reg_current.offset[3:2]] = reg_current.data;
        if (reg_current.write && reg_current.offset == FE_HIST_INDEX_OFFSET)
          hist_index_copy[reg_current.band] = int'(reg_current.data[4:0]);
        if (reg_current.at_apply) apply_writes++;
      end

      // Input of this slot into the DUT and the models
      if (fe_input_valid) begin
        fe_input_gap = $urandom_range(999) < gap_per_mille;
        for (int band = 0; band < Bands; band++) begin
          logic [7:0] track;
          fe_input_sample[band] = next_sample(band);
          if (model[band].push(slot, fe_input_gap, fe_input_sample[band], track)) begin
            expect_track[band].push_back('{core_cycle + longint'(FE_TRACK_LATENCY), track, slot >> 1
                                         });
            if (model[band].acq_formed)
              expect_acq[band].push_back(
                  '{core_cycle + longint'(FE_TRACK_LATENCY) + longint'(FE_ACQ_LATENCY),
                  model[band].acq_sample, model[band].acq_index});
          end
          if (model[band].hist_event)
            expect_event[band].push_back(core_cycle + longint'(FE_HIST_PHASE_SWAP) + 1);
        end
      end
    end
  end

  // SCENARIO HELPERS
  task automatic run_slots(int slots);
    repeat (slots * ML_SLOT_CYCLES) @(posedge clk);
  endtask

  function automatic bit [31:0] blank_ctrl(bit enable, int threshold, int hold);
    return (32'(hold) << FE_BLANK_HOLD_LSB) | (32'(threshold) << FE_BLANK_THRESHOLD_LSB) |
        32'(enable);
  endfunction

  function automatic bit [31:0] notch_ctrl(bit enable, int rate, int start);
    return (32'(start) << FE_NOTCH_START_LSB) | (32'(rate) << FE_NOTCH_RATE_LSB) | 32'(enable);
  endfunction

  function automatic bit [31:0] hist_ctrl(bit enable, int length);
    return (32'(length) << FE_HIST_LENGTH_LSB) | 32'(enable);
  endfunction

  // Distance of a phase word from a frequency, in cycles per input sample
  function automatic real theta_error(bit [31:0] theta, real frequency);
    real value = real'(theta) / real'(1 << FE_NOTCH_THETA_BITS);
    real difference = value - frequency;
    difference -= $floor(difference + 0.5);
    return difference < 0.0 ? -difference : difference;
  endfunction

  // Tone left in the tracking output, from a running correlation
  real residue_sum_i[Bands];
  real residue_sum_q[Bands];
  int residue_count[Bands];
  real residue_frequency[Bands];  // cycles per tracking sample

  always @(negedge clk) begin
    for (int band = 0; band < Bands; band++)
    if (rst_n && track_valid[band] && track_sample[band][7:4] != 4'h8) begin
      automatic real angle = TwoPi * residue_frequency[band] * real'(track_index[band]);
      automatic real level_i = real'($signed(track_sample[band][7:4]));
      automatic real level_q = real'($signed(track_sample[band][3:0]));
      residue_sum_i[band] += level_i * $cos(angle) + level_q * $sin(angle);
      residue_sum_q[band] += level_q * $cos(angle) - level_i * $sin(angle);
      residue_count[band]++;
    end
  end

  function automatic void residue_start(int band, real input_frequency);
    residue_frequency[band] = 2.0 * input_frequency;
    residue_sum_i[band] = 0.0;
    residue_sum_q[band] = 0.0;
    residue_count[band] = 0;
  endfunction

  function automatic real residue(int band);
    if (residue_count[band] == 0) return 0.0;
    return $sqrt(residue_sum_i[band] ** 2 + residue_sum_q[band] ** 2) / real'(residue_count[band]);
  endfunction

  task automatic wait_boundary_commit();
    commit();
    run_slots(8);
  endtask

  task automatic read_notch(int band, int section, output bit [31:0] theta,
                            output bit [31:0] depth);
    reg_read(band, section == 0 ? FE_NOTCH0_FREQ_OFFSET : FE_NOTCH1_FREQ_OFFSET, theta);
    reg_read(band, section == 0 ? FE_NOTCH0_DEPTH_OFFSET : FE_NOTCH1_DEPTH_OFFSET, depth);
    notch_reads++;
  endtask

  // TESTS
  task automatic test_blank();
    gap_per_mille   = 5;
    pulse_per_mille = 8;
    for (int round = 0; round < 8; round++) begin
      for (int band = 0; band < Bands; band++) begin
        bit enable = round != 0 && $urandom_range(4) != 0;
        int threshold = 10 + $urandom_range(14);
        int hold = $urandom_range(3) == 0 ? 0 : $urandom_range(80);
        reg_write(band, FE_BLANK_CTRL_OFFSET, blank_ctrl(enable, threshold, hold));
        if ($urandom_range(2) == 0) reg_write(band, FE_HIST_CTRL_OFFSET, hist_ctrl(1, 0));
      end
      wait_boundary_commit();
      run_slots(BlockInputs + $urandom_range(2 * BlockInputs));
    end
    check(blank_codes > 200, $sformatf("only %0d blank codes", blank_codes));
  endtask

  task automatic test_notch();
    bit [31:0] theta;
    bit [31:0] depth;
    real frequency[Bands] = '{0.1234, -0.17, 0.0};
    for (int band = 0; band < Bands; band++) begin
      noise_sigma[band] = 1.5;
      tone_frequency[band][0] = frequency[band];
      tone_amplitude[band][0] = band == 2 ? 0.0 : 3.0;
    end
    run_slots(2 * BlockInputs);
    for (int band = 0; band < 2; band++) residue_start(band, frequency[band]);
    run_slots(4 * BlockInputs);
    begin
      real plain_residue[2];
      for (int band = 0; band < 2; band++) plain_residue[band] = residue(band);
      for (int band = 0; band < Bands; band++)
      reg_write(band, FE_NOTCH0_CTRL_OFFSET, notch_ctrl(1, 7, $urandom_range(1023)));
      wait_boundary_commit();
      run_slots(30 * BlockInputs);
      for (int band = 0; band < 2; band++) begin
        read_notch(band, 0, theta, depth);
        check(
            theta_error(theta, frequency[band]) < 0.002, $sformatf(
            "band %0d section 0 at %f, tone at %f", band, real'(theta) / 1048576.0, frequency[band]
            ));
        residue_start(band, frequency[band]);
      end
      run_slots(4 * BlockInputs);
      for (int band = 0; band < 2; band++) begin
        $display("band %0d tone residue %f before, %f after the notch", band, plain_residue[band],
                 residue(band));
        check(residue(band) < 0.2 * plain_residue[band], $sformatf(
              "band %0d tone not removed: %f of %f", band, residue(band), plain_residue[band]));
      end
    end
    read_notch(2, 0, theta, depth);
  endtask

  task automatic test_notch_move();
    bit [31:0] theta;
    bit [31:0] depth;
    for (int band = 0; band < Bands; band++) begin
      noise_sigma[band] = 1.5;
      tone_frequency[band][0] = 0.05 + 0.05 * band;
      tone_amplitude[band][0] = 3.5;
      reg_write(band, FE_NOTCH0_CTRL_OFFSET, notch_ctrl(1, 8, 0));
    end
    wait_boundary_commit();
    run_slots(20 * BlockInputs);
    for (int band = 0; band < Bands; band++) tone_sweep[band] = 1.0e-7 * (band == 1 ? -1.0 : 1.0);
    for (int point = 0; point < 6; point++) begin
      run_slots(20 * BlockInputs);
      for (int band = 0; band < Bands; band++) begin
        read_notch(band, 0, theta, depth);
        check(theta_error(theta, tone_frequency[band][0]) < 0.003, $sformatf(
              "band %0d section 0 at %f, moving tone at %f",
              band,
              real'(theta) / 1048576.0,
              tone_frequency[band][0]
              ));
      end
    end
  endtask

  task automatic test_notch_two();
    bit [31:0] theta[2];
    bit [31:0] depth[2];
    for (int band = 0; band < Bands; band++) begin
      noise_sigma[band] = 1.2;
      tone_frequency[band][0] = 0.06 + 0.02 * band;
      tone_amplitude[band][0] = 3.0;
      tone_frequency[band][1] = -0.11 - 0.03 * band;
      tone_amplitude[band][1] = 2.5;
      reg_write(band, FE_NOTCH0_CTRL_OFFSET, notch_ctrl(1, 7, 100));
      reg_write(band, FE_NOTCH1_CTRL_OFFSET, notch_ctrl(1, 7, 900));
    end
    wait_boundary_commit();
    run_slots(40 * BlockInputs);
    for (int band = 0; band < Bands; band++) begin
      bit first_found;
      bit second_found;
      for (int section = 0; section < 2; section++)
      read_notch(band, section, theta[section], depth[section]);
      first_found = theta_error(theta[0], tone_frequency[band][0]) < 0.003 ||
          theta_error(theta[1], tone_frequency[band][0]) < 0.003;
      second_found = theta_error(theta[0], tone_frequency[band][1]) < 0.003 ||
          theta_error(theta[1], tone_frequency[band][1]) < 0.003;
      check(first_found && second_found, $sformatf(
            "band %0d sections at %f and %f, tones at %f and %f",
            band,
            real'(theta[0]) / 1048576.0,
            real'(theta[1]) / 1048576.0,
            tone_frequency[band][0],
            tone_frequency[band][1]
            ));
    end

    // Second tone removed, the first stays notched
    for (int band = 0; band < Bands; band++) tone_amplitude[band][1] = 0.0;
    run_slots(20 * BlockInputs);
    for (int band = 0; band < Bands; band++) begin
      for (int section = 0; section < 2; section++)
      read_notch(band, section, theta[section], depth[section]);
      check(theta_error(theta[0], tone_frequency[band][0]) < 0.003 || theta_error(
            theta[1], tone_frequency[band][0]) < 0.003, $sformatf(
            "band %0d lost the remaining tone", band));
    end

    // Both sections disabled again, the output returns to the plain chain
    for (int band = 0; band < Bands; band++) begin
      reg_write(band, FE_NOTCH0_CTRL_OFFSET, notch_ctrl(0, 7, 5));
      reg_write(band, FE_NOTCH1_CTRL_OFFSET, notch_ctrl(0, 7, 6));
    end
    wait_boundary_commit();
    run_slots(BlockInputs);
    for (int band = 0; band < Bands; band++) begin
      read_notch(band, 1, theta[1], depth[1]);
      check(theta[1] == 32'(6 << 10) && depth[1] == 0, "disabled section does not hold its start");
    end
  endtask

  // Notch start taken at the enabling commit
  int start_checks = 0;

  function automatic int theta_distance(bit [31:0] first, bit [31:0] second);
    bit [19:0] difference = 20'(first - second);
    bit [19:0] magnitude = difference[19] ? 20'(~difference + 20'd1) : difference;
    return int'(magnitude);
  endfunction

  task automatic wait_late_in_block(int position);
    while (slot % longint'(BlockInputs) > longint'(position)) run_slots(1);
    while (slot % longint'(BlockInputs) < longint'(position)) run_slots(1);
  endtask

  // Both sections of every band. A FREQ read must lie within 2^R an input of its
  // reference theta, counted from the reference input.
  task automatic read_all_notches(output bit [31:0] theta[Bands][2],
                                  output longint unsigned at[Bands][2]);
    bit [31:0] depth;
    for (int band = 0; band < Bands; band++)
      for (int section = 0; section < 2; section++) begin
        read_notch(band, section, theta[band][section], depth);
        at[band][section] = slot;
      end
  endtask

  function automatic void check_near(int band, int section, bit [31:0] theta, bit [31:0] reference,
                                     longint unsigned inputs, int rate, string what);
    longint bound = longint'(inputs) << rate;
    start_checks++;
    check(longint'(theta_distance(theta, reference)) <= bound, $sformatf(
          "band %0d section %0d %s: FREQ %05h, %0d from %05h after %0d inputs at rate %0d",
          band,
          section,
          what,
          theta,
          theta_distance(
              theta, reference
          ),
          reference,
          inputs,
          rate
          ));
  endfunction

  task automatic test_notch_enable_start();
    bit [31:0] theta[Bands][2];
    bit [31:0] previous[Bands][2];
    longint unsigned at[Bands][2];
    longint unsigned previous_at[Bands][2];
    longint unsigned boundary;
    bit [31:0] active[Bands][2];
    bit [31:0] value;
    int enables = 0;
    int run_ons = 0;
    int reenables = 0;
    int write_pairs = 0;
    gap_per_mille = 2;
    for (int band = 0; band < Bands; band++) begin
      noise_sigma[band] = 1.5;
      tone_frequency[band][0] = 300.0e3 / 40.92e6 * (band == 1 ? -1.0 : 1.0);
      tone_amplitude[band][0] = 3.0;
      tone_frequency[band][1] = 0.05 + 0.1 * band;
      tone_amplitude[band][1] = band == 0 ? 0.0 : 2.5;
      for (int section = 0; section < 2; section++) active[band][section] = '0;
    end
    run_slots(2 * BlockInputs + $urandom_range(BlockInputs));

    // FIRST ENABLE AFTER RESET
    // Band 0 enables section 0 at the 300 kHz tone, band 1 section 1 alone, band 2 both
    for (int band = 0; band < Bands; band++)
      for (int section = 0; section < 2; section++) begin
        int start = section == 0 ? 8 : 1024 - 8;
        bit enable = band == 2 || band == section;
        if (band == 1) start = 1024 - 8;
        if (band == 2 && section == 1) start = 1 + int'(tone_frequency[2][1] * 1024.0 + 0.5);
        active[band][section] = notch_ctrl(enable, 4 + $urandom_range(4), start);
        reg_write(band, section == 0 ? FE_NOTCH0_CTRL_OFFSET : FE_NOTCH1_CTRL_OFFSET,
                  active[band][section]);
      end
    commit();
    boundary = (slot + 1) / longint'(BlockInputs);
    read_all_notches(theta, at);
    for (int band = 0; band < Bands; band++)
      for (int section = 0; section < 2; section++) begin
        bit enabled = active[band][section][0];
        check_near(band, section, theta[band][section], 32'(active[band][section][25:16]) << 10,
                   enabled ? at[band][section] - boundary * BlockInputs + 1 : 0,
                   enabled ? int'(active[band][section][7:4]) : 0, "after the first commit");
        if (enabled) enables++;
      end
    run_slots(BlockInputs + $urandom_range(BlockInputs));

    // RANDOM COMMITS
    for (int round = 0; round < 10; round++) begin
      bit [31:0] next[Bands][2];
      bit [31:0] first_write[Bands][2];
      bit double_write[Bands][2];
      bit apply_write = round == 4;
      run_slots($urandom_range(BlockInputs));
      for (int band = 0; band < Bands; band++)
      for (int section = 0; section < 2; section++) begin
        int choice = $urandom_range(5);
        int rate = 4 + $urandom_range(5);
        int start = $urandom_range(1023);
        bit enabled = active[band][section][0];
        double_write[band][section] = 0;
        next[band][section] = active[band][section];
        if (round == 0 && band == 0 && section == 0) choice = 2;
        if (round == 1 && band == 0 && section == 0) choice = 3;
        if (round == 2 && band == 0 && section == 0) choice = 0;
        if (round == 3 && band == 0 && section == 0) choice = 4;
        case (choice)
          0: next[band][section] = notch_ctrl(!enabled, rate, start);
          1: next[band][section] = notch_ctrl(enabled, rate, start);
          2: next[band][section] = notch_ctrl(enabled, int'(active[band][section][7:4]), start);
          3: begin
            // Disable then re-enable before one commit, so only the second write is copied
            first_write[band][section] = notch_ctrl(0, rate, $urandom_range(1023));
            next[band][section] = notch_ctrl(1, rate, start);
            double_write[band][section] = 1;
          end
          4: next[band][section] = notch_ctrl(1, rate, start);
          default: ;
        endcase
      end
      for (int band = 0; band < Bands; band++)
      for (int section = 0; section < 2; section++) begin
        bit [5:0] offset = section == 0 ? FE_NOTCH0_CTRL_OFFSET : FE_NOTCH1_CTRL_OFFSET;
        if (double_write[band][section]) begin
          reg_write(band, offset, first_write[band][section]);
          run_slots($urandom_range(20));
          write_pairs++;
        end
        if (next[band][section] != active[band][section] || double_write[band][section])
          reg_write(band, offset, next[band][section]);
      end
      wait_late_in_block(980 - $urandom_range(40));
      read_all_notches(previous, previous_at);
      if (apply_write) begin
        // A start written in the copy cycle waits for the next commit
        fork
          commit();
          reg_write(0, FE_NOTCH1_CTRL_OFFSET, notch_ctrl(1, 5, 200 + $urandom_range(100)), 1'b1);
        join
      end else begin
        commit();
      end
      boundary = (slot + 1) / longint'(BlockInputs);
      read_all_notches(theta, at);
      for (int band = 0; band < Bands; band++)
      for (int section = 0; section < 2; section++) begin
        bit [31:0] old_ctrl = active[band][section];
        bit [31:0] new_ctrl = next[band][section];
        int old_rate = old_ctrl[0] ? int'(old_ctrl[7:4]) : 0;
        int new_rate = new_ctrl[0] ? int'(new_ctrl[7:4]) : 0;
        if (!new_ctrl[0]) begin
          check_near(band, section, theta[band][section], 32'(new_ctrl[25:16]) << 10, 0, 0,
                     "disabled");
        end else if (!old_ctrl[0]) begin
          check_near(band, section, theta[band][section], 32'(new_ctrl[25:16]) << 10,
                     at[band][section] - boundary * BlockInputs + 1, new_rate, "enabled");
          enables++;
          if (round > 0) reenables++;
        end else begin
          check_near(band, section, theta[band][section], previous[band][section],
                     at[band][section] - previous_at[band][section],
                     old_rate > new_rate ? old_rate : new_rate, "enabled through the commit");
          if (new_ctrl[25:16] != old_ctrl[25:16]) run_ons++;
        end
        active[band][section] = new_ctrl;
      end
      if (apply_write) begin
        reg_read(0, FE_NOTCH1_CTRL_OFFSET, value);
        next[0][1] = value;
        commit();
        boundary = (slot + 1) / longint'(BlockInputs);
        read_all_notches(theta, at);
        if (!active[0][1][0])
          check_near(0, 1, theta[0][1], 32'(value[25:16]) << 10,
                     at[0][1] - boundary * BlockInputs + 1, int'(value[7:4]),
                     "enabled by the next commit");
        active[0][1] = value;
      end
      run_slots($urandom_range(2 * BlockInputs));
      read_all_notches(theta, at);
    end
    $display("notch commits: %0d enables, %0d re-enables, %0d new starts while enabled", enables,
             reenables, run_ons);
    $display("notch commits: %0d disable and enable pairs in one commit, %0d FREQ bounds",
             write_pairs, start_checks);
    check(enables >= 8 && run_ons >= 3 && reenables >= 3 && write_pairs >= 1 && apply_writes == 1,
          "notch commit cases not covered");
  endtask

  task automatic test_hist();
    bit [31:0] value;
    int rounds = 0;
    gap_per_mille = 20;
    for (int band = 0; band < Bands; band++) begin
      noise_sigma[band] = 1.0 + band;
      reg_write(band, FE_HIST_CTRL_OFFSET, hist_ctrl(1, band));
    end
    wait_boundary_commit();
    while (rounds < 12) begin
      for (int band = 0; band < Bands; band++) begin
        bit [31:0] status_before;
        bit [31:0] status_after;
        int sum[2] = '{0, 0};
        reg_read(band, FE_HIST_STATUS_OFFSET, status_before);
        reg_write(band, FE_HIST_INDEX_OFFSET, 0);
        for (int bin = 0; bin < 32; bin++) begin
          reg_read(band, FE_HIST_DATA_OFFSET, value);
          sum[bin/16] += int'(value);
        end
        reg_read(band, FE_HIST_STATUS_OFFSET, status_after);
        reg_read(band, FE_HIST_INDEX_OFFSET, value);
        check(value == 0, "HIST_INDEX did not wrap after 32 reads");
        // Each component of a snapshot adds up to its window length
        if (status_before == status_after && status_after != 0)
          check(sum[0] == sum[1] && sum[0] >= 256 && (sum[0] & (sum[0] - 1)) == 0, $sformatf(
                "band %0d histogram sums %0d and %0d", band, sum[0], sum[1]));
      end
      run_slots($urandom_range(3000));
      rounds++;
      if (rounds == 6) begin
        // A changed length restarts the window, an unchanged commit does not
        reg_write(0, FE_HIST_CTRL_OFFSET, hist_ctrl(1, 2));
        reg_write(1, FE_HIST_CTRL_OFFSET, hist_ctrl(0, 1));
        wait_boundary_commit();
        run_slots(3000);
        reg_write(1, FE_HIST_CTRL_OFFSET, hist_ctrl(1, 1));
        reg_write(2, FE_HIST_CTRL_OFFSET, hist_ctrl(1, 15));
        wait_boundary_commit();
      end
    end
    check(hist_events > 20, $sformatf("only %0d histogram windows", hist_events));
  endtask

  task automatic test_regs();
    bit [31:0] value;
    for (int pass = 0; pass < 40; pass++) begin
      int band = $urandom_range(Bands - 1);
      bit [5:0] offset = 6'($urandom_range(15) * 4);
      if ($urandom_range(1) != 0) reg_write(band, offset, $urandom);
      else reg_read(band, offset, value);
    end
    for (int band = 0; band < Bands; band++) begin
      for (int offset = 0; offset < 64; offset += 4) reg_read(band, 6'(offset), value);
      for (int offset = 0; offset < 64; offset += 4) reg_write(band, 6'(offset), 32'hFFFF_FFFF);
      for (int offset = 0; offset < 64; offset += 4) reg_read(band, 6'(offset), value);
    end
    for (int band = 0; band < Bands; band++) begin
      reg_write(band, FE_BLANK_CTRL_OFFSET, 0);
      reg_write(band, FE_NOTCH0_CTRL_OFFSET, 0);
      reg_write(band, FE_NOTCH1_CTRL_OFFSET, 0);
      reg_write(band, FE_HIST_CTRL_OFFSET, hist_ctrl(1, 0));
    end
    wait_boundary_commit();
    run_slots(3 * BlockInputs);
    for (int band = 0; band < Bands; band++) begin
      reg_write(band, FE_HIST_INDEX_OFFSET, 30);
      reg_read(band, FE_HIST_DATA_OFFSET, value);
      reg_read(band, FE_HIST_DATA_OFFSET, value);
      reg_read(band, FE_HIST_INDEX_OFFSET, value);
      reg_write(band, FE_HIST_DATA_OFFSET, 32'h1234);
      reg_read(band, FE_HIST_INDEX_OFFSET, value);
    end
    check(register_errors_seen >= 3 * 2 * 5, "too few SLVERR answers seen");
  endtask

  // Settings written at random times, some in the cfg_apply cycle itself,
  // committed at random boundaries
  task automatic test_commit();
    gap_per_mille   = 3;
    pulse_per_mille = 4;
    for (int band = 0; band < Bands; band++) begin
      noise_sigma[band] = 1.5;
      tone_frequency[band][0] = 0.02 + 0.07 * band;
      tone_amplitude[band][0] = 2.5;
    end
    for (int round = 0; round < 12; round++) begin
      for (int writes = $urandom_range(4); writes > 0; writes--) begin
        int band = $urandom_range(Bands - 1);
        int which = $urandom_range(3);
        bit [31:0] value;
        case (which)
          0: value = blank_ctrl(1'($urandom_range(1)), 12 + $urandom_range(12), $urandom_range(40));
          1, 2:
          value = notch_ctrl($urandom_range(2) != 0, 5 + $urandom_range(4), $urandom_range(1023));
          default: value = hist_ctrl(1'($urandom_range(1)), $urandom_range(2));
        endcase
        reg_write(band, 6'(which * 4), value);
        run_slots($urandom_range(200));
      end
      fork
        commit();
        if ($urandom_range(1) != 0) begin
          int band = $urandom_range(Bands - 1);
          reg_write(band, FE_NOTCH0_CTRL_OFFSET, notch_ctrl(1, 6, $urandom_range(1023)), 1'b1);
        end
      join
      run_slots($urandom_range(2 * BlockInputs));
    end
    check(commits >= 12 && apply_writes >= 2, "commit scenario not covered");
  endtask

  // MAIN
  initial begin
    automatic int seed = 0;
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "blank";
    for (int band = 0; band < Bands; band++) begin
      cfg_gain[band] = 8'(24 + $urandom_range(48));
      noise_sigma[band] = 2.0;
      tone_sweep[band] = 0.0;
      tracked[band] = 0;
      for (int tone = 0; tone < 2; tone++) begin
        tone_frequency[band][tone] = 0.0;
        tone_amplitude[band][tone] = 0.0;
        tone_phase[band][tone] = 0.0;
      end
      fe_input_sample[band] = '0;
    end
    reset_models();
    repeat (3) @(posedge clk);
    #(CorePeriod / 4);
    rst_n = 1'b1;
    run_slots(100);

    case (test_name)
      "blank": test_blank();
      "notch": test_notch();
      "notch_move": test_notch_move();
      "notch_two": test_notch_two();
      "hist": test_hist();
      "regs": test_regs();
      "commit": test_commit();
      "notch_enable_start": test_notch_enable_start();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    run_slots(40);

    // Every test runs the CIC on every tracking sample
    foreach (tracked[band])
    check(tracked[band] > 2000, $sformatf("band %0d tracked too few", band));
    check(acq_samples > 600, "too few acquisition samples");
    $display("test %s seed %0d: %0d checks, tracked %0d %0d %0d, blank %0d, gap %0d", test_name,
             seed, checks, tracked[0], tracked[1], tracked[2], blank_codes, gap_codes);
    $display("acquisition %0d (limited %0d, marked %0d), windows %0d, bins read %0d, commits %0d",
             acq_samples, acq_limited, acq_marked, hist_events, hist_bins_read, commits);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
