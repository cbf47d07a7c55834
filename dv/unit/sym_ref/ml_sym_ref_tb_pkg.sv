package ml_sym_ref_tb_pkg;

  `include "ml_sym_ref.svh"

  typedef struct {
    int band;
    int channel;
    int kind;
    int value;
    int epoch;
    bit stale;
  } soft_item_t;

  function automatic int clamp16(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  // Roughly Gaussian noise of the given standard deviation
  function automatic int noise(int sigma);
    int sum = 0;
    if (sigma == 0) return 0;
    for (int i = 0; i < 4; i++) sum += int'($urandom_range(2000)) - 1000;
    return (sum * sigma) / 1155;
  endfunction

  function automatic bit chance(int percent_tenths);
    return $urandom_range(999) < percent_tenths;
  endfunction

  // One channel of the loop processor's soft values
  class sym_stream;
    int band;
    int channel;
    int mode;
    bit short_dumps;
    int shift;
    int period;  // ms a value
    int epoch;
    int amplitude;
    int sigma;

    // impairments, in tenths of a percent a value
    int lost_rate;
    int jump_rate;
    int repeat_rate;
    int stale_rate;
    int flip_rate;

    // C/A bits
    int bit_offset;
    bit data_bits[$];
    int first_edge_epoch;

    // coded symbols
    bit coded;
    int g1;
    int g2;
    int encoder_state;
    bit symbols[$];
    bit message_bits[$];
    int secondary;
    int chip;
    bit current_symbol;
    int weak_period;  // symbols, 0 for none
    int weak_amplitude;
    int symbol_count;

    // L2 detection powers
    int data_power;
    int pilot_power;
    int power_sigma;
    bit next_pilot;

    int values_sent;

    function new(int band_in, int channel_in, int mode_in, bit short_in);
      band = band_in;
      channel = channel_in;
      mode = mode_in;
      short_dumps = short_in;
      shift = 8;
      case (mode)
        1: period = short_dumps ? 1 : 20;
        2: period = 20;
        3: period = short_dumps ? 1 : 10;
        5: period = 10;
        default: period = 1;
      endcase
      epoch = $urandom_range(65535);
      amplitude = 1500;
      sigma = 600;
      lost_rate = 0;
      jump_rate = 0;
      repeat_rate = 0;
      stale_rate = 0;
      flip_rate = 0;
      bit_offset = $urandom_range(19);
      first_edge_epoch = (epoch + bit_offset) & 16'hFFFF;
      coded = 1;
      g1 = 7'h79;
      g2 = 7'h5B;
      encoder_state = 0;
      secondary = 0;
      chip = 0;
      data_power = 1000;
      pilot_power = 1000;
      power_sigma = 100;
      next_pilot = 0;
      values_sent = 0;
      weak_period = 0;
      weak_amplitude = 0;
      symbol_count = 0;
    endfunction

    function int config_word();
      return mode | (int'(short_dumps) << 3) | (shift << 4);
    endfunction

    function bit next_code_symbol();
      if (symbols.size() == 0) begin
        bit u = $urandom_range(1);
        int r = 64 * u + encoder_state;
        message_bits.push_back(u);
        if (coded) begin
          symbols.push_back(^(r & g1));
          symbols.push_back(^(r & g2));
        end else begin
          symbols.push_back($urandom_range(1));
          symbols.push_back($urandom_range(1));
        end
        encoder_state = r >> 1;
      end
      return symbols.pop_front();
    endfunction

    // Symbol 0 and every weak_period-th symbol after it are weak.
    function int symbol_amplitude();
      bit faint = weak_period > 0 && symbol_count % weak_period == 0;
      symbol_count++;
      return faint ? weak_amplitude : amplitude;
    endfunction

    // Signed value for the current epoch, before impairments
    function int clean_value();
      case (mode)
        1: begin
          bit value_bit;
          if (!short_dumps) value_bit = $urandom_range(1);
          else begin
            int position = (epoch - first_edge_epoch) & 16'hFFFF;
            int bit_index = position / 20;
            if (position >= 32768) bit_index = 0;
            while (data_bits.size() <= bit_index) data_bits.push_back($urandom_range(1));
            value_bit = data_bits[bit_index];
          end
          return value_bit ? -amplitude : amplitude;
        end
        2: return next_code_symbol() ? -symbol_amplitude() : symbol_amplitude();
        3:
        if (!short_dumps) return next_code_symbol() ? -symbol_amplitude() : symbol_amplitude();
        else begin
          if (chip == 0) current_symbol = next_code_symbol();
          begin
            bit negative = current_symbol ^ secondary[chip];
            chip = (chip + 1) % 10;
            return negative ? -amplitude : amplitude;
          end
        end
        5: return $urandom_range(1) != 0 ? -amplitude : amplitude;
        default: return 0;
      endcase
    endfunction

    // Values of one ms tick, lost ones left out
    function void tick(int ms, ref soft_item_t items[$]);
      soft_item_t item;
      if (ms % period != 0) return;
      item.band = band;
      item.channel = channel;
      item.stale = chance(stale_rate);
      if (mode == 4) begin
        item.kind  = next_pilot ? 2 : 1;
        item.value = (next_pilot ? pilot_power : data_power) + noise(power_sigma);
        if (item.value < 0) item.value = 0;
        if (item.value > 65535) item.value = 65535;
        item.epoch = epoch;
        if (next_pilot) epoch = (epoch + 1) & 16'hFFFF;
        next_pilot = !next_pilot;
        items.push_back(item);
        values_sent++;
        return;
      end
      item.kind  = 0;
      item.value = clean_value();
      if (chance(flip_rate)) item.value = -item.value;
      item.value = clamp16(item.value + noise(sigma));
      item.epoch = epoch;
      if (chance(repeat_rate)) begin
        soft_item_t late = item;
        late.epoch = (epoch - 1 - $urandom_range(3)) & 16'hFFFF;
        items.push_back(late);
      end
      if (chance(jump_rate)) begin
        int skip = 9 + $urandom_range(300);
        epoch = (epoch + skip) & 16'hFFFF;
        item.epoch = epoch;
      end
      epoch = (epoch + 1) & 16'hFFFF;
      if (chance(lost_rate)) return;
      items.push_back(item);
      values_sent++;
    endfunction
  endclass

endpackage
