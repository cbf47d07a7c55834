// Directed Weil-mode test of the L1 engine against a model written here from the specification.
module ml_corr_weil_tb;

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_cmd.vh"
  `include "ml_profile.vh"
  /* verilator lint_off WIDTHEXPAND */
  `include "ml_regs.vh"
  /* verilator lint_on WIDTHEXPAND */

  localparam int Samples = ML_BLOCK_SAMPLES;
  localparam int Lanes = ML_CORRELATORS;
  localparam int LoadFirstCycle = 2;  // as the sequencer: loads two cycles after each read
  localparam int SampleFirstCycle = 22;
  localparam int TableWords = 512;
  localparam int MaxLength = 16_320;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // ENGINE PORT
  logic eng_slot_start;
  logic [4:0] eng_channel;
  logic [31:0] eng_block;
  logic [3:0] eng_generation;
  logic eng_activate;
  logic eng_pending;
  logic eng_replaced;
  logic eng_overrun;
  logic eng_load_valid;
  logic [3:0] eng_load_index;
  logic [127:0] eng_load_data;
  logic eng_sample_valid;
  logic [7:0] eng_sample_data;
  logic [8:0] eng_sample_index;
  logic eng_sample_last;
  logic eng_drained;
  logic eng_store_request;
  logic [3:0] eng_store_index;
  logic [127:0] eng_store_data;
  logic eng_promoted;
  logic dump_valid;
  logic [1:0] dump_beat;
  logic [127:0] dump_data;
  logic dump_raw_log;
  logic capture_valid;
  logic [4:0] capture_channel;
  logic [3:0] capture_generation;
  logic [127:0] capture_data;
  logic [ML_PROFILES*PBUS_BITS-1:0] profile_bus;
  logic table_reg_request;
  logic ureg_write;
  logic [ML_AXIL_ADDR_BITS-1:0] ureg_address;
  logic [31:0] ureg_write_data;
  logic table_reg_done;
  logic table_reg_error;
  logic [31:0] table_reg_read_data;
  logic table_busy;

  ml_corr #(
      .BAND (ML_BAND_L1),
      .TABLE(1)
  ) u_corr (
      .clk                (clk),
      .rst_n              (rst_n),
      .profile_bus        (profile_bus),
      .eng_slot_start     (eng_slot_start),
      .eng_channel        (eng_channel),
      .eng_block          (eng_block),
      .eng_generation     (eng_generation),
      .eng_activate       (eng_activate),
      .eng_pending        (eng_pending),
      .eng_replaced       (eng_replaced),
      .eng_overrun        (eng_overrun),
      .eng_load_valid     (eng_load_valid),
      .eng_load_index     (eng_load_index),
      .eng_load_data      (eng_load_data),
      .eng_sample_valid   (eng_sample_valid),
      .eng_sample_data    (eng_sample_data),
      .eng_sample_index   (eng_sample_index),
      .eng_sample_last    (eng_sample_last),
      .eng_drained        (eng_drained),
      .eng_store_request  (eng_store_request),
      .eng_store_index    (eng_store_index),
      .eng_store_data     (eng_store_data),
      .eng_promoted       (eng_promoted),
      .dump_valid         (dump_valid),
      .dump_beat          (dump_beat),
      .dump_data          (dump_data),
      .dump_raw_log       (dump_raw_log),
      .latch_armed        (1'b0),
      .latch_block        ('0),
      .latch_position     ('0),
      .capture_valid      (capture_valid),
      .capture_channel    (capture_channel),
      .capture_generation (capture_generation),
      .capture_data       (capture_data),
      .table_reg_request  (table_reg_request),
      .ureg_write         (ureg_write),
      .ureg_address       (ureg_address),
      .ureg_write_data    (ureg_write_data),
      .table_reg_done     (table_reg_done),
      .table_reg_error    (table_reg_error),
      .table_reg_read_data(table_reg_read_data),
      .table_busy         (table_busy)
  );

  int errors = 0;
  int checks = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 200) $display("ERROR %0t: %s", $time, text);
  endfunction

  // CHANNEL MODEL
  // The window is kept as code index, slot, sign and chip of each entry.
  typedef struct {
    int w;
    int p;
  } arm_t;

  typedef struct {
    int t;
    int slot;
    int sign[2];   // +1, -1 or 0
    bit chip[2];
    bit ms_start;
  } entry_t;

  typedef struct {
    arm_t arm[2];
    bit [1:0] modulation[2];
    bit [32:0] tmboc;
    bit [1:0] overlay_select;
    int overlay_length;
    bit [10:0] overlay_init[2];
    bit [10:0] overlay_taps[2];
    bit [10:0] overlay[2];
    int overlay_count;
    entry_t window[5];
    int offset[Lanes];
    bit lane_arm[Lanes];
    bit boc11_only[Lanes];
    bit [31:0] fraction;
    bit [31:0] chip_count;
    bit [31:0] code_rate;
    bit [31:0] dither;
    int dither_shift;
    int ms_chip;
    longint acc_i[Lanes];
    longint acc_q[Lanes];
  } channel_t;

  class weil_reference;
    // LEGENDRE SEQUENCE AND WEIL CHIPS
    // Computed from the definitions: L(k) = 1 when k is a nonzero square mod N.
    bit legendre[MaxLength];

    function void make_legendre(int length);
      for (int k = 0; k < length; k++) legendre[k] = 1'b0;
      for (longint x = 1; x < longint'(length); x++) legendre[int'((x*x)%longint'(length))] = 1'b1;
    endfunction


    int length;  // N
    bit [6:0] pad;

    function bit weil_chip(arm_t arm, int t);
      int u;
      if (t >= arm.p - 1 && t <= arm.p + 5) return pad[t-(arm.p-1)];
      u = t < arm.p - 1 ? t : t - 7;
      return legendre[u] ^ legendre[(u+arm.w)%length];
    endfunction

    // CHANNEL MODEL

    int coverage_q[3][256];  // BOC(1,1), BOC(6,1) slot, BOC(1,1)-only on TMBOC

    function int chip_sign(bit chip);
      return chip ? -1 : 1;
    endfunction

    function int subcarrier(channel_t ch, int lane, int entry, int q);
      bit [1:0] modulation = ch.modulation[ch.lane_arm[lane]];
      int boc11 = q >= 128 ? -1 : 1;
      int boc61 = ((3 * q) / 64) % 2 == 1 ? -1 : 1;
      if (modulation == MOD_BOC11) begin
        coverage_q[0][q]++;
        return boc11;
      end
      if (modulation == MOD_TMBOC) begin
        if (ch.tmboc[ch.window[entry].slot] && !ch.boc11_only[lane]) begin
          coverage_q[1][q]++;
          return boc61;
        end
        coverage_q[2][q]++;
        return boc11;
      end
      return 1;
    endfunction

    // The overlay steps at each chip 0 before its sign is formed.
    function void overlay_clock(ref channel_t ch);
      if (ch.overlay_length != 0 && ch.overlay_count + 1 == ch.overlay_length) begin
        ch.overlay = ch.overlay_init;
        ch.overlay_count = 0;
      end else begin
        for (int a = 0; a < 2; a++)
        ch.overlay[a] = (ch.overlay[a] >> 1) ^ (ch.overlay[a][0] ? ch.overlay_taps[a] : 11'd0);
        ch.overlay_count = (ch.overlay_count + 1) % 2048;
      end
    endfunction

    bit entry_due;
    bit [10:0] entry_state[2];
    int entry_count;
    bit entry_installed;

    function void produce(ref channel_t ch);
      entry_t e;
      e.t = (ch.window[4].t + 1) % (length + 7);
      e.slot = (ch.window[4].slot + 1) % 33;
      e.ms_start = ch.ms_chip == 0;
      ch.ms_chip = (ch.ms_chip + 1) % 1023;
      if (e.t == 0) begin
        if (entry_due) begin
          ch.overlay = entry_state;
          ch.overlay_count = entry_count;
          entry_due = 1'b0;
          entry_installed = 1'b1;
        end else begin
          overlay_clock(ch);
        end
      end
      for (int a = 0; a < 2; a++) begin
        e.chip[a] = weil_chip(ch.arm[a], e.t);
        e.sign[a] = 1;
      end
      if (^({ch.overlay[1][0], ch.overlay[0][0]} & ch.overlay_select)) e.sign[1] = -1;
      for (int k = 0; k < 4; k++) ch.window[k] = ch.window[k+1];
      ch.window[4] = e;
    endfunction

    function void model_sample(ref channel_t ch, bit [7:0] sample);
      int level_i = int'($signed(sample[7:4]));
      int level_q = int'($signed(sample[3:0]));
      int wiped_i = 2 * level_i + level_q;
      int wiped_q = 2 * level_q - level_i;
      int f = int'(ch.fraction[31:24]);
      int d = 0;
      bit [32:0] sum;
      ch.dither = ch.dither ^ (ch.dither << 13);
      ch.dither = ch.dither ^ (ch.dither >> 17);
      ch.dither = ch.dither ^ (ch.dither << 5);
      if (ch.dither_shift != 0)
        d = 2 * (int'(ch.dither[31:24]) >> (9 - ch.dither_shift)) -
            ((1 << (ch.dither_shift - 1)) - 1);
      for (int lane = 0; lane < Lanes; lane++) begin
        int p = f + ch.offset[lane] + d;
        int chip = p >= 0 ? p / 256 : -((-p + 255) / 256);
        int entry = (chip < -2 ? -2 : (chip > 2 ? 2 : chip)) + 2;
        int q = p & 255;
        int arm = int'(ch.lane_arm[lane]);
        int reference = ch.window[entry].sign[arm] * chip_sign(ch.window[entry].chip[arm]);
        reference *= subcarrier(ch, lane, entry, q);
        ch.acc_i[lane] += reference * wiped_i;
        ch.acc_q[lane] += reference * wiped_q;
      end
      sum = {1'b0, ch.fraction} + {1'b0, ch.code_rate};
      ch.fraction = sum[31:0];
      if (sum[32]) begin
        ch.chip_count++;
        produce(ch);
      end
    endfunction

    // CHANNEL SETUP
    function channel_t new_channel(int t, int slot, arm_t data, arm_t pilot, bit [31:0] rate);
      channel_t ch;
      ch.arm[0] = data;
      ch.arm[1] = pilot;
      ch.modulation[0] = MOD_BOC11;
      ch.modulation[1] = MOD_TMBOC;
      ch.tmboc = 33'({$urandom, $urandom}) | 33'h0_2000_0051;
      ch.overlay_select = 2'b00;
      ch.overlay_length = 0;
      for (int a = 0; a < 2; a++) begin
        ch.overlay_init[a] = 11'($urandom) | 11'd1;
        ch.overlay_taps[a] = 11'($urandom) | 11'h401;
        ch.overlay[a] = ch.overlay_init[a];
      end
      ch.overlay_count = 0;
      for (int k = 0; k < 5; k++) begin
        ch.window[k].t = (t + k) % (length + 7);
        ch.window[k].slot = (slot + k) % 33;
        ch.window[k].ms_start = 1'b0;
        for (int a = 0; a < 2; a++) begin
          int pick = $urandom_range(2);
          ch.window[k].sign[a] = pick == 0 ? 1 : (pick == 1 ? -1 : 0);
          ch.window[k].chip[a] = weil_chip(ch.arm[a], ch.window[k].t);
        end
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        ch.offset[lane] = $urandom_range(1024) - 512;
        ch.lane_arm[lane] = 1'(lane % 2);
        ch.boc11_only[lane] = (lane % 2 == 1) && ($urandom_range(1) == 1);
        ch.acc_i[lane] = 0;
        ch.acc_q[lane] = 0;
      end
      ch.fraction = $urandom;
      ch.chip_count = $urandom;
      ch.code_rate = rate;
      ch.dither = $urandom | 1;
      ch.dither_shift = $urandom_range(8);
      ch.ms_chip = $urandom_range(1022);
      return ch;
    endfunction

    function arm_t arm_at(int p);
      arm_t arm;
      // The 13-bit field holds w up to 8,191.
      arm.w = $urandom_range(length - 1 < 8191 ? length - 1 : 8191, 1);
      arm.p = p;
      return arm;
    endfunction

    function bit [PBUS_BITS-1:0] profile(channel_t ch);
      bit [PBUS_BITS-1:0] bus = '0;
      bus[PBUS_ARM_SLOTS0_LSB+:2] = 2'b11;
      bus[PBUS_ARM_SLOTS1_LSB+:2] = 2'b11;
      bus[PBUS_MS_CHIPS_LSB+:14] = 14'd1023;
      bus[PBUS_PERIOD_MS_LSB+:5] = 5'd10;
      bus[PBUS_WEIL_ARMS_LSB+:2] = 2'b11;
      bus[PBUS_MOD0_LSB+:2] = ch.modulation[0];
      bus[PBUS_MOD1_LSB+:2] = ch.modulation[1];
      bus[PBUS_OVERLAY_LSB+:2] = ch.overlay_select;
      bus[PBUS_PAD_LSB+:7] = pad;
      bus[PBUS_WEIL_LENGTH_LSB+:14] = 14'(length);
      bus[PBUS_TMBOC_LSB+:33] = ch.tmboc;
      bus[PBUS_OVERLAY_LENGTH_LSB+:11] = 11'(ch.overlay_length);
      return bus;
    endfunction


  endclass

  weil_reference reference = new();

  // TABLE PAGE
  task automatic page_access(input bit write, input bit [7:0] offset, input bit [31:0] data,
                             output bit error, output bit [31:0] read_data);
    int waited;
    @(posedge clk);
    table_reg_request <= 1'b1;
    ureg_write <= write;
    ureg_address <= ML_AXIL_ADDR_BITS'(REG_TABLE_BASE) + ML_AXIL_ADDR_BITS'(offset);
    ureg_write_data <= data;
    @(posedge clk);
    table_reg_request <= 1'b0;
    ureg_write <= 1'b0;
    waited = 0;
    while (!table_reg_done && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (!table_reg_done) fail("table page access not answered");
    error = table_reg_error;
    read_data = table_reg_read_data;
  endtask

  task automatic load_table();
    bit error;
    bit [31:0] read_data;
    bit [31:0] words[TableWords];
    for (int j = 0; j < TableWords; j++) words[j] = '0;
    for (int k = 0; k < reference.length + WEIL_EXTENSION; k++)
      words[k/32][k%32] = reference.legendre[k%reference.length];
    page_access(1'b1, TABLE_INDEX_OFFSET[7:0], 0, error, read_data);
    for (int j = 0; j < TableWords; j++) begin
      page_access(1'b1, TABLE_DATA_OFFSET[7:0], words[j], error, read_data);
      if (error) fail($sformatf("table write %0d refused", j));
    end
    // The index wrapped to 0, so the reads start at word 0 again.
    for (int j = 0; j < TableWords; j += 37) begin
      page_access(1'b1, TABLE_INDEX_OFFSET[7:0], j, error, read_data);
      page_access(1'b0, TABLE_DATA_OFFSET[7:0], 0, error, read_data);
      checks++;
      if (error || read_data != words[j])
        fail($sformatf("table word %0d reads %h, written %h", j, read_data, words[j]));
    end
  endtask

  task automatic table_page_test();
    bit error;
    bit [31:0] read_data;
    bit [31:0] original;
    page_access(1'b1, TABLE_INDEX_OFFSET[7:0], 12, error, read_data);
    page_access(1'b0, TABLE_DATA_OFFSET[7:0], 0, error, original);
    page_access(1'b1, TABLE_INDEX_OFFSET[7:0], 12, error, read_data);
    table_busy <= 1'b1;
    page_access(1'b0, TABLE_STATUS_OFFSET[7:0], 0, error, read_data);
    checks++;
    if (error || read_data != 32'd1) fail($sformatf("status %h while busy", read_data));
    page_access(1'b1, TABLE_DATA_OFFSET[7:0], ~original, error, read_data);
    checks++;
    if (!error) fail("table write while busy was not refused");
    page_access(1'b0, TABLE_INDEX_OFFSET[7:0], 0, error, read_data);
    checks++;
    if (read_data != 32'd12) fail($sformatf("refused write moved the index to %0d", read_data));
    page_access(1'b0, TABLE_DATA_OFFSET[7:0], 0, error, read_data);
    checks++;
    if (error || read_data != original) fail("refused write changed the table");
    table_busy <= 1'b0;
    page_access(1'b0, TABLE_STATUS_OFFSET[7:0], 0, error, read_data);
    checks++;
    if (read_data != 32'd0) fail("status busy after the lock");
    page_access(1'b1, 8'h0C, 0, error, read_data);
    checks++;
    if (!error) fail("undefined table page offset accepted");
    page_access(1'b1, TABLE_INDEX_OFFSET[7:0], TableWords - 1, error, read_data);
    page_access(1'b0, TABLE_DATA_OFFSET[7:0], 0, error, read_data);
    page_access(1'b0, TABLE_INDEX_OFFSET[7:0], 0, error, read_data);
    checks++;
    if (read_data != 0) fail($sformatf("index after word 511 is %0d", read_data));
  endtask

  // CONTEXT WORDS
  function automatic bit [1:0] sign_code(int sign);
    return sign > 0 ? 2'b01 : (sign < 0 ? 2'b11 : 2'b00);
  endfunction

  function automatic bit [127:0] context_word(channel_t ch, int index, bit [31:0] pending_code,
                                              bit [15:0] pending_block, bit [1:0] move);
    bit [127:0] word = '0;
    case (index)
      CTX_W_CONFIG: begin
        word[CFG_DUMP_MS_LSB+:5] = 5'd20;
        word[CFG_DITHER_LSB+:4] = 4'(ch.dither_shift);
        word[32*CTX_LANE_INIT0+OVL_INIT_LSB+:11] = ch.overlay_init[0];
        word[32*CTX_LANE_INIT0+OVL_TAPS_LSB+:11] = ch.overlay_taps[0];
        word[32*CTX_LANE_INIT1+OVL_INIT_LSB+:11] = ch.overlay_init[1];
        word[32*CTX_LANE_INIT1+OVL_TAPS_LSB+:11] = ch.overlay_taps[1];
      end
      CTX_W_CORR: begin
        for (int lane = 0; lane < Lanes; lane++) begin
          word[lane*CORR_FIELD_BITS+CORR_OFFSET_LSB+:11] = 11'(ch.offset[lane]);
          word[lane*CORR_FIELD_BITS+CORR_ARM_BIT] = ch.lane_arm[lane];
          word[lane*CORR_FIELD_BITS+CORR_BOC11_BIT] = ch.boc11_only[lane];
        end
      end
      CTX_W_NCO_PENDING: begin
        word[WEIL_W_LSB+:13] = 13'(ch.arm[0].w);
        word[WEIL_P_LSB+:14] = 14'(ch.arm[0].p);
        word[64+:32] = pending_code;
        word[96+:16] = pending_block;
        word[96+NCO_MOVE_LSB+:2] = move;
      end
      CTX_W_PHASE: begin
        word[CTX_CODE_FRACTION_LSB+:32] = ch.fraction;
        word[CTX_CHIP_COUNT_LSB+:32] = ch.chip_count;
      end
      CTX_W_RATE: begin
        word[CTX_CODE_RATE_LSB+:32] = ch.code_rate;
        word[CTX_DITHER_STATE_LSB+:32] = ch.dither;
        for (int k = 0; k < 5; k++) begin
          word[CTX_WINDOW_LSB+5*k+WIN_ARM0_LSB+:2]  = sign_code(ch.window[k].sign[0]);
          word[CTX_WINDOW_LSB+5*k+WIN_ARM1_LSB+:2]  = sign_code(ch.window[k].sign[1]);
          word[CTX_WINDOW_LSB+5*k+WIN_MS_START_BIT] = ch.window[k].ms_start;
        end
      end
      CTX_W_CODE: begin
        word[CTX_OVERLAY0_LSB+:11] = ch.overlay[0];
        word[CTX_OVERLAY1_LSB+:11] = ch.overlay[1];
        word[CTX_WEIL_INDEX_LSB+:14] = 14'(ch.window[0].t);
        word[CTX_WEIL_SLOT_LSB+:6] = 6'(ch.window[0].slot);
        word[CTX_OVERLAY_COUNT_LSB+:11] = 11'(ch.overlay_count);
      end
      CTX_W_ACC0: begin
        for (int k = 0; k < 2; k++) begin
          word[54*k+:27] = 27'(ch.acc_i[k]);
          word[54*k+27+:27] = 27'(ch.acc_q[k]);
        end
        word[CTX_GEN_MS_CHIP_LSB+:14] = 14'(ch.ms_chip);
      end
      CTX_W_ACC1, CTX_W_ACC2, CTX_W_ACC3: begin
        for (int k = 0; k < 2; k++) begin
          word[54*k+:27] = 27'(ch.acc_i[2*(index-CTX_W_ACC0)+k]);
          word[54*k+27+:27] = 27'(ch.acc_q[2*(index-CTX_W_ACC0)+k]);
        end
        if (index == CTX_W_ACC2) word[CTX_EPOCH_COUNT_LSB+:16] = 16'd7;
      end
      CTX_W_WEIL: begin
        word[WEIL_W_LSB+:13] = 13'(ch.arm[1].w);
        word[WEIL_P_LSB+:14] = 14'(ch.arm[1].p);
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  // ONE SLOT
  // The loads and samples follow the sequencer's slot timeline, and the
  // stored words are checked against the model.
  task automatic run_slot(ref channel_t ch, input string name, input bit [31:0] pending_code = 0,
                          input bit pending = 0, input bit [1:0] move = 2'b00,
                          input bit cl_entry = 0);
    bit [7:0] samples[Samples];
    bit [127:0] stored[10];
    bit [31:0] rate_used;
    bit [31:0] rate_stored;
    channel_t start = ch;
    int produced;

    for (int n = 0; n < Samples; n++) begin
      bit [3:0] level_i;
      do level_i = 4'($urandom); while (level_i == 4'b1000);
      samples[n] = {level_i, 4'($urandom)};
    end

    rate_stored = pending ? pending_code : ch.code_rate;
    rate_used = rate_stored + (move == MOVE_AHEAD ? 32'h0040_0000 :
        (move == MOVE_BACK ? 32'hFFC0_0000 : 32'd0));

    // Model
    reference.entry_installed = 1'b0;
    ch.code_rate = rate_used;
    for (int n = 0; n < Samples; n++) reference.model_sample(ch, samples[n]);
    ch.code_rate = rate_stored;
    produced = int'(ch.chip_count - start.chip_count);

    // Engine
    profile_bus[0+:PBUS_BITS] <= reference.profile(start);
    @(posedge clk);
    eng_slot_start <= 1'b1;
    eng_channel <= 5'd5;
    eng_block <= 32'd100;
    eng_pending <= pending;
    for (int cycle = 0; cycle < SampleFirstCycle + Samples; cycle++) begin
      int load = cycle - (LoadFirstCycle - 1);
      @(posedge clk);
      eng_slot_start   <= 1'b0;
      eng_load_valid   <= 1'b0;
      eng_sample_valid <= 1'b0;
      eng_sample_last  <= 1'b0;
      if (cycle == 0 && cl_entry) begin
        bit [127:0] entry = '0;
        entry[CL_WORD_STATE_LSB+:11]  = reference.entry_state[0];
        entry[CL_WORD_COUNT_LSB+:11]  = 11'(reference.entry_count);
        entry[CL_WORD_EPOCH_LSB+:16]  = 16'd7;
        entry[CL_WORD_STATE1_LSB+:11] = reference.entry_state[1];
        eng_load_valid <= 1'b1;
        eng_load_index <= 4'(CTX_W_CL);
        eng_load_data  <= entry;
      end
      if (load >= 0 && load <= ML_CTX_WORDS) begin
        int index = load == 0 ? CTX_W_WEIL : load - 1;
        eng_load_valid <= 1'b1;
        eng_load_index <= 4'(index);
        eng_load_data  <= context_word(start, index, pending_code, 16'd100, move);
      end
      if (cycle >= SampleFirstCycle - 1 && cycle < SampleFirstCycle - 1 + Samples) begin
        int n = cycle - (SampleFirstCycle - 1);
        eng_sample_valid <= 1'b1;
        eng_sample_data  <= samples[n];
        eng_sample_index <= 9'(n);
        eng_sample_last  <= n == Samples - 1;
      end
    end
    @(posedge clk);
    eng_sample_valid <= 1'b0;
    eng_sample_last  <= 1'b0;
    while (!eng_drained) @(posedge clk);
    @(negedge clk);
    eng_store_request <= 1'b1;
    eng_store_index   <= 4'(CTX_FIRST_DYNAMIC);
    for (int w = CTX_FIRST_DYNAMIC; w < ML_CTX_WORDS; w++) begin
      @(negedge clk);
      stored[w] = eng_store_data;
      eng_store_request <= w + 1 < ML_CTX_WORDS;
      eng_store_index   <= 4'(w + 1);
    end

    // Checks
    checks++;
    if (stored[CTX_W_PHASE][CTX_CHIP_COUNT_LSB+:32] != ch.chip_count ||
        stored[CTX_W_PHASE][CTX_CODE_FRACTION_LSB+:32] != ch.fraction)
      fail($sformatf(
           "%s: chip count %0d fraction %h, model %0d %h",
           name,
           stored[CTX_W_PHASE][CTX_CHIP_COUNT_LSB+:32],
           stored[CTX_W_PHASE][CTX_CODE_FRACTION_LSB+:32],
           ch.chip_count,
           ch.fraction
           ));
    checks++;
    if (stored[CTX_W_RATE][CTX_CODE_RATE_LSB+:32] != rate_stored)
      fail($sformatf(
           "%s: stored code rate %h, model %h",
           name,
           stored[CTX_W_RATE][CTX_CODE_RATE_LSB+:32],
           rate_stored
           ));
    for (int k = 0; k < 5; k++) begin
      bit [4:0] seen = stored[CTX_W_RATE][CTX_WINDOW_LSB+5*k+:5];
      bit [4:0] due = {
        ch.window[k].ms_start, sign_code(ch.window[k].sign[1]), sign_code(ch.window[k].sign[0])
      };
      checks++;
      if (seen != due)
        fail($sformatf("%s: window entry %0d stored %b, model %b", name, k, seen, due));
    end
    begin
      bit [127:0] due = context_word(ch, CTX_W_CODE, 0, 0, 0);
      checks++;
      if (stored[CTX_W_CODE] != due)
        fail($sformatf(
             "%s: word 5 %h, model %h (T %0d slot %0d)",
             name,
             stored[CTX_W_CODE],
             due,
             ch.window[0].t,
             ch.window[0].slot
             ));
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      bit [127:0] word = stored[CTX_W_ACC0+lane/2];
      bit [ 26:0] seen_i = word[54*(lane%2)+:27];
      bit [ 26:0] seen_q = word[54*(lane%2)+27+:27];
      checks++;
      if (seen_i != 27'(ch.acc_i[lane]) || seen_q != 27'(ch.acc_q[lane]))
        fail($sformatf(
             "%s: correlator %0d (offset %0d arm %0d) I %0d Q %0d, model %0d %0d",
             name,
             lane,
             ch.offset[lane],
             ch.lane_arm[lane],
             $signed(
                 seen_i
             ),
             $signed(
                 seen_q
             ),
             ch.acc_i[lane],
             ch.acc_q[lane]
             ));
    end
    if (cl_entry) begin
      checks++;
      if (stored[CTX_W_ACC2][CTX_FLAG_CL_BIT] != reference.entry_installed)
        fail($sformatf(
             "%s: overlay entry flag %0d, model %0d",
             name,
             stored[CTX_W_ACC2][CTX_FLAG_CL_BIT],
             reference.entry_installed
             ));
    end
    $display("%s: %0d chips, T %0d to %0d", name, produced, start.window[0].t, ch.window[0].t);
  endtask

  // SCENARIOS
  task automatic run_length(int new_length);
    channel_t ch;
    reference.length = new_length;
    reference.pad = 7'($urandom);
    reference.make_legendre(reference.length);
    load_table();

    // Insertion indices at both code ends, across the code end at 0.9 chip a sample
    ch = reference.new_channel(
        reference.length + 7 - 200,
        3,
        reference.arm_at(
            1
        ),
        reference.arm_at(
            reference.length
        ),
        32'hE666_6666
    );
    for (int s = 0; s < 3; s++) run_slot(ch, $sformatf("N %0d ends slot %0d", reference.length, s));
    ch = reference.new_channel(
        reference.length - 250,
        30,
        reference.arm_at(
            reference.length
        ),
        reference.arm_at(
            1
        ),
        32'hF000_0000
    );
    for (int s = 0; s < 2; s++)
      run_slot(ch, $sformatf("N %0d ends swapped slot %0d", reference.length, s));

    // Entry 0 at every place around the reference.pad when the context is loaded
    for (int d = -6; d <= 8; d++) begin
      int p_data = $urandom_range(reference.length - 20, 20);
      ch = reference.new_channel(
          p_data - 1 + d,
          $urandom_range(
              32
          ),
          reference.arm_at(
              p_data
          ),
          reference.arm_at(
              $urandom_range(reference.length, 1)
          ),
          32'h0200_0000
      );
      run_slot(ch, $sformatf("N %0d entry 0 at pad %0d", reference.length, d));
    end

    // Slow code: every position inside the chip, random offsets
    ch = reference.new_channel(
        $urandom_range(
            reference.length + 6
        ),
        $urandom_range(
            32
        ),
        reference.arm_at(
            $urandom_range(reference.length, 1)
        ),
        reference.arm_at(
            $urandom_range(reference.length, 1)
        ),
        32'h0100_0F00
    );
    for (int s = 0; s < 3; s++) run_slot(ch, $sformatf("N %0d slow slot %0d", reference.length, s));

    // Code moves ahead and back with a promoted update
    ch = reference.new_channel(
        $urandom_range(
            reference.length + 6
        ),
        0,
        reference.arm_at(
            $urandom_range(reference.length, 1)
        ),
        reference.arm_at(
            $urandom_range(reference.length, 1)
        ),
        32'h0CCC_CCCD
    );
    run_slot(ch, $sformatf("N %0d move ahead", reference.length), 32'h0CCC_0000, 1'b1, MOVE_AHEAD);
    run_slot(ch, $sformatf("N %0d move back", reference.length), 32'h0CCD_0000, 1'b1, MOVE_BACK);
    run_slot(ch, $sformatf("N %0d after moves", reference.length));
  endtask

  task automatic run_overlay();
    channel_t ch;
    reference.length = 251;
    reference.pad = 7'($urandom);
    reference.make_legendre(reference.length);
    load_table();
    ch = reference.new_channel(100, 7, reference.arm_at(40), reference.arm_at(200), 32'hF800_0000);
    ch.overlay_select = 2'b11;
    ch.overlay_length = 3;
    ch.modulation[0] = MOD_BPSK;
    for (int s = 0; s < 4; s++) run_slot(ch, $sformatf("overlay cut 3 slot %0d", s));
    ch.overlay_select = 2'b01;
    ch.overlay_length = 0;
    for (int s = 0; s < 2; s++) run_slot(ch, $sformatf("overlay uncut slot %0d", s));

    // An overlay entry replaces the clock at the next chip 0
    reference.entry_state[0] = 11'h5A5;
    reference.entry_state[1] = 11'h0F3;
    reference.entry_count = 17;
    reference.entry_due = 1'b1;
    ch.overlay_select = 2'b11;
    run_slot(ch, "overlay entry", 0, 0, 2'b00, 1'b1);
    checks++;
    if (!reference.entry_installed) fail("overlay entry not installed by the model");
    run_slot(ch, "after overlay entry");
  endtask

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_n = 1'b0;
    eng_slot_start = 1'b0;
    eng_channel = '0;
    eng_block = '0;
    eng_generation = '0;
    eng_activate = 1'b0;
    eng_pending = 1'b0;
    eng_replaced = 1'b0;
    eng_overrun = 1'b0;
    eng_load_valid = 1'b0;
    eng_load_index = '0;
    eng_load_data = '0;
    eng_sample_valid = 1'b0;
    eng_sample_data = '0;
    eng_sample_index = '0;
    eng_sample_last = 1'b0;
    eng_store_request = 1'b0;
    eng_store_index = '0;
    profile_bus = '0;
    table_reg_request = 1'b0;
    ureg_write = 1'b0;
    ureg_address = '0;
    ureg_write_data = '0;
    table_busy = 1'b0;
    reference.entry_due = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    reference.length = 10_223;
    reference.make_legendre(reference.length);
    load_table();
    table_page_test();
    run_length(10_223);
    run_length(1031);
    run_overlay();

    for (int k = 0; k < 3; k++)
    for (int q = 0; q < 256; q++) begin
      checks++;
      if (reference.coverage_q[k][q] == 0)
        fail($sformatf("subcarrier kind %0d never at q %0d", k, q));
    end

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
