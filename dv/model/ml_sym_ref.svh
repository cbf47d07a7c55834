`ifndef ML_SYM_REF_SVH
`define ML_SYM_REF_SVH
// SPECIFICATION CONSTANTS
localparam int RefChannels = 24;
localparam int RefIndexes = 128;  // 32 x band + channel
localparam int RefGapMax = 8;
localparam int RefBitValues = 20;
localparam int RefChips = 10;
localparam int RefConfirm = 3;
localparam int RefBinMax = 63;
localparam int RefMagnitudeMax = 7;
localparam int RefDepth = 32;
localparam int RefTraceMoves = 31;
localparam int RefRecordBits = 32;
localparam int RefCounterMax = 65535;
localparam int RefUnconfirmedLsb = 48;  // decoded record, 6 bits
localparam int RefPassedBit = 25;  // message detection record

localparam int RefCountAccepted = 0;
localparam int RefCountStale = 1;
localparam int RefCountErased = 2;
localparam int RefCountLate = 3;
localparam int RefCountResyncs = 4;
localparam int RefCountIgnored = 5;
localparam int RefCountRecords = 6;
localparam int RefCountSteps = 7;

localparam int RefModeOff = 0;
localparam int RefModeCa = 1;
localparam int RefModeCm = 2;
localparam int RefModeL5 = 3;
localparam int RefModeDetect = 4;
localparam int RefModeL1c = 5;
localparam int RefSoftSymbols = 8;  // soft symbols a decoded record
localparam int RefSoftMax = 127;

localparam int RefMessageUnknown = 0;
localparam int RefMessageCoded = 1;
localparam int RefMessageUncoded = 2;
localparam int RefL2None = 0;
localparam int RefL2L2c = 1;
localparam int RefL2Ca = 2;
localparam int RefL2Undecided = 3;

localparam int RefSourceCa = 0;
localparam int RefSourceSigns = 1;
localparam int RefSourceViterbi = 2;
localparam int RefSourceSoft = 3;

// Channel state as the specification describes it, one object a channel index.
class ml_sym_ref_state;
  bit taken;
  int generation;
  int mode;
  bit short_dumps;
  int expected_epoch;

  // bit sync and secondary alignment
  int phase;
  bit sync;
  bit previous_valid;
  bit previous_sign;
  int transitions[RefBitValues];
  bit history[$];
  int match_count;
  bit have_match;
  int since_match;

  // bit or symbol being formed
  int total;
  int count;

  // decoded record buffer, confirmed bits first
  bit bits[$];
  int record_epoch;
  int record_source;
  int unconfirmed;  // decoder bits since the last window end or reset

  // pair and decoder
  bit held;
  bit held_sign;
  int held_magnitude;
  int metric[64];
  int norm;
  int best;
  bit [63:0] decisions[$];
  int stored_steps;

  // message window
  int window_steps;
  int growth;
  int magnitude;
  int message;
  bit fail;
  bit pair;

  // L1C soft symbols waiting for a record
  int soft_symbols[$];
  int soft_epoch;

  // L2 detection
  longint power_data;
  longint power_pilot;
  int power_count;
  int l2_result;

  function new();
    clear(0, 0, 0);
  endfunction

  function void restart_decoder();
    foreach (metric[t]) metric[t] = 0;
    norm = 0;
    best = 0;
    decisions.delete();
    stored_steps = 0;
  endfunction

  function void clear(int generation_in, int mode_in, bit short_in);
    taken = 0;
    generation = generation_in;
    mode = mode_in;
    short_dumps = short_in;
    expected_epoch = 0;
    phase = 0;
    sync = 0;
    previous_valid = 0;
    previous_sign = 0;
    foreach (transitions[i]) transitions[i] = 0;
    history.delete();
    match_count = 0;
    have_match = 0;
    since_match = 0;
    total = 0;
    count = 0;
    bits.delete();
    record_epoch = 0;
    record_source = 0;
    unconfirmed = 0;
    held = 0;
    held_sign = 0;
    held_magnitude = 0;
    restart_decoder();
    window_steps = 0;
    growth = 0;
    magnitude = 0;
    message = RefMessageUnknown;
    fail = 0;
    pair = 0;
    power_data = 0;
    power_pilot = 0;
    power_count = 0;
    l2_result = RefL2None;
    soft_symbols.delete();
    soft_epoch = 0;
  endfunction
endclass

class ml_sym_ref;
  // REGISTER PAGE
  int g1;
  int g2;
  int threshold;
  int secondary;
  int power_dumps;
  int message_steps;
  int coded_shift;
  int message_level;
  int select;
  int config_mode[RefIndexes];
  bit config_short[RefIndexes];
  int config_shift[RefIndexes];
  int generation[RefIndexes];
  int counter[8];

  // OUTPUTS
  bit [511:0] records[$];
  int irq_count[2];
  int stale_pulses;

  ml_sym_ref_state state[RefIndexes];

  // Settings sampled at the start of a value
  int g1_step;
  int g2_step;
  int threshold_step;
  int secondary_step;
  int power_dumps_step;
  int message_steps_step;
  int coded_shift_step;
  int message_level_step;
  int step_norm_subtracted;
  string error_note;

  // Last symbol of the latest step
  bit last_sign;
  int last_magnitude;
  int first_magnitude;

  // Settings of the value in process
  int value_index;
  int value_band;
  int value_channel;
  int value_generation;
  int value_shift;

  function new();
    foreach (state[i]) state[i] = new();
    reset();
  endfunction

  function void reset();
    g1 = 0;
    g2 = 0;
    threshold = 16;
    secondary = 0;
    power_dumps = 32;
    message_steps = 64;
    coded_shift = 4;
    message_level = 4;
    select = 0;
    foreach (config_mode[i]) begin
      config_mode[i]  = RefModeOff;
      config_short[i] = 0;
      config_shift[i] = 0;
      generation[i]   = 0;
      state[i].clear(0, 0, 0);
    end
    foreach (counter[i]) counter[i] = 0;
    records.delete();
    irq_count[0] = 0;
    irq_count[1] = 0;
    stale_pulses = 0;
  endfunction

  static function longint power_sum(longint sum, longint power);
    longint total = sum + power;
    return total > 64'd16777215 ? 64'd16777215 : total;
  endfunction

  function void count(int which);
    if (counter[which] < RefCounterMax) counter[which]++;
  endfunction

  static function bit valid_index(int band, int channel);
    return band < 3 && channel < RefChannels;
  endfunction

  static function int parity7(int word);
    return int'(^word[6:0]);
  endfunction

  // GENERATION EVENTS
  function void generation_event(int band, int channel, int generation_in);
    if (valid_index(band, channel)) generation[32*band+channel] = generation_in & 15;
  endfunction

  // REGISTERS
  // A configuration is legal when the mode table lists it for the band.
  static function bit legal_config(int band, int mode, bit short_dumps);
    case (mode)
      RefModeOff: return 1;
      RefModeCa: return band == 0 || band == 1;
      RefModeCm: return band == 1 && !short_dumps;
      RefModeL5: return band == 2;
      RefModeDetect: return band == 1 && !short_dumps;
      RefModeL1c: return band == 0 && !short_dumps;
      default: return 0;
    endcase
  endfunction

  function int status_word(int index, output int compare_mask);
    ml_sym_ref_state st = state[index];
    int word = 0;
    compare_mask = 32'hFFFF_FFFF;
    if (st.generation != generation[index]) return 0;
    if (!st.taken) return 0;

    // Fields of a state built under a configuration since changed are left open.
    if (st.mode != config_mode[index] || st.short_dumps != config_short[index]) begin
      compare_mask = 0;
      return 0;
    end
    word[0]   = st.taken;
    word[1]   = st.sync;
    word[3:2] = st.l2_result[1:0];
    word[5:4] = st.message[1:0];
    word[6]   = st.pair;
    word[7]   = st.fail;
    if (st.mode == RefModeDetect) compare_mask[1:0] = 2'b00;
    if (!st.short_dumps || !(st.mode == RefModeCa || st.mode == RefModeL5)) compare_mask[1] = 1'b0;
    if (st.mode != RefModeDetect) compare_mask[3:2] = 2'b00;
    if (st.mode != RefModeCm && st.mode != RefModeL5) compare_mask[7:4] = 4'b0000;
    if (st.mode == RefModeL1c) compare_mask = 32'hFFFF_FFFF;
    return word;
  endfunction

  // Mode 4 with the short flag is neither listed nor excluded, so the model takes
  // the answer the design gave for it.
  static function bit open_config(int band, int mode, bit short_dumps);
    return band == 1 && mode == RefModeDetect && short_dumps;
  endfunction

  // Returns the SLVERR flag, the read data and the read bits that are defined.
  function void register_access(bit write, int address, int write_data, bit design_error,
                                output bit error, output int read_data, output int compare_mask);
    int band = (select >> 5) & 3;
    int channel = select & 31;
    int index = 32 * band + channel;
    error = 0;
    read_data = 0;
    compare_mask = 32'hFFFF_FFFF;
    case (address & 'hFFFC)
      'h0700:
      if (write) begin
        g1 = write_data & 'h7F;
        g2 = (write_data >> 8) & 'h7F;
      end else read_data = g1 | (g2 << 8);
      'h0704:
      if (write) begin
        threshold = write_data & 'h3F;
        secondary = (write_data >> 16) & 'h3FF;
      end else read_data = threshold | (secondary << 16);
      'h0708:
      if (write) begin
        power_dumps   = write_data & 'hFF;
        message_steps = (write_data >> 8) & 'hFF;
        coded_shift   = (write_data >> 16) & 7;
        message_level = (write_data >> 20) & 15;
      end else
        read_data = power_dumps | (message_steps << 8) | (coded_shift << 16) | (message_level << 20);
      'h0710:
      if (write) select = write_data & 'h7F;
      else read_data = select;
      'h0714: begin
        if (!valid_index(band, channel)) begin
          error = 1;
          compare_mask = 0;
        end else if (write) begin
          int mode = write_data & 7;
          bit short_dumps = write_data[3];
          if (open_config(
                  band, mode, short_dumps
              ) ? design_error : !legal_config(
                  band, mode, short_dumps
              ))
            error = 1;
          else begin
            config_mode[index]  = mode;
            config_short[index] = short_dumps;
            config_shift[index] = (write_data >> 4) & 15;
          end
        end else
          read_data = config_mode[index] | (int'(config_short[index]) << 3) |
              (config_shift[index] << 4);
      end
      'h0718: if (!write) read_data = status_word(index, compare_mask);
      'h0720, 'h0724, 'h0728, 'h072C, 'h0730, 'h0734, 'h0738, 'h073C:
      if (!write) read_data = counter[((address&'hFF)-'h20)>>2];
      default: begin
        error = 1;
        compare_mask = 0;
      end
    endcase
    if (error) read_data = 0;
  endfunction

  // RECORDS
  function bit [511:0] header(int record_type);
    bit [511:0] record = '0;
    record[3:0]   = record_type[3:0];
    record[5:4]   = value_band[1:0];
    record[10:6]  = value_channel[4:0];
    record[14:11] = value_generation[3:0];
    return record;
  endfunction

  function void send(bit [511:0] record);
    records.push_back(record);
    count(RefCountRecords);
  endfunction

  function void discard_bits(ml_sym_ref_state st);
    st.bits.delete();
    st.unconfirmed = 0;
  endfunction

  function void append_bit(ml_sym_ref_state st, bit value, int source, int first_epoch,
                           bit confirmed = 1);
    if (st.bits.size() == 0) begin
      st.record_epoch  = first_epoch & 'hFFFF;
      st.record_source = source;
    end
    st.bits.push_back(value);
    if (!confirmed) st.unconfirmed++;
    if (st.bits.size() == RefRecordBits) begin
      bit [511:0] record = header(3);
      record[31:16] = st.record_epoch[15:0];
      record[40:32] = 9'(RefRecordBits);
      record[42:41] = st.record_source[1:0];
      record[RefUnconfirmedLsb+:6] = 6'(st.unconfirmed);
      foreach (st.bits[i]) record[64+i] = st.bits[i];
      send(record);
      discard_bits(st);
    end
  endfunction

  function void detection_record(int kind, int result, bit pair, int epoch, longint first,
                                 longint second, bit passed = 0);
    bit [511:0] record = header(7);
    record[17:16] = kind[1:0];
    record[21:20] = result[1:0];
    record[24] = pair;
    record[RefPassedBit] = passed;
    record[47:32] = epoch[15:0];
    record[95:64] = first[31:0];
    record[127:96] = second[31:0];
    send(record);
  endfunction

  // VITERBI STEP
  function void decoder_step(ml_sym_ref_state st, bit sign1, int magnitude1, bit sign2,
                             int magnitude2);
    int next_metric[64];
    bit [63:0] decision = '0;
    int smallest = 1 << 30;
    int best = 0;
    for (int t = 0; t < 64; t++) begin
      int candidate[2];
      for (int d = 0; d < 2; d++) begin
        int p = 2 * (t % 32) + d;
        int r = 64 * (t >> 5) + p;
        int c1 = parity7(r & g1_step);
        int c2 = parity7(r & g2_step);
        int branch = (c1 != sign1 ? magnitude1 : 0) + (c2 != sign2 ? magnitude2 : 0);
        candidate[d] = st.metric[p] + branch;
        if (candidate[d] > 255) error_note = $sformatf("metric %0d above 8 bits", candidate[d]);
      end
      decision[t] = candidate[1] < candidate[0];
      next_metric[t] = (decision[t] ? candidate[1] : candidate[0]) - st.norm;
      if (next_metric[t] < 0) error_note = $sformatf("metric %0d below zero", next_metric[t]);
    end
    for (int t = 0; t < 64; t++) begin
      if (next_metric[t] < smallest) begin
        smallest = next_metric[t];
        best = t;
      end
    end
    step_norm_subtracted = st.norm;
    foreach (next_metric[t]) st.metric[t] = next_metric[t];
    st.norm = smallest;
    st.best = best;
    st.decisions.push_back(decision);
    if (st.decisions.size() > RefDepth) void'(st.decisions.pop_front());
    if (st.stored_steps < RefDepth) st.stored_steps++;
  endfunction

  function bit traceback(ml_sym_ref_state st);
    int t = st.best;
    int newest = st.decisions.size() - 1;
    for (int move = 0; move < RefTraceMoves; move++) begin
      bit [63:0] decision = st.decisions[newest-move];
      t = 2 * (t % 32) + int'(decision[t]);
    end
    return t[5];
  endfunction


  // MESSAGE WINDOW
  function void window_end(ml_sym_ref_state st, int epoch);
    int old_message = st.message;
    int window = message_steps_step == 0 ? 256 : message_steps_step;
    bit pass = (st.growth << coded_shift_step) < st.magnitude &&
        st.magnitude >= message_level_step * window;
    if (pass) begin
      st.message = RefMessageCoded;
      st.fail = 0;
      st.unconfirmed = 0;
    end else begin
      st.pair = !st.pair;
      st.restart_decoder();
      st.held = 1;
      st.held_sign = last_sign;
      st.held_magnitude = last_magnitude;
      discard_bits(st);
      if (st.fail) st.message = RefMessageUncoded;
      else st.fail = 1;
    end
    detection_record(2, st.message, st.pair, epoch, st.growth, st.magnitude, pass);
    if (st.message != old_message) begin
      irq_count[0]++;
      discard_bits(st);
    end
    st.window_steps = 0;
    st.growth = 0;
    st.magnitude = 0;
  endfunction


  // SYMBOLS
  function void symbol_done(ml_sym_ref_state st, int sum, int values, int epoch);
    bit sign = sum < 0;
    int size = sum < 0 ? -sum : sum;
    int magnitude = size >> value_shift;
    int window = message_steps_step == 0 ? 256 : message_steps_step;
    if (magnitude > RefMagnitudeMax) magnitude = RefMagnitudeMax;

    if (st.message == RefMessageUncoded) append_bit(st, sign, RefSourceSigns, epoch + 1 - values);

    if (!st.held) begin
      st.held = 1;
      st.held_sign = sign;
      st.held_magnitude = magnitude;
      return;
    end

    first_magnitude = st.held_magnitude;
    decoder_step(st, st.held_sign, st.held_magnitude, sign, magnitude);
    count(RefCountSteps);
    st.held = 0;
    last_sign = sign;
    last_magnitude = magnitude;
    // Every decoder bit leaves unconfirmed, and only the end of a window that passes
    // confirms it.
    if (st.stored_steps >= RefDepth) begin
      bit decoded = traceback(st);
      if (st.message != RefMessageUncoded)
        append_bit(st, decoded, RefSourceViterbi, epoch + 1 - 64 * values, 0);
    end

    st.window_steps++;
    st.growth += step_norm_subtracted;
    st.magnitude += first_magnitude + magnitude;
    if (st.window_steps >= window) window_end(st, epoch);
  endfunction

  // L1C SOFT SYMBOLS
  function int soft_symbol(int value, bit zero);
    int size = value < 0 ? -value : value;
    int magnitude = size >> value_shift;
    if (zero) return 0;
    if (magnitude > RefSoftMax) magnitude = RefSoftMax;
    return value < 0 ? -magnitude : magnitude;
  endfunction

  function void soft_done(ml_sym_ref_state st, int symbol, int epoch);
    if (st.soft_symbols.size() == 0) st.soft_epoch = epoch & 'hFFFF;
    st.soft_symbols.push_back(symbol);
    if (st.soft_symbols.size() == RefSoftSymbols) begin
      bit [511:0] record = header(3);
      record[31:16] = st.soft_epoch[15:0];
      record[40:32] = 9'(RefSoftSymbols);
      record[42:41] = 2'(RefSourceSoft);
      foreach (st.soft_symbols[i]) record[64+8*i+:8] = 8'(st.soft_symbols[i]);
      send(record);
      st.soft_symbols.delete();
    end
  endfunction

  // PLACEMENT
  function void place(ml_sym_ref_state st, int value, bit zero);
    int epoch = st.expected_epoch;
    st.expected_epoch = (st.expected_epoch + 1) & 'hFFFF;
    case (st.mode)
      RefModeCa:
      if (!st.short_dumps) append_bit(st, value < 0, RefSourceCa, epoch);
      else if (!st.sync) begin
        int p = st.phase;
        int limit = threshold_step == 0 ? 1 : threshold_step;
        st.phase = (st.phase + 1) % RefBitValues;
        if (!zero) begin
          bit sign = value < 0;
          if (st.previous_valid && sign != st.previous_sign) begin
            if (st.transitions[p] < RefBinMax) st.transitions[p]++;
            if (st.transitions[p] >= limit) begin
              st.sync = 1;
              irq_count[1]++;
              st.total = value;
              st.count = 1;
            end
          end
          st.previous_valid = 1;
          st.previous_sign  = sign;
        end
      end else begin
        st.total += value;
        st.count++;
        if (st.count == RefBitValues) begin
          append_bit(st, st.total < 0, RefSourceCa, epoch + 1 - RefBitValues);
          st.total = 0;
          st.count = 0;
        end
      end
      RefModeCm: symbol_done(st, value, 1, epoch);
      RefModeL1c: soft_done(st, soft_symbol(value, zero), epoch);
      RefModeL5:
      if (!st.short_dumps) symbol_done(st, value, 1, epoch);
      else if (!st.sync) secondary_search(st, value, zero);
      else begin
        st.total += secondary_step[st.count] ? -value : value;
        st.count++;
        if (st.count == RefChips) begin
          symbol_done(st, st.total, RefChips, epoch);
          st.total = 0;
          st.count = 0;
        end
      end
      default:   ;
    endcase
  endfunction

  function void secondary_search(ml_sym_ref_state st, int value, bit zero);
    bit matched = 0;
    if (zero) st.history.delete();
    else begin
      st.history.push_back(value < 0);
      if (st.history.size() > RefChips) void'(st.history.pop_front());
    end
    if (st.history.size() == RefChips) begin
      bit same = 1;
      bit opposite = 1;
      for (int k = 0; k < RefChips; k++) begin
        if (st.history[k] != secondary_step[k]) same = 0;
        else opposite = 0;
      end
      matched = same || opposite;
    end
    if (st.have_match) st.since_match++;
    if (matched) begin
      if (st.have_match && st.since_match == RefChips) st.match_count++;
      else st.match_count = 1;
      st.have_match  = 1;
      st.since_match = 0;
      if (st.match_count >= RefConfirm) begin
        st.sync = 1;
        irq_count[1]++;
        st.total = 0;
        st.count = 0;
      end
    end else if (st.have_match && st.since_match == RefChips) st.match_count = 0;
  endfunction

  // SOFT VALUES
  function void soft_value(bit [47:0] data);
    int value = $signed(data[15:0]);
    int power = data[15:0];
    int epoch = data[31:16];
    int band = data[42:41];
    int channel = data[40:36];
    int kind = data[44:43];
    int index;
    int mode;
    ml_sym_ref_state st;
    g1_step = g1;
    g2_step = g2;
    threshold_step = threshold;
    secondary_step = secondary;
    power_dumps_step = power_dumps;
    message_steps_step = message_steps;
    coded_shift_step = coded_shift;
    message_level_step = message_level;

    if (!valid_index(band, channel)) begin
      count(RefCountIgnored);
      return;
    end
    index = 32 * band + channel;
    if (data[35:32] != generation[index][3:0]) begin
      count(RefCountStale);
      stale_pulses++;
      return;
    end
    mode = config_mode[index];
    if (mode == RefModeOff || kind == 3 || (mode == RefModeDetect) != (kind != 0)) begin
      count(RefCountIgnored);
      return;
    end

    st = state[index];
    value_index = index;
    value_band = band;
    value_channel = channel;
    value_generation = data[35:32];
    value_shift = config_shift[index];
    if (st.generation != generation[index] || st.mode != mode ||
        st.short_dumps != config_short[index]) begin
      if (st.taken && st.generation != generation[index]) begin
        count(RefCountStale);
        stale_pulses++;
      end
      st.clear(generation[index], mode, config_short[index]);
    end

    if (mode == RefModeDetect) begin
      int window = power_dumps_step == 0 ? 256 : power_dumps_step;
      st.taken = 1;
      count(RefCountAccepted);
      // Both sums stop at 2^24 - 1
      if (kind == 1) st.power_data = power_sum(st.power_data, power);
      else begin
        st.power_pilot = power_sum(st.power_pilot, power);
        st.power_count++;
        if (st.power_count >= window) begin
          int old_result = st.l2_result;
          if (st.power_pilot > 2 * st.power_data) st.l2_result = RefL2Ca;
          else if (st.power_data > 2 * st.power_pilot) st.l2_result = RefL2L2c;
          else st.l2_result = RefL2Undecided;
          detection_record(1, st.l2_result, 0, epoch, st.power_data, st.power_pilot);
          if (st.l2_result != old_result) irq_count[0]++;
          st.power_data  = 0;
          st.power_pilot = 0;
          st.power_count = 0;
        end
      end
      return;
    end

    if (!st.taken) begin
      st.taken = 1;
      st.expected_epoch = epoch;
    end else begin
      int distance = (epoch - st.expected_epoch) & 'hFFFF;
      if (distance >= 32768) begin
        count(RefCountLate);
        return;
      end
      if (distance > RefGapMax) begin
        count(RefCountResyncs);
        st.clear(generation[index], mode, config_short[index]);
        st.taken = 1;
        st.expected_epoch = epoch;
      end else begin
        for (int i = 0; i < distance; i++) begin
          count(RefCountErased);
          place(st, 0, 1);
        end
      end
    end
    count(RefCountAccepted);
    place(st, value, 0);
  endfunction
endclass
`endif
