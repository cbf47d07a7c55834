// Invariants of the engine: sample order, chip count, dumps and accumulator headroom.
module ml_corr_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         eng_slot_start,
    input logic [  4:0] eng_channel,
    input logic         eng_activate,
    input logic         eng_pending,
    input logic         corr_promote,
    input logic         corr_promote_late,
    input logic         eng_load_valid,
    input logic [  3:0] eng_load_index,
    input logic [127:0] eng_load_data,
    input logic         eng_sample_valid,
    input logic [  8:0] eng_sample_index,
    input logic         eng_sample_last,
    input logic         eng_store_request,
    input logic         eng_drained,
    input logic         corr_valid_s1,
    input logic         corr_valid_s2,
    input logic         corr_valid_s6,
    input logic [  8:0] corr_index_s6,
    input logic         cgen_weil_ready,
    input logic         dump_now,
    input logic [ 31:0] nco_fraction,
    input logic [ 31:0] nco_chip_count,
    input logic [ 31:0] nco_code_rate,
    input logic [215:0] acc_i,
    input logic [215:0] acc_q,
    input logic [215:0] sum_i,
    input logic [215:0] sum_q,
    input logic [  1:0] holder_full,
    input logic         holder_write_select,
    input logic         dump_valid,
    input logic [  1:0] dump_beat,
    input logic [ 31:0] eng_block,
    input logic         latch_armed,
    input logic [ 31:0] latch_block,
    input logic [  8:0] latch_position,
    input logic         capture_valid,
    input logic [  4:0] capture_channel,
    input logic [127:0] capture_data,
    input logic [  8:0] corr_index_s1
);

  localparam int Correlators = 8;
  localparam int AccBits = 27;
  localparam logic [9:0] BlockSamples = 10'd512;
  localparam logic [8:0] LastIndex = 9'd511;
  localparam int Channels = 32;
  localparam longint MaxProduct = 48;  // reference 2 times |I C + Q S| of 24
  localparam int MaxIntegration = 409_200;  // 20 ms at 20.46 Msps
  localparam logic [3:0] PendingWord = 4'd2;
  localparam logic [3:0] PhaseWord = 4'd3;
  localparam logic [3:0] FirstAccWord = 4'd6;

  // A 20 ms integration at the largest product must stay inside the accumulator.
  initial begin
    if (longint'(MaxProduct) * MaxIntegration >= (longint'(1) << (AccBits - 1)))
      $fatal(1, "accumulator has no headroom for a 20 ms integration");
  end

  // SAMPLE ORDER AT THE PORT
  logic [9:0] port_count;
  logic       slot_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_count <= '0;
      slot_open  <= 1'b0;
    end else if (eng_slot_start) begin
      port_count <= '0;
      slot_open  <= 1'b1;
    end else if (eng_sample_valid) begin
      port_count <= port_count + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      eng_sample_valid |-> slot_open && port_count < BlockSamples)
  else $error("sample outside a slot or past the block");

  assert property (@(posedge clk) disable iff (!rst_n)
      eng_sample_valid |-> eng_sample_index == port_count[8:0])
  else $error("sample index %0d out of order, %0d due", eng_sample_index, port_count);

  assert property (@(posedge clk) disable iff (!rst_n)
      eng_sample_valid |-> eng_sample_last == (eng_sample_index == LastIndex))
  else $error("last flag on the wrong sample");

  // EVERY SAMPLE REACHES THE ACCUMULATORS ONCE AND IN ORDER
  logic [9:0] done_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_count <= '0;
    else if (eng_slot_start) done_count <= '0;
    else if (corr_valid_s6) done_count <= done_count + 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      corr_valid_s6 |-> corr_index_s6 == done_count[8:0] && done_count < BlockSamples)
  else $error("sample %0d accumulated out of order, %0d due", corr_index_s6, done_count);

  assert property (@(posedge clk) disable iff (!rst_n)
      eng_store_request |-> done_count == port_count)
  else $error("store with %0d samples in and %0d accumulated", port_count, done_count);

  assert property (@(posedge clk) disable iff (!rst_n) eng_drained |-> !corr_valid_s1)
  else $error("drained with a sample in flight");

  // CHIP COUNT FOLLOWS THE INTEGRAL OF THE CODE RATE
  // The chip count and fraction together are a 64-bit code phase that
  // grows by the code rate with every sample.
  logic [63:0] code_phase;
  logic        code_phase_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_phase_known <= 1'b0;
    end else if (eng_load_valid && eng_load_index == PhaseWord) begin
      code_phase_known <= 1'b1;
      code_phase       <= eng_load_data[127:64];
    end else if (corr_valid_s1) begin
      code_phase <= code_phase + {32'd0, nco_code_rate};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      eng_store_request && code_phase_known |-> {nco_chip_count, nco_fraction} == code_phase)
  else
    $error(
        "chip count %h fraction %h, the code rate integrates to %h",
        nco_chip_count,
        nco_fraction,
        code_phase
    );

  // WEIL PRIME
  // A Weil-mode channel primes its table streams and window after word 5,
  // and no sample may reach the generator before that is done.
  assert property (@(posedge clk) disable iff (!rst_n) corr_valid_s2 |-> cgen_weil_ready)
  else $error("sample reached the code generator before the Weil prime ended");

  // ONE DUMP PER CHANNEL PER SLOT
  logic [1:0] slot_dumps;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_dumps <= '0;
    else if (eng_slot_start) slot_dumps <= '0;
    else if (dump_now && slot_dumps != 2'd3) slot_dumps <= slot_dumps + 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) slot_dumps <= 2'd1)
  else $error("more than one dump in a slot");

  // HOLDING REGISTERS
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_now |-> !holder_full[holder_write_select])
  else $error("dump captured into a holding register not yet drained");

  // BEATS
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_valid && dump_beat != 2'd3 |=> dump_valid && dump_beat == $past(
      dump_beat
  ) + 2'd1)
  else $error("dump beats not consecutive");

  assert property (@(posedge clk) disable iff (!rst_n) dump_valid && !$past(
      dump_valid && dump_beat != 2'd3
  ) |-> dump_beat == 2'd0)
  else $error("dump record does not start with beat 0");

  // PROMOTION
  // The promotion flag is set only by a word 2 load of the current slot while
  // an update is pending, and never survives into the next slot.
  logic promotion_allowed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      promotion_allowed <= 1'b0;
    end else if (eng_slot_start) begin
      promotion_allowed <= 1'b0;
    end else if (eng_load_valid && eng_load_index == PendingWord && eng_pending) begin
      promotion_allowed <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) corr_promote |-> promotion_allowed)
  else $error("promotion flag set without a pending update loaded in this slot");

  assert property (@(posedge clk) disable iff (!rst_n) corr_promote_late |-> corr_promote)
  else $error("late flag set without a promotion");

  // ACCUMULATOR HEADROOM
  // The product is recovered from the new and old sums. A channel's sample
  // count is known from its activation or its first dump on.
  int unsigned       integration      [Channels];
  bit                integration_known[Channels];
  logic        [4:0] slot_channel;

  always_ff @(posedge clk) if (eng_slot_start) slot_channel <= eng_channel;

  function automatic longint as_signed(input logic [AccBits-1:0] value);
    return longint'($signed(value));
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n && corr_valid_s6) begin
      for (int k = 0; k < Correlators; k++) begin
        longint old_i, old_q, product_i, product_q, new_i, new_q;
        old_i = as_signed(acc_i[k*AccBits+:AccBits]);
        old_q = as_signed(acc_q[k*AccBits+:AccBits]);
        product_i = as_signed(sum_i[k*AccBits+:AccBits] - acc_i[k*AccBits+:AccBits]);
        product_q = as_signed(sum_q[k*AccBits+:AccBits] - acc_q[k*AccBits+:AccBits]);
        new_i = old_i + product_i;
        new_q = old_q + product_q;
        assert (product_i <= MaxProduct && product_i >= -MaxProduct &&
                product_q <= MaxProduct && product_q >= -MaxProduct)
        else
          $error("correlator %0d product %0d, %0d beyond %0d", k, product_i, product_q, MaxProduct);
        assert (new_i < (longint'(1) << (AccBits - 1)) && new_i >= -(longint'(1) << (AccBits - 1)) &&
                new_q < (longint'(1) << (AccBits - 1)) && new_q >= -(longint'(1) << (AccBits - 1)))
        else $error("correlator %0d accumulator overflow", k);
        if (integration_known[slot_channel] && integration[slot_channel] < MaxIntegration) begin
          assert (new_i <= longint'(MaxProduct) * (longint'(integration[slot_channel]) + 1) &&
                  -new_i <= longint'(MaxProduct) * (longint'(integration[slot_channel]) + 1) &&
                  new_q <= longint'(MaxProduct) * (longint'(integration[slot_channel]) + 1) &&
                  -new_q <= longint'(MaxProduct) * (longint'(integration[slot_channel]) + 1))
          else $error("correlator %0d exceeds the largest product times the samples", k);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (eng_load_valid && eng_load_index == FirstAccWord && eng_activate) begin
      integration[slot_channel] <= 0;
      integration_known[slot_channel] <= 1'b1;
    end else if (rst_n && corr_valid_s6) begin
      if (dump_now) begin
        integration[slot_channel] <= 0;
        integration_known[slot_channel] <= 1'b1;
      end else begin
        integration[slot_channel] <= integration[slot_channel] + 1;
      end
    end
  end

  // MEASUREMENT CAPTURE
  // A slot over the latch block captures exactly once, at the latch sample,
  // and the captured code phase is the integral of the code rate up to it.
  logic        slot_latched;
  logic [ 8:0] slot_latch_position;
  logic [ 1:0] slot_captures;
  logic        capture_due_s2;
  logic [63:0] capture_phase_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_latched   <= 1'b0;
      slot_captures  <= '0;
      capture_due_s2 <= 1'b0;
    end else begin
      if (eng_slot_start) begin
        slot_latched <= latch_armed && latch_block == eng_block;
        slot_latch_position <= latch_position;
        slot_captures <= '0;
      end else if (capture_valid && slot_captures != 2'd3) begin
        slot_captures <= slot_captures + 1'b1;
      end
      capture_due_s2   <= corr_valid_s1 && slot_latched && corr_index_s1 == slot_latch_position;
      capture_phase_s2 <= code_phase;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) capture_valid == capture_due_s2)
  else $error("capture pulse not two cycles after the latch sample");

  assert property (@(posedge clk) disable iff (!rst_n) slot_captures <= 2'd1)
  else $error("more than one capture in a slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      capture_valid |-> capture_channel == slot_channel)
  else $error("capture labelled with another channel");

  assert property (@(posedge clk) disable iff (!rst_n)
      capture_valid && code_phase_known |-> {capture_data[31:0], capture_data[63:32]} ==
          capture_phase_s2)
  else $error("captured code phase is not the integral of the code rate before the sample");

  assert property (@(posedge clk) disable iff (!rst_n)
      eng_store_request && slot_latched |-> slot_captures == 2'd1)
  else $error("slot over the latch block stored without its capture");

  // COVER POINTS
  cover_corr_activate :
  cover property (@(posedge clk) disable iff (!rst_n) eng_slot_start && eng_activate);

  cover_corr_promote :
  cover property (@(posedge clk) disable iff (!rst_n) corr_promote);

  cover_corr_epoch_first_sample :
  cover property (@(posedge clk) disable iff (!rst_n)
      corr_valid_s6 && dump_now && corr_index_s6 == 9'd0);

  cover_corr_epoch_last_sample :
  cover property (@(posedge clk) disable iff (!rst_n)
      corr_valid_s6 && dump_now && corr_index_s6 == 9'd511);

  cover_corr_weil_prime :
  cover property (@(posedge clk) disable iff (!rst_n) !cgen_weil_ready ##1 cgen_weil_ready);

  cover_corr_second_holder :
  cover property (@(posedge clk) disable iff (!rst_n) dump_now && holder_write_select);

endmodule

bind ml_corr ml_corr_checker u_corr_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .eng_slot_start     (eng_slot_start),
    .eng_channel        (eng_channel),
    .eng_activate       (eng_activate),
    .eng_pending        (eng_pending),
    .corr_promote       (corr_promote),
    .corr_promote_late  (corr_promote_late),
    .eng_load_valid     (eng_load_valid),
    .eng_load_index     (eng_load_index),
    .eng_load_data      (eng_load_data),
    .eng_sample_valid   (eng_sample_valid),
    .eng_sample_index   (eng_sample_index),
    .eng_sample_last    (eng_sample_last),
    .eng_store_request  (eng_store_request),
    .eng_drained        (eng_drained),
    .corr_valid_s1      (corr_valid_s1),
    .corr_valid_s2      (corr_valid_s2),
    .corr_valid_s6      (corr_valid_s6),
    .corr_index_s6      (corr_index_s6),
    .cgen_weil_ready    (cgen_weil_ready),
    .dump_now           (dump_now),
    .nco_fraction       (nco_fraction),
    .nco_chip_count     (nco_chip_count),
    .nco_code_rate      (nco_step_rate),
    .acc_i              (acc_i),
    .acc_q              (acc_q),
    .sum_i              (sum_i),
    .sum_q              (sum_q),
    .holder_full        (u_dump.dump_full),
    .holder_write_select(u_dump.dump_write_select),
    .dump_valid         (dump_valid),
    .dump_beat          (dump_beat),
    .eng_block          (eng_block),
    .latch_armed        (latch_armed),
    .latch_block        (latch_block),
    .latch_position     (latch_position),
    .capture_valid      (capture_valid),
    .capture_channel    (capture_channel),
    .capture_data       (capture_data),
    .corr_index_s1      (corr_index_s1)
);

// Table streams of the Weil generator: a word is never used before it arrives.
module ml_cgen_weil_stream_checker (
    input logic clk,
    input logic rst_n,
    input logic stream_load,
    input logic stream_step,
    input logic crossing,
    input logic wrap,
    input logic stream_need_current_q,
    input logic stream_need_next_q,
    input logic stream_fill_current,
    input logic stream_fill_next
);

  assert property (@(posedge clk) disable iff (!rst_n)
      stream_step |-> !stream_need_current_q && !stream_fill_current)
  else $error("table stream stepped before its current word arrived");

  assert property (@(posedge clk) disable iff (!rst_n)
      stream_step && crossing |-> !stream_need_next_q && !stream_fill_next)
  else $error("table stream crossed into a next word not yet fetched");

  assert property (@(posedge clk) disable iff (!rst_n) !(stream_load && stream_step))
  else $error("table stream loaded and stepped in one cycle");

  cover_stream_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) stream_step && wrap);

endmodule

bind ml_cgen_weil_stream ml_cgen_weil_stream_checker u_stream_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .stream_load          (stream_load),
    .stream_step          (stream_step),
    .crossing             (crossing),
    .wrap                 (wrap),
    .stream_need_current_q(stream_need_current_q),
    .stream_need_next_q   (stream_need_next_q),
    .stream_fill_current  (stream_fill_current),
    .stream_fill_next     (stream_fill_next)
);

// Table page: one access at a time, each answered within the unit bus limit.
module ml_corr_table_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       table_reg_request,
    input logic       table_reg_done,
    input logic [2:0] table_state,
    input logic       page_write,
    input logic       table_busy,
    input logic       table_engine_read
);

  localparam int TimeoutCycles = 64;

  int   waited;
  logic open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open   <= 1'b0;
      waited <= 0;
    end else if (table_reg_request) begin
      open   <= 1'b1;
      waited <= 0;
    end else if (table_reg_done) begin
      open <= 1'b0;
    end else if (open) begin
      waited <= waited + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) table_reg_request |-> table_state == 3'd0)
  else $error("table page request while an access is open");

  assert property (@(posedge clk) disable iff (!rst_n) !(open && waited >= TimeoutCycles))
  else $error("table page access not answered within %0d cycles", TimeoutCycles);

  cover_table_wait :
  cover property (@(posedge clk) disable iff (!rst_n) table_state == 3'd1 && table_engine_read);

  cover_table_refused :
  cover property (@(posedge clk) disable iff (!rst_n) table_reg_request && table_busy);

endmodule

bind ml_corr_table ml_corr_table_checker u_table_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .table_reg_request(table_reg_request),
    .table_reg_done   (table_reg_done),
    .table_state      (table_state),
    .page_write       (page_write),
    .table_busy       (table_busy),
    .table_engine_read(table_engine_read)
);
