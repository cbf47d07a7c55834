typedef bit [ML_RECORD_BITS-1:0] ml_sym_record_t;

class ml_sym_channel;
  // CONFIGURATION
  bit [2:0] mode;
  bit short_dumps;
  bit [3:0] shift;

  // STATE
  bit [3:0] generation;
  bit [2:0] state_mode;
  bit state_short;
  bit started;
  bit [15:0] expected;
  int phase;
  bit sync;
  bit previous_sign;
  bit previous_valid;
  bit signs[$];  // newest last
  int match;
  int sum;
  int transitions[SYM_BIT_VALUES];

  bit buffer[$];  // confirmed bits first
  int unconfirmed;  // decoder bits since the last window end or reset
  bit [15:0] record_epoch;
  bit slot;
  bit held_sign;
  int held_magnitude;
  int steps;

  int metric[VIT_STATES];
  int norm;
  int best;
  bit [VIT_STATES-1:0] decisions[VIT_DEPTH];
  int pointer;
  int window;
  int growth;
  int magnitude;
  bit [1:0] message;
  bit fail;
  bit pair;

  longint power_data;
  longint power_pilot;
  int power_count;
  bit [1:0] l2_result;

  function void clear();
    started = 1'b0;
    expected = '0;
    phase = 0;
    sync = 1'b0;
    previous_sign = 1'b0;
    previous_valid = 1'b0;
    signs.delete();
    match = 0;
    sum   = 0;
    foreach (transitions[i]) transitions[i] = 0;
    buffer.delete();
    unconfirmed = 0;
    record_epoch = '0;
    slot = 1'b0;
    held_sign = 1'b0;
    held_magnitude = 0;
    steps = 0;
    foreach (metric[i]) metric[i] = 0;
    norm = 0;
    best = 0;
    pointer = 0;
    window = 0;
    growth = 0;
    magnitude = 0;
    message = SYM_MESSAGE_UNKNOWN;
    fail = 1'b0;
    pair = 1'b0;
    power_data = 0;
    power_pilot = 0;
    power_count = 0;
    l2_result = SYM_L2_NONE;
  endfunction

  function new();
    mode = SYM_MODE_OFF;
    short_dumps = 1'b0;
    shift = '0;
    generation = '0;
    state_mode = SYM_MODE_OFF;
    state_short = 1'b0;
    clear();
  endfunction
endclass

class ml_sym_model;
  // REGISTERS
  bit [6:0] g1;
  bit [6:0] g2;
  int sync_threshold;
  bit [9:0] secondary;
  int power_dumps;
  int message_steps;
  int coded_shift;
  int message_level;
  bit [6:0] select;

  // OUTPUTS
  bit [3:0] current_generation[ML_BANDS][ML_CHANNELS];
  ml_sym_channel channels[ML_BANDS][ML_CHANNELS];
  ml_sym_record_t records[$];
  int counters[SYM_COUNTERS];
  int irq_count[2];
  int stale_events;

  function new();
    reset();
  endfunction

  function void reset();
    g1 = '0;
    g2 = '0;
    sync_threshold = SYNC_THRESHOLD_RESET;
    secondary = '0;
    power_dumps = POWER_DUMPS_RESET;
    message_steps = MESSAGE_STEPS_RESET;
    coded_shift = CODED_SHIFT_RESET;
    message_level = MESSAGE_LEVEL_RESET;
    select = '0;
    foreach (channels[b, c]) begin
      channels[b][c] = new();
      current_generation[b][c] = '0;
    end
    records.delete();
    foreach (counters[i]) counters[i] = 0;
    irq_count[0] = 0;
    irq_count[1] = 0;
    stale_events = 0;
  endfunction

  function void count(int index);
    if (counters[index] < (1 << SYM_COUNTER_BITS) - 1) counters[index]++;
  endfunction

  // REGISTERS
  static function bit config_legal(int band, bit [31:0] data);
    bit [2:0] mode = data[CONFIG_MODE_LSB+:SYM_MODE_BITS];
    bit short_dumps = data[CONFIG_SHORT_BIT];
    if (data[31:CONFIG_BITS] != 0) return 1'b0;
    case (mode)
      SYM_MODE_OFF: return 1'b1;
      SYM_MODE_CA: return band == ML_BAND_L1 || band == ML_BAND_L2;
      SYM_MODE_CM: return band == ML_BAND_L2 && !short_dumps;
      SYM_MODE_L5: return band == ML_BAND_L5;
      SYM_MODE_DETECT: return band == ML_BAND_L2 && !short_dumps;
      default: return 1'b0;
    endcase
  endfunction

  function bit select_valid();
    return select[6:5] != 2'd3 && select[4:0] < ML_CHANNELS;
  endfunction

  function bit [7:0] status(int band, int channel);
    ml_sym_channel ch = channels[band][channel];
    bit [7:0] value = '0;
    if (ch.generation != current_generation[band][channel]) return '0;
    value[STATUS_STARTED_BIT] = ch.started;
    value[STATUS_SYNC_BIT] = ch.sync;
    value[STATUS_L2_LSB+:2] = ch.l2_result;
    value[STATUS_MESSAGE_LSB+:2] = ch.message;
    value[STATUS_PAIR_BIT] = ch.pair;
    value[STATUS_FAIL_BIT] = ch.fail;
    return value;
  endfunction

  static function bit is_counter(bit [15:0] address);
    return address >= REG_SYM_COUNTER_BASE && address < REG_SYM_COUNTER_BASE + 4 * SYM_COUNTERS;
  endfunction

  // Returns 1 for SLVERR.
  function bit reg_write(bit [15:0] address, bit [31:0] data);
    case (address)
      REG_SYM_POLY: begin
        g1 = data[POLY_G1_LSB+:SYM_POLY_BITS];
        g2 = data[POLY_G2_LSB+:SYM_POLY_BITS];
      end
      REG_SYM_SYNC: begin
        sync_threshold = data[SYNC_THRESHOLD_LSB+:SYNC_THRESHOLD_BITS];
        secondary = data[SYNC_SECONDARY_LSB+:SYM_SECONDARY_CHIPS];
      end
      REG_SYM_DETECT: begin
        power_dumps   = data[DETECT_POWER_DUMPS_LSB+:DETECT_WINDOW_BITS];
        message_steps = data[DETECT_MESSAGE_STEPS_LSB+:DETECT_WINDOW_BITS];
        coded_shift   = data[DETECT_CODED_SHIFT_LSB+:DETECT_SHIFT_BITS];
        message_level = data[DETECT_MESSAGE_LEVEL_LSB+:DETECT_LEVEL_BITS];
      end
      REG_SYM_SELECT: select = data[SELECT_BITS-1:0];
      REG_SYM_CONFIG: begin
        if (!select_valid() || !config_legal(select[6:5], data)) return 1'b1;
        channels[select[6:5]][select[4:0]].mode = data[CONFIG_MODE_LSB+:SYM_MODE_BITS];
        channels[select[6:5]][select[4:0]].short_dumps = data[CONFIG_SHORT_BIT];
        channels[select[6:5]][select[4:0]].shift = data[CONFIG_SHIFT_LSB+:SYM_SHIFT_BITS];
      end
      REG_SYM_STATUS: return 1'b0;
      default: begin
        if (is_counter(address)) return 1'b0;
        return 1'b1;
      end
    endcase
    return 1'b0;
  endfunction

  function bit reg_read(bit [15:0] address, output bit [31:0] data);
    data = '0;
    case (address)
      REG_SYM_POLY: begin
        data[POLY_G1_LSB+:SYM_POLY_BITS] = g1;
        data[POLY_G2_LSB+:SYM_POLY_BITS] = g2;
      end
      REG_SYM_SYNC: begin
        data[SYNC_THRESHOLD_LSB+:SYNC_THRESHOLD_BITS] = sync_threshold[5:0];
        data[SYNC_SECONDARY_LSB+:SYM_SECONDARY_CHIPS] = secondary;
      end
      REG_SYM_DETECT: begin
        data[DETECT_POWER_DUMPS_LSB+:DETECT_WINDOW_BITS] = power_dumps[7:0];
        data[DETECT_MESSAGE_STEPS_LSB+:DETECT_WINDOW_BITS] = message_steps[7:0];
        data[DETECT_CODED_SHIFT_LSB+:DETECT_SHIFT_BITS] = coded_shift[2:0];
        data[DETECT_MESSAGE_LEVEL_LSB+:DETECT_LEVEL_BITS] = message_level[3:0];
      end
      REG_SYM_SELECT: data[SELECT_BITS-1:0] = select;
      REG_SYM_CONFIG: begin
        if (!select_valid()) return 1'b1;
        data[CONFIG_MODE_LSB+:SYM_MODE_BITS] = channels[select[6:5]][select[4:0]].mode;
        data[CONFIG_SHORT_BIT] = channels[select[6:5]][select[4:0]].short_dumps;
        data[CONFIG_SHIFT_LSB+:SYM_SHIFT_BITS] = channels[select[6:5]][select[4:0]].shift;
      end
      REG_SYM_STATUS: begin
        if (!select_valid()) return 1'b1;
        data[STATUS_BITS-1:0] = status(select[6:5], select[4:0]);
      end
      default: begin
        if (is_counter(address)) begin
          data = counters[(address-REG_SYM_COUNTER_BASE)>>2];
          return 1'b0;
        end
        return 1'b1;
      end
    endcase
    return 1'b0;
  endfunction

  // GENERATION EVENTS
  function void event_in(int band, int channel, bit [3:0] generation);
    if (channel < ML_CHANNELS) current_generation[band][channel] = generation;
  endfunction

  // RECORDS
  function ml_sym_record_t header(bit [3:0] kind, int band, int channel, bit [3:0] generation);
    ml_sym_record_t r = '0;
    r[REC_TYPE_LSB+:4] = kind;
    r[REC_BAND_LSB+:2] = band[1:0];
    r[REC_CHANNEL_LSB+:5] = channel[4:0];
    r[REC_GENERATION_LSB+:4] = generation;
    return r;
  endfunction

  function void discard_bits(ml_sym_channel ch);
    ch.buffer.delete();
    ch.unconfirmed = 0;
  endfunction

  function void append_bit(ml_sym_channel ch, int band, int channel, bit value, bit [1:0] source,
                           bit [15:0] epoch, int span, bit confirmed = 1'b1);
    if (ch.buffer.size() == 0) ch.record_epoch = epoch + 16'd1 - 16'(span);
    ch.buffer.push_back(value);
    if (!confirmed) ch.unconfirmed++;
    if (ch.buffer.size() == SYM_RECORD_BITS) begin
      ml_sym_record_t r = header(REC_DECODED, band, channel, ch.generation);
      r[DECODED_EPOCH_LSB+:16] = ch.record_epoch;
      r[DECODED_COUNT_LSB+:9]  = 9'(SYM_RECORD_BITS);
      r[DECODED_SOURCE_LSB+:2] = source;
      r[DECODED_UNCONFIRMED_LSB+:SYM_UNCONFIRMED_BITS] = SYM_UNCONFIRMED_BITS'(ch.unconfirmed);
      foreach (ch.buffer[i]) r[DECODED_BITS_LSB+i] = ch.buffer[i];
      records.push_back(r);
      count(SYM_COUNT_RECORDS);
      discard_bits(ch);
    end
  endfunction

  // VITERBI
  static function bit parity7(bit [6:0] x);
    return ^x;
  endfunction

  function void decoder_step(ml_sym_channel ch, int band, int channel, bit sign1, int a1, bit sign2,
                             int a2, bit [15:0] epoch, int values_per_symbol);
    int next_metric[VIT_STATES];
    bit [VIT_STATES-1:0] decision;
    int low;
    int steps_before = ch.steps;
    int norm_used = ch.steps == 0 ? 0 : ch.norm;
    bit [1:0] old_message;

    for (int t = 0; t < VIT_STATES; t++) begin
      int candidate[2];
      for (int x = 0; x < 2; x++) begin
        int p = 2 * (t % 32) + x;
        bit [6:0] r = 7'(64 * (t >> 5) + p);
        int branch = (parity7(r & g1) != sign1 ? a1 : 0) + (parity7(r & g2) != sign2 ? a2 : 0);
        candidate[x] = (ch.steps == 0 ? 0 : ch.metric[p]) + branch;
      end
      decision[t] = candidate[1] < candidate[0];
      next_metric[t] = (decision[t] ? candidate[1] : candidate[0]) - norm_used;
    end
    low = next_metric[0];
    ch.best = 0;
    for (int t = 1; t < VIT_STATES; t++) begin
      if (next_metric[t] < low) begin
        low = next_metric[t];
        ch.best = t;
      end
    end
    foreach (next_metric[t]) ch.metric[t] = next_metric[t];
    ch.norm = low;
    ch.decisions[ch.pointer] = decision;
    ch.pointer = (ch.pointer + 1) % VIT_DEPTH;
    ch.growth += norm_used;
    ch.magnitude += a1 + a2;
    ch.window = (ch.window + 1) % 256;
    if (ch.steps < VIT_TRACE_MOVES) ch.steps++;
    count(SYM_COUNT_STEPS);

    // traceback
    if (steps_before == VIT_TRACE_MOVES) begin
      int t = ch.best;
      for (int k = 0; k < VIT_TRACE_MOVES; k++) begin
        int index = (ch.pointer - 1 - k + 2 * VIT_DEPTH) % VIT_DEPTH;
        t = 2 * (t % 32) + ch.decisions[index][t];
      end
      if (ch.message != SYM_MESSAGE_UNCODED)
        append_bit(ch, band, channel, t >> 5, SYM_SOURCE_VITERBI, epoch, 64 * values_per_symbol,
                   1'b0);
    end

    // message window
    if (ch.window == message_steps % 256) begin
      ml_sym_record_t r;
      int window_length = message_steps % 256 == 0 ? 256 : message_steps % 256;
      bit pass = (ch.growth << coded_shift) < ch.magnitude &&
          ch.magnitude >= message_level * window_length;
      old_message = ch.message;
      if (pass) begin
        ch.message = SYM_MESSAGE_CODED;
        ch.fail = 1'b0;
        ch.unconfirmed = 0;
      end else begin
        ch.pair = !ch.pair;
        ch.slot = 1'b1;
        ch.held_sign = sign2;
        ch.held_magnitude = a2;
        ch.steps = 0;
        discard_bits(ch);
        if (ch.fail) ch.message = SYM_MESSAGE_UNCODED;
        ch.fail = 1'b1;
      end
      r = header(REC_DETECTION, band, channel, ch.generation);
      r[DETECTION_KIND_LSB+:2] = SYM_DETECTION_MESSAGE;
      r[DETECTION_RESULT_LSB+:2] = ch.message;
      r[DETECTION_PAIR_BIT] = ch.pair;
      r[DETECTION_PASS_BIT] = pass;
      r[DETECTION_EPOCH_LSB+:16] = epoch;
      r[DETECTION_FIRST_LSB+:32] = ch.growth;
      r[DETECTION_SECOND_LSB+:32] = ch.magnitude;
      records.push_back(r);
      count(SYM_COUNT_RECORDS);
      if (ch.message != old_message) begin
        irq_count[SYM_IRQ_DETECTION]++;
        discard_bits(ch);
      end
      ch.window = 0;
      ch.growth = 0;
      ch.magnitude = 0;
    end
  endfunction

  // SYMBOLS
  function void symbol(ml_sym_channel ch, int band, int channel, int symbol_sum, bit [15:0] epoch,
                       int values_per_symbol);
    bit sign = symbol_sum < 0;
    int size = symbol_sum < 0 ? -symbol_sum : symbol_sum;
    int a = size >> ch.shift;
    if (a > SYM_MAGNITUDE_MAX) a = SYM_MAGNITUDE_MAX;
    if (ch.message == SYM_MESSAGE_UNCODED)
      append_bit(ch, band, channel, sign, SYM_SOURCE_SIGNS, epoch, values_per_symbol);
    if (!ch.slot) begin
      ch.slot = 1'b1;
      ch.held_sign = sign;
      ch.held_magnitude = a;
    end else begin
      ch.slot = 1'b0;
      decoder_step(ch, band, channel, ch.held_sign, ch.held_magnitude, sign, a, epoch,
                   values_per_symbol);
    end
  endfunction

  function bit secondary_match(ml_sym_channel ch);
    bit same = 1'b1;
    bit opposite = 1'b1;
    if (ch.signs.size() < SYM_SECONDARY_CHIPS) return 1'b0;
    for (int k = 0; k < SYM_SECONDARY_CHIPS; k++) begin
      bit s = ch.signs[ch.signs.size()-SYM_SECONDARY_CHIPS+k];
      if (s != secondary[k]) same = 1'b0;
      if (s == secondary[k]) opposite = 1'b0;
    end
    return same || opposite;
  endfunction

  function void place(ml_sym_channel ch, int band, int channel, int value, bit zero,
                      bit [15:0] epoch);
    bit sign = value < 0;
    ch.expected = epoch + 16'd1;
    count(zero ? SYM_COUNT_ERASED : SYM_COUNT_ACCEPTED);
    case (ch.state_mode)
      SYM_MODE_CA: begin
        if (!ch.state_short) begin
          append_bit(ch, band, channel, sign, SYM_SOURCE_CA, epoch, 1);
        end else begin
          if (!ch.sync && !zero) begin
            if (ch.previous_valid && sign != ch.previous_sign) begin
              if (ch.transitions[ch.phase] < SYM_BIN_MAX) ch.transitions[ch.phase]++;
              if (ch.transitions[ch.phase] >= (sync_threshold == 0 ? 1 : sync_threshold)) begin
                ch.sync  = 1'b1;
                ch.phase = 0;
                irq_count[SYM_IRQ_SYNC]++;
              end
            end
            ch.previous_sign  = sign;
            ch.previous_valid = 1'b1;
          end
          if (ch.sync) begin
            ch.sum = ch.phase == 0 ? value : ch.sum + value;
            if (ch.phase == SYM_BIT_VALUES - 1)
              append_bit(ch, band, channel, ch.sum < 0, SYM_SOURCE_CA, epoch, SYM_BIT_VALUES);
          end
          ch.phase = (ch.phase + 1) % SYM_BIT_VALUES;
        end
      end
      SYM_MODE_CM: symbol(ch, band, channel, value, epoch, 1);
      SYM_MODE_L5: begin
        if (!ch.state_short) begin
          symbol(ch, band, channel, value, epoch, 1);
        end else if (!ch.sync) begin
          bit matched;
          if (zero) ch.signs.delete();
          else begin
            ch.signs.push_back(sign);
            if (ch.signs.size() > SYM_SECONDARY_CHIPS) void'(ch.signs.pop_front());
          end
          matched = !zero && secondary_match(ch);
          if (matched) begin
            ch.match = (ch.match >= 1 && ch.phase == SYM_L5_VALUES - 1) ? ch.match + 1 : 1;
            ch.phase = 0;
            if (ch.match == SYM_SECONDARY_CONFIRM) begin
              ch.sync = 1'b1;
              irq_count[SYM_IRQ_SYNC]++;
            end
          end else begin
            if (ch.match >= 1 && ch.phase == SYM_L5_VALUES - 1) ch.match = 0;
            ch.phase = (ch.phase + 1) % SYM_L5_VALUES;
          end
        end else begin
          int term = secondary[ch.phase] ? -value : value;
          ch.sum = ch.phase == 0 ? term : ch.sum + term;
          if (ch.phase == SYM_L5_VALUES - 1)
            symbol(ch, band, channel, ch.sum, epoch, SYM_L5_VALUES);
          ch.phase = (ch.phase + 1) % SYM_L5_VALUES;
        end
      end
      default: begin
      end
    endcase
  endfunction

  function void power(ml_sym_channel ch, int band, int channel, bit [1:0] kind, int value,
                      bit [15:0] epoch);
    count(SYM_COUNT_ACCEPTED);
    if (kind == SOFT_KIND_DATA_POWER) begin
      ch.power_data += value;
    end else begin
      ch.power_pilot += value;
      ch.power_count = (ch.power_count + 1) % 256;
      if (ch.power_count == power_dumps % 256) begin
        ml_sym_record_t r;
        bit [1:0] result = ch.power_pilot > 2 * ch.power_data ? SYM_L2_CA :
            ch.power_data > 2 * ch.power_pilot ? SYM_L2_L2C : SYM_L2_UNDECIDED;
        r = header(REC_DETECTION, band, channel, ch.generation);
        r[DETECTION_KIND_LSB+:2] = SYM_DETECTION_L2;
        r[DETECTION_RESULT_LSB+:2] = result;
        r[DETECTION_EPOCH_LSB+:16] = epoch;
        r[DETECTION_FIRST_LSB+:32] = 32'(ch.power_data);
        r[DETECTION_SECOND_LSB+:32] = 32'(ch.power_pilot);
        records.push_back(r);
        count(SYM_COUNT_RECORDS);
        if (result != ch.l2_result) irq_count[SYM_IRQ_DETECTION]++;
        ch.l2_result   = result;
        ch.power_data  = 0;
        ch.power_pilot = 0;
        ch.power_count = 0;
      end
    end
  endfunction

  // SOFT VALUES
  function void soft_in(bit [SOFT_BITS-1:0] data);
    int value = int'(signed'(data[SOFT_VALUE_LSB+:16]));
    int power_value = int'(data[SOFT_VALUE_LSB+:16]);
    bit [15:0] epoch = data[SOFT_EPOCH_LSB+:16];
    bit [3:0] generation = data[SOFT_GENERATION_LSB+:4];
    int channel = data[SOFT_CHANNEL_LSB+:5];
    int band = data[SOFT_BAND_LSB+:2];
    bit [1:0] kind = data[SOFT_KIND_LSB+:2];
    ml_sym_channel ch;
    bit uses_kind;

    if (band == 3 || channel >= ML_CHANNELS) begin
      count(SYM_COUNT_IGNORED);
      return;
    end
    if (generation != current_generation[band][channel]) begin
      count(SYM_COUNT_STALE);
      stale_events++;
      return;
    end
    ch = channels[band][channel];
    uses_kind = ch.mode == SYM_MODE_DETECT ?
        kind == SOFT_KIND_DATA_POWER || kind == SOFT_KIND_PILOT_POWER : kind == SOFT_KIND_PROMPT;
    if (ch.mode == SYM_MODE_OFF || !uses_kind) begin
      count(SYM_COUNT_IGNORED);
      return;
    end

    // state of another generation or configuration
    if (!ch.started || ch.generation != generation || ch.state_mode != ch.mode ||
        ch.state_short != ch.short_dumps) begin
      if (ch.started && ch.generation != generation) begin
        count(SYM_COUNT_STALE);
        stale_events++;
      end
      ch.clear();
      ch.generation  = generation;
      ch.state_mode  = ch.mode;
      ch.state_short = ch.short_dumps;
    end

    if (ch.mode == SYM_MODE_DETECT) begin
      ch.started = 1'b1;
      power(ch, band, channel, kind, power_value, epoch);
      return;
    end

    // placement by epoch
    if (!ch.started) begin
      ch.started = 1'b1;
    end else begin
      bit [15:0] distance = epoch - ch.expected;
      if (distance >= 16'h8000) begin
        count(SYM_COUNT_LATE);
        return;
      end
      if (distance > SYM_GAP_MAX) begin
        count(SYM_COUNT_RESYNCS);
        ch.clear();
        ch.started = 1'b1;
      end else begin
        for (int k = 0; k < int'(distance); k++) place(ch, band, channel, 0, 1'b1, ch.expected);
      end
    end
    place(ch, band, channel, value, 1'b0, epoch);
  endfunction

endclass
