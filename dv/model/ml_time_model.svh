class ml_time_capture;
  int band;
  int channel;
  bit [3:0] generation;
  bit [127:0] data;
endclass

// Inputs of one core cycle, as seen before the clock edge that ends it
class ml_time_inputs;
  bit track_valid;
  bit [31:0] track_index;
  bit pass_start;
  bit event_in;
  bit request;
  bit write;
  bit [15:0] address;
  bit [31:0] write_data;
  ml_time_capture captures[$];
  bit event_record_sent;  // beat 3 of an event record left in this cycle
  bit latch_records_sent;  // beat 3 of measurement record 23 left in this cycle
endclass

class ml_time_model;
  localparam int CyclesPerSample = 26;
  localparam int FrameSamples = 30_690_000;
  localparam int BlockBits = 23;

  // TIME AND FRAME
  bit [31:0] time_sample;
  bit [4:0] time_cycle;
  bit started;
  bit [24:0] frame;
  bit [31:0] frame_set_sample;
  bit [24:0] frame_set_phase;
  bit frame_armed;
  bit frame_missed;

  // PPS
  bit pps_enable;
  bit [31:0] pps_next_sample;
  bit [4:0] pps_next_cycle;
  bit [25:0] pps_period_samples;
  bit [4:0] pps_period_cycles;
  bit [26:0] pps_width;
  bit pps_missed;
  bit pps_advancing;
  int unsigned pps_remaining;
  bit pps;

  // EVENTS
  bit sync_first;
  bit sync_second;
  bit level_before;
  bit event_enable;
  bit event_falling;
  bit [15:0] event_count;
  bit [15:0] event_drops;
  bit event_full;
  bit [31:0] event_sample;
  bit [4:0] event_cycle;
  bit [15:0] event_slot_count;

  // LATCH
  int latch_state;
  bit [22:0] latch_block;
  bit [8:0] latch_position;
  bit latch_missed;
  bit [15:0] latch_count;
  bit store_valid[3][24];
  bit [3:0] store_generation[3][24];
  bit [127:0] store_data[3][24];

  // EXPECTED
  bit [511:0] meas_records[$];
  bit [511:0] event_records[$];
  bit [1:0] irq;  // interrupt events of the current cycle
  int latches_written;
  int latches_missed;
  int frame_sets_missed;
  int pps_edges_missed;

  function new();
    reset();
  endfunction

  function void reset();
    time_sample = '0;
    time_cycle = '0;
    started = 1'b0;
    frame = '0;
    frame_set_sample = '0;
    frame_set_phase = '0;
    frame_armed = 1'b0;
    frame_missed = 1'b0;
    pps_enable = 1'b0;
    pps_next_sample = '0;
    pps_next_cycle = '0;
    pps_period_samples = 26'd20_460_000;
    pps_period_cycles = '0;
    pps_width = 27'd53_196_000;
    pps_missed = 1'b0;
    pps_advancing = 1'b0;
    pps_remaining = 0;
    pps = 1'b0;
    sync_first = 1'b0;
    sync_second = 1'b0;
    level_before = 1'b0;
    event_enable = 1'b0;
    event_falling = 1'b0;
    event_count = '0;
    event_drops = '0;
    event_full = 1'b0;
    event_sample = '0;
    event_cycle = '0;
    event_slot_count = '0;
    latch_state = 0;
    latch_block = '0;
    latch_position = '0;
    latch_missed = 1'b0;
    latch_count = '0;
    foreach (store_valid[b, c]) store_valid[b][c] = 1'b0;
    meas_records.delete();
    event_records.delete();
    irq = '0;
  endfunction

  // COMPARES
  static function bit sample_past(bit [31:0] now, bit [31:0] target);
    bit [31:0] distance = now - target;
    return distance != 0 && !distance[31];
  endfunction

  static function bit block_past(bit [22:0] now, bit [22:0] target);
    bit [22:0] distance = now - target;
    return distance != 0 && !distance[22];
  endfunction

  // OUTPUTS OF THE CURRENT CYCLE
  function bit latch_armed();
    return latch_state == 2;
  endfunction

  // Register read or write in the request cycle, without changing state
  function void access (bit write, bit [15:0] address, bit [31:0] data, output bit error,
                        output bit [31:0] read_data);
    bit [7:0] offset = address[7:0];
    error = 1'b0;
    read_data = '0;
    if (address[15:8] != 8'h09) begin
      error = 1'b1;
      return;
    end
    if (write) begin
      case (offset)
        8'h14: error = data >= FrameSamples;
        8'h28: error = data[4:0] > 25;
        8'h2C: error = data[30:26] > 25 || data[25:0] < 2;
        8'h60: error = latch_state != 0 || data[31:23] != 0;
        8'h64: error = latch_state != 0;
        8'h68: error = (data[0] && data[1]) || (data[0] && latch_state != 0);
        8'h00, 8'h04, 8'h08, 8'h0C, 8'h10, 8'h20, 8'h24, 8'h30, 8'h40, 8'h44, 8'h48, 8'h4C, 8'h6C:
        error = 1'b0;
        default: error = 1'b1;
      endcase
      return;
    end
    case (offset)
      8'h00:   read_data = time_sample;
      8'h04:   read_data = 32'(time_cycle);
      8'h08:   read_data = 32'(frame);
      8'h0C:   read_data = {29'd0, pps_missed, frame_missed, frame_armed};
      8'h10:   read_data = frame_set_sample;
      8'h14:   read_data = 32'(frame_set_phase);
      8'h20:   read_data = 32'(pps_enable);
      8'h24:   read_data = pps_next_sample;
      8'h28:   read_data = 32'(pps_next_cycle);
      8'h2C:   read_data = {1'b0, pps_period_cycles, pps_period_samples};
      8'h30:   read_data = 32'(pps_width);
      8'h40:   read_data = {30'd0, event_falling, event_enable};
      8'h44:   read_data = {event_drops, event_count};
      8'h48:   read_data = event_sample;
      8'h4C:   read_data = {event_slot_count, 11'd0, event_cycle};
      8'h60:   read_data = 32'(latch_block);
      8'h64:   read_data = 32'(latch_position);
      8'h68:   read_data = '0;
      8'h6C:   read_data = {latch_count, 13'd0, latch_missed, 2'(latch_state)};
      default: error = 1'b1;
    endcase
  endfunction

  // RECORDS
  function bit [511:0] measurement_record(int number);
    bit [511:0] r = '0;
    int band = number / 8;
    r[3:0]   = 4'd4;
    r[47:16] = {9'd0, latch_block};
    r[56:48] = latch_position;
    r[61:57] = 5'(number);
    for (int k = 0; k < 3; k++) begin
      bit [143:0] entry = '0;
      int channel = 3 * (number % 8) + k;
      entry[1:0] = 2'(band);
      entry[6:2] = 5'(channel);
      if (store_valid[band][channel]) begin
        entry[10:7] = store_generation[band][channel];
        entry[11] = 1'b1;
        entry[143:16] = store_data[band][channel];
      end
      r[64+144*k+:144] = entry;
    end
    return r;
  endfunction

  function bit [511:0] event_record();
    bit [511:0] r = '0;
    r[3:0]   = 4'd5;
    r[31:16] = event_slot_count;
    r[63:32] = {9'd0, event_sample[31:9]};
    r[72:64] = event_sample[8:0];
    r[77:73] = event_cycle;
    return r;
  endfunction

  // ONE CYCLE
  // Outputs of the cycle are read before the call, the call moves to the next cycle.
  function void cycle(ml_time_inputs in);
    bit write_error;
    bit [31:0] unused_data;
    bit writing;
    bit [7:0] offset = in.address[7:0];
    bit [31:0] data = in.write_data;
    bit detect;
    bit pps_edge;
    bit frame_match;
    bit frame_late;
    bit pps_late;
    bit [22:0] pass_block = time_sample[31:9];
    int next_state = latch_state;
    bit [1:0] irq_next = '0;

    access (in.write, in.address, in.write_data, write_error, unused_data);
    writing = in.request && in.write && !write_error;

    // Captures of this cycle land in the store during capture
    if (latch_state == 2) begin
      foreach (in.captures[i]) begin
        ml_time_capture capture = in.captures[i];
        if (capture.channel < 24) begin
          store_valid[capture.band][capture.channel] = 1'b1;
          store_generation[capture.band][capture.channel] = capture.generation;
          store_data[capture.band][capture.channel] = capture.data;
        end
      end
    end

    // Event detection on the synchronized level
    detect = event_enable && sync_second != level_before && (sync_second != event_falling);
    if (detect) event_count++;
    if (detect && !event_full) begin
      event_full = 1'b1;
      event_sample = time_sample;
      event_cycle = time_cycle;
      event_slot_count = event_count;
      event_records.push_back(event_record());
      irq_next[1] = 1'b1;
    end else begin
      if (detect && event_drops != 16'hFFFF) event_drops++;
      if (in.event_record_sent) event_full = 1'b0;
    end
    level_before = sync_second;
    sync_second  = sync_first;
    sync_first   = in.event_in;

    // Latch
    case (latch_state)
      0:
      if (writing && offset == 8'h68 && data[0]) begin
        next_state   = 1;
        latch_missed = 1'b0;
      end
      1:
      if (writing && offset == 8'h68 && data[1]) begin
        next_state = 0;
      end else if (in.pass_start && pass_block == latch_block) begin
        next_state = 2;
        foreach (store_valid[b, c]) store_valid[b][c] = 1'b0;
      end else if (in.pass_start && block_past(pass_block, latch_block)) begin
        next_state   = 0;
        latch_missed = 1'b1;
        irq_next[0]  = 1'b1;
        latches_missed++;
      end
      2:
      if (in.pass_start) begin
        next_state = 3;
        for (int r = 0; r < 24; r++) meas_records.push_back(measurement_record(r));
      end
      default:
      if (in.latch_records_sent) begin
        next_state = 0;
        latch_count++;
        irq_next[0] = 1'b1;
        latches_written++;
      end
    endcase
    latch_state = next_state;
    if (writing && offset == 8'h60) latch_block = data[22:0];
    if (writing && offset == 8'h64) latch_position = data[8:0];

    // Frame
    frame_match = in.track_valid && frame_armed && in.track_index == frame_set_sample;
    frame_late  = in.track_valid && frame_armed && sample_past(in.track_index, frame_set_sample);
    if (frame_match) frame = frame_set_phase;
    else if (in.track_valid && started)
      frame = int'(frame) == FrameSamples - 1 ? 25'd0 : frame + 25'd1;
    if (writing && offset == 8'h10) frame_set_sample = data;
    if (writing && offset == 8'h14) begin
      frame_set_phase = data[24:0];
      frame_armed = 1'b1;
      frame_missed = 1'b0;
    end else if (frame_match) begin
      frame_armed = 1'b0;
    end else if (frame_late) begin
      frame_armed  = 1'b0;
      frame_missed = 1'b1;
      frame_sets_missed++;
    end

    // PPS
    pps_edge = pps_enable && time_sample == pps_next_sample && time_cycle == pps_next_cycle;
    pps_late = in.track_valid && pps_enable && !pps_edge && !pps_advancing &&
        sample_past(in.track_index, pps_next_sample);
    if (pps_edge) begin
      pps_remaining = 32'(pps_width);
    end else if (pps_remaining != 0) begin
      pps_remaining--;
    end
    pps = pps_remaining != 0;
    if (writing && offset == 8'h20) begin
      pps_enable = data[0];
      if (data[0]) pps_missed = 1'b0;
    end else if (pps_late) begin
      pps_enable = 1'b0;
      pps_missed = 1'b1;
      pps_edges_missed++;
    end
    begin
      int cycles = int'(pps_next_cycle) + int'(pps_period_cycles);
      bit [31:0] advanced_sample = pps_next_sample + 32'(pps_period_samples) +
          32'(cycles >= CyclesPerSample);
      bit [4:0] advanced_cycle = 5'(cycles >= CyclesPerSample ? cycles - CyclesPerSample : cycles);
      if (writing && offset == 8'h24) pps_next_sample = data;
      else if (pps_advancing) pps_next_sample = advanced_sample;
      if (writing && offset == 8'h28) pps_next_cycle = data[4:0];
      else if (pps_advancing) pps_next_cycle = advanced_cycle;
    end
    pps_advancing = pps_edge;
    if (writing && offset == 8'h2C) begin
      pps_period_samples = data[25:0];
      pps_period_cycles  = data[30:26];
    end
    if (writing && offset == 8'h30) pps_width = data[26:0];

    // Event settings
    if (writing && offset == 8'h40) begin
      event_enable  = data[0];
      event_falling = data[1];
    end

    irq = irq_next;

    // Time
    if (in.track_valid) begin
      time_sample = in.track_index;
      time_cycle = '0;
      started = 1'b1;
    end else if (time_cycle != 5'd31) begin
      time_cycle++;
    end
  endfunction
endclass
