class ml_code_table;
  bit [31:0] words[TABLE_WORDS];
  bit [TABLE_INDEX_BITS-1:0] index;

  // LEGENDRE SEQUENCE
  // L(0) = 0, and L(k) = 1 when k is a nonzero square modulo the prime n.
  static function void legendre(int n, output bit symbols[]);
    symbols = new[n];
    for (int k = 1; k <= (n - 1) / 2; k++) begin
      longint square = longint'(k) * longint'(k);
      int residue = int'(square % longint'(n));
      symbols[residue] = 1'b1;
    end
  endfunction

  function bit table_bit(int k);
    return words[k>>5][k&31];
  endfunction

  function void set_bit(int k, bit value);
    words[k>>5][k&31] = value;
  endfunction

  // Contents firmware loads for length n, the 64 bits past n repeating bits 0 to 63
  static function void load_words(int n, ref bit [31:0] image[TABLE_WORDS]);
    bit symbols[];
    legendre(n, symbols);
    foreach (image[i]) image[i] = '0;
    for (int k = 0; k < n + WEIL_EXTENSION; k++) image[k>>5][k&31] = symbols[k%n];
  endfunction

  function void load_legendre(int n);
    load_words(n, words);
  endfunction

  // CHIPS OF A WEIL ARM
  // Chip t of the arm with Weil index w and insertion index p, 1 for a -1 chip
  function bit weil_chip(ml_profile profile, int w, int p, int t);
    int n = int'(profile.weil_length);
    int u;
    if (t >= p - 1 && t <= p + 5) return profile.pad[t-(p-1)];
    u = t < p - 1 ? t : t - WEIL_PAD_CHIPS;
    if (n == 0) return 1'b0;
    u = (u % n + n) % n;
    return table_bit(u) ^ table_bit((u + w) % n);
  endfunction

  // TABLE PAGE
  // busy is the state of the band's Weil channels at the access. Returns 1
  // for an OKAY response and 0 for SLVERR.
  function bit access(bit write, bit [15:0] offset, bit [31:0] write_data, bit busy,
                      output bit [31:0] read_data);
    read_data = '0;
    case (offset)
      TABLE_INDEX_OFFSET: begin
        if (write) index = write_data[TABLE_INDEX_BITS-1:0];
        else read_data = 32'(index);
      end
      TABLE_DATA_OFFSET: begin
        if (write) begin
          if (busy) return 1'b0;
          words[index] = write_data;
        end else begin
          read_data = words[index];
        end
        index = index + 1'b1;
      end
      TABLE_STATUS_OFFSET: if (!write) read_data[TABLE_BUSY_BIT] = busy;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction
endclass
