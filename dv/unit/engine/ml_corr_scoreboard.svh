class ml_corr_scoreboard;
  int unsigned seed;
  int errors;
  int reported;
  int dumps_checked;
  int words_checked;
  int slots;
  ml_dump expected[$];
  ml_dump history[$];  // every expected dump, for the tests' own checks
  string last_failure;

  function new(int unsigned test_seed);
    seed = test_seed;
  endfunction

  function void error(string message);
    errors++;
    if (reported < 30) begin
      $display("ERROR: seed %0d: %s", seed, message);
      reported++;
    end
    if (last_failure == "") last_failure = message;
  endfunction

  // RECORD FIELDS
  static function string record_diff(ml_record_t expected_record, ml_record_t actual);
    string text = "";
    string names[11] = '{
        "type/band/channel",
        "generation",
        "started",
        "late",
        "replaced",
        "overrun",
        "epoch",
        "block",
        "position",
        "gaps",
        "blanks"
    };
    int lsb[11] = '{
        0,
        REC_GENERATION_LSB,
        DUMP_STARTED_BIT,
        DUMP_LATE_BIT,
        DUMP_REPLACED_BIT,
        DUMP_OVERRUN_BIT,
        DUMP_EPOCH_LSB,
        DUMP_BLOCK_LSB,
        DUMP_SAMPLE_LSB,
        DUMP_GAP_LSB,
        DUMP_BLANK_LSB
    };
    int width[11] = '{11, 4, 1, 1, 1, 1, 16, 16, 9, 10, 10};
    for (int f = 0; f < 11; f++) begin
      bit [31:0] e = 32'((expected_record >> lsb[f]) & ((512'd1 << width[f]) - 1));
      bit [31:0] a = 32'((actual >> lsb[f]) & ((512'd1 << width[f]) - 1));
      if (e != a) text = {text, $sformatf(" %s exp %0d act %0d;", names[f], e, a)};
    end
    for (int k = 0; k < ML_CORRELATORS; k++) begin
      for (int part = 0; part < 2; part++) begin
        int position = DUMP_CORR_LSB + DUMP_CORR_STRIDE * k + ML_ACC_BITS * part;
        bit [ML_ACC_BITS-1:0] e = expected_record[position+:ML_ACC_BITS];
        bit [ML_ACC_BITS-1:0] a = actual[position+:ML_ACC_BITS];
        if (e != a)
          text = {
            text,
            $sformatf(
                " corr%0d %s exp %0d act %0d;", k, part != 0 ? "Q" : "I", signed'(e), signed'(a)
            )
          };
      end
    end
    return text;
  endfunction

  // CONTEXT FIELDS
  static function string ctx_diff(ml_ctx e, ml_ctx a);
    string text = "";
    if (e.carrier_phase != a.carrier_phase)
      text = {text, $sformatf(" carrier_phase %h/%h;", e.carrier_phase, a.carrier_phase)};
    if (e.carrier_cycles != a.carrier_cycles)
      text = {text, $sformatf(" carrier_cycles %h/%h;", e.carrier_cycles, a.carrier_cycles)};
    if (e.code_fraction != a.code_fraction)
      text = {text, $sformatf(" code_fraction %h/%h;", e.code_fraction, a.code_fraction)};
    if (e.chip_count != a.chip_count)
      text = {text, $sformatf(" chip_count %h/%h;", e.chip_count, a.chip_count)};
    if (e.carrier_rate != a.carrier_rate)
      text = {text, $sformatf(" carrier_rate %h/%h;", e.carrier_rate, a.carrier_rate)};
    if (e.code_rate != a.code_rate)
      text = {text, $sformatf(" code_rate %h/%h;", e.code_rate, a.code_rate)};
    if (e.dither != a.dither) text = {text, $sformatf(" dither %h/%h;", e.dither, a.dither)};
    if (e.window != a.window) text = {text, $sformatf(" window %h/%h;", e.window, a.window)};
    if (e.dump_ms != a.dump_ms) text = {text, $sformatf(" dump_ms %0d/%0d;", e.dump_ms, a.dump_ms)};
    if (e.started != a.started) text = {text, $sformatf(" started %0d/%0d;", e.started, a.started)};
    if (e.late != a.late) text = {text, $sformatf(" late %0d/%0d;", e.late, a.late)};
    for (int k = 0; k < ML_LFSRS; k++) begin
      if (e.lfsr[k] != a.lfsr[k])
        text = {text, $sformatf(" lfsr%0d %h/%h;", k, e.lfsr[k], a.lfsr[k])};
      if (e.count[k] != a.count[k])
        text = {text, $sformatf(" count%0d %0d/%0d;", k, e.count[k], a.count[k])};
    end
    for (int j = 0; j < ML_CORRELATORS; j++) begin
      if (e.acc_i[j] != a.acc_i[j])
        text = {text, $sformatf(" acc%0d_i %0d/%0d;", j, signed'(e.acc_i[j]), signed'(a.acc_i[j]))};
      if (e.acc_q[j] != a.acc_q[j])
        text = {text, $sformatf(" acc%0d_q %0d/%0d;", j, signed'(e.acc_q[j]), signed'(a.acc_q[j]))};
    end
    if (e.gen_ms != a.gen_ms) text = {text, $sformatf(" gen_ms %0d/%0d;", e.gen_ms, a.gen_ms)};
    for (int arm = 0; arm < ML_ARMS; arm++)
    if (e.sec_index[arm] != a.sec_index[arm])
      text = {text, $sformatf(" sec_index%0d %0d/%0d;", arm, e.sec_index[arm], a.sec_index[arm])};
    if (e.parity != a.parity) text = {text, $sformatf(" parity %0d/%0d;", e.parity, a.parity)};
    if (e.gap_count != a.gap_count)
      text = {text, $sformatf(" gap_count %0d/%0d;", e.gap_count, a.gap_count)};
    if (e.blank_count != a.blank_count)
      text = {text, $sformatf(" blank_count %0d/%0d;", e.blank_count, a.blank_count)};
    if (e.epoch != a.epoch) text = {text, $sformatf(" epoch %0d/%0d;", e.epoch, a.epoch)};
    if (e.replaced != a.replaced)
      text = {text, $sformatf(" replaced %0d/%0d;", e.replaced, a.replaced)};
    if (e.overrun != a.overrun) text = {text, $sformatf(" overrun %0d/%0d;", e.overrun, a.overrun)};
    if (e.last_block != a.last_block)
      text = {text, $sformatf(" last_block %0d/%0d;", e.last_block, a.last_block)};
    if (e.pack(CTX_W_ACC2) != a.pack(CTX_W_ACC2) && text == "") text = " word 8 spare bits;";
    return text;
  endfunction

  // CHECKS
  function void expect_dump(ml_dump dump);
    expected.push_back(dump);
    history.push_back(dump);
  endfunction

  function void check_dump(ml_record_t record, bit raw_log);
    ml_dump e;
    if (expected.size() == 0) begin
      error($sformatf(
            "unexpected dump, channel %0d block %0d position %0d",
            record[REC_CHANNEL_LSB+:ML_CHANNEL_BITS],
            record[DUMP_BLOCK_LSB+:16],
            record[DUMP_SAMPLE_LSB+:ML_BLOCK_SAMPLE_BITS]
            ));
      return;
    end
    e = expected.pop_front();
    dumps_checked++;
    if (e.record != record)
      error($sformatf(
            "dump of channel %0d, block %0d position %0d (slot block %0d):%s",
            e.channel,
            e.record[DUMP_BLOCK_LSB+:16],
            e.record[DUMP_SAMPLE_LSB+:ML_BLOCK_SAMPLE_BITS],
            e.block,
            record_diff(
                e.record, record
            )
            ));
    if (e.raw_log != raw_log)
      error($sformatf(
            "dump of channel %0d block %0d: raw log exp %0d act %0d",
            e.channel,
            e.record[DUMP_BLOCK_LSB+:16],
            e.raw_log,
            raw_log
            ));
  endfunction

  function void check_words(int channel, bit [31:0] block, ml_ctx e, ml_word_t actual[10],
                            string slot_text = "");
    ml_ctx a = e.copy();
    for (int w = CTX_FIRST_DYNAMIC; w < ML_CTX_WORDS; w++) a.unpack(w, actual[w]);
    slots++;
    for (int w = CTX_FIRST_DYNAMIC; w < ML_CTX_WORDS; w++) begin
      words_checked++;
      if (actual[w] != e.pack(w)) begin
        error($sformatf(
              "store of channel %0d block %0d%s, word %0d (exp/act):%s",
              channel,
              block,
              slot_text,
              w,
              ctx_diff(
                  e, a
              )
              ));
        break;
      end
    end
  endfunction

  // Dump kinds seen, so that a weak seed shows in the log
  function void report_coverage();
    int started = 0;
    int numbered = 0;
    int late = 0;
    int replaced = 0;
    int overrun = 0;
    int slot_end = 0;
    int last_sample = 0;
    int marked = 0;
    foreach (history[i]) begin
      ml_record_t r = history[i].record;
      if (r[DUMP_STARTED_BIT]) started++;
      else if (r[DUMP_EPOCH_LSB+:16] >= 2) numbered++;
      if (r[DUMP_LATE_BIT]) late++;
      if (r[DUMP_REPLACED_BIT]) replaced++;
      if (r[DUMP_OVERRUN_BIT]) overrun++;
      if (r[DUMP_SAMPLE_LSB+:ML_BLOCK_SAMPLE_BITS] == 0) slot_end++;
      if (int'(r[DUMP_SAMPLE_LSB+:ML_BLOCK_SAMPLE_BITS]) == ML_BLOCK_SAMPLES - 1) last_sample++;
      if (r[DUMP_GAP_LSB+:ML_COUNT_SAT_BITS] != 0 || r[DUMP_BLANK_LSB+:ML_COUNT_SAT_BITS] != 0)
        marked++;
    end
    $display("dumps: %0d started, %0d numbered 2 or more, %0d late, %0d replaced, %0d overrun",
             started, numbered, late, replaced, overrun);
    $display("dumps: %0d at position 0, %0d at position 511, %0d with marked samples", slot_end,
             last_sample, marked);
  endfunction

  function void summary(string name);
    if (expected.size() != 0)
      error($sformatf(
            "%0d expected dumps never came, first of channel %0d block %0d",
            expected.size(),
            expected[0].channel,
            expected[0].record[DUMP_BLOCK_LSB+:16]
            ));
    $display("%s: seed %0d, %0d slots, %0d words and %0d dumps compared, %0d errors", name, seed,
             slots, words_checked, dumps_checked, errors);
    report_coverage();
  endfunction
endclass
