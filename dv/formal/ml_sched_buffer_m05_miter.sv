module ml_sched_buffer_m05_miter (
    input wire clk,
    input wire rst_n,
    input wire track_valid,
    input wire [7:0] track_sample,
    input wire [31:0] track_index,
    input wire sched_seq_buffer_read,
    input wire [7:0] sched_seq_buffer_address,
    input wire sched_seq_pass_accept,
    input wire sched_seq_pass_release,
    input wire [31:0] ram_read_data
);

  // GOLD AND MUTANT
  // Both copies see the same inputs and the same RAM read data. Their RAM ports
  // are compared instead of two RAM contents, which keeps the state small. The
  // proof script exposes the RAM ports and the registers of both copies as ports.
  wire [31:0] gold_word;
  wire gold_pass_request;
  wire [31:0] gold_pass_block;
  wire gold_ending;
  wire gold_drop;
  wire [31:0] gold_overrun_count;
  wire gold_overrun_event;
  wire gold_ram_enable;
  wire gold_ram_write;
  wire [7:0] gold_ram_address;
  wire [31:0] gold_ram_write_data;
  wire gold_ram_clk;

  wire [31:0] mutant_word;
  wire mutant_pass_request;
  wire [31:0] mutant_pass_block;
  wire mutant_ending;
  wire mutant_drop;
  wire [31:0] mutant_overrun_count;
  wire mutant_overrun_event;
  wire mutant_ram_enable;
  wire mutant_ram_write;
  wire [7:0] mutant_ram_address;
  wire [31:0] mutant_ram_write_data;
  wire mutant_ram_clk;

  wire [1:0] gold_full;
  wire gold_fill;
  wire [31:0] gold_hold;
  wire gold_pending;
  wire gold_pending_last;
  wire [7:0] gold_write_address;
  wire gold_ready;
  wire [31:0] gold_ready_block;
  wire gold_pass_half;
  wire gold_ending_r;
  wire [31:0] gold_overruns;
  wire gold_overrun_pulse;
  wire gold_read_s1;
  wire [31:0] gold_word_s2;
  wire [1:0] mutant_full;
  wire mutant_fill;
  wire [31:0] mutant_hold;
  wire mutant_pending;
  wire mutant_pending_last;
  wire [7:0] mutant_write_address;
  wire mutant_ready;
  wire [31:0] mutant_ready_block;
  wire mutant_pass_half;
  wire mutant_ending_r;
  wire [31:0] mutant_overruns;
  wire mutant_overrun_pulse;
  wire mutant_read_s1;
  wire [31:0] mutant_word_s2;

  ml_sched_buffer u_gold (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .track_valid             (track_valid),
      .track_sample            (track_sample),
      .track_index             (track_index),
      .sched_seq_buffer_read   (sched_seq_buffer_read),
      .sched_seq_buffer_address(sched_seq_buffer_address),
      .sched_seq_pass_accept   (sched_seq_pass_accept),
      .sched_seq_pass_release  (sched_seq_pass_release),
      .sched_buf_word          (gold_word),
      .sched_buf_pass_request  (gold_pass_request),
      .sched_buf_pass_block    (gold_pass_block),
      .sched_buf_ending        (gold_ending),
      .sched_buf_drop          (gold_drop),
      .sched_overrun_count     (gold_overrun_count),
      .sched_overrun_event     (gold_overrun_event),
      .ram_ce_in               (gold_ram_enable),
      .ram_we_in               (gold_ram_write),
      .ram_addr_in             (gold_ram_address),
      .ram_wd_in               (gold_ram_write_data),
      .ram_clk                 (gold_ram_clk),
      .sched_buf_full          (gold_full),
      .sched_buf_fill          (gold_fill),
      .sched_buf_hold          (gold_hold),
      .sched_buf_pending       (gold_pending),
      .sched_buf_pending_last  (gold_pending_last),
      .sched_buf_write_address (gold_write_address),
      .sched_buf_ready         (gold_ready),
      .sched_buf_ready_block   (gold_ready_block),
      .sched_buf_pass_half     (gold_pass_half),
      .sched_buf_ending_r      (gold_ending_r),
      .sched_buf_overruns      (gold_overruns),
      .sched_buf_overrun_pulse (gold_overrun_pulse),
      .sched_buf_read_s1       (gold_read_s1),
      .sched_buf_word_s2       (gold_word_s2),
      .ram_rd_out              (ram_read_data)
  );

  ml_sched_buffer_m05 u_mutant (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .track_valid             (track_valid),
      .track_sample            (track_sample),
      .track_index             (track_index),
      .sched_seq_buffer_read   (sched_seq_buffer_read),
      .sched_seq_buffer_address(sched_seq_buffer_address),
      .sched_seq_pass_accept   (sched_seq_pass_accept),
      .sched_seq_pass_release  (sched_seq_pass_release),
      .sched_buf_word          (mutant_word),
      .sched_buf_pass_request  (mutant_pass_request),
      .sched_buf_pass_block    (mutant_pass_block),
      .sched_buf_ending        (mutant_ending),
      .sched_buf_drop          (mutant_drop),
      .sched_overrun_count     (mutant_overrun_count),
      .sched_overrun_event     (mutant_overrun_event),
      .ram_ce_in               (mutant_ram_enable),
      .ram_we_in               (mutant_ram_write),
      .ram_addr_in             (mutant_ram_address),
      .ram_wd_in               (mutant_ram_write_data),
      .ram_clk                 (mutant_ram_clk),
      .sched_buf_full          (mutant_full),
      .sched_buf_fill          (mutant_fill),
      .sched_buf_hold          (mutant_hold),
      .sched_buf_pending       (mutant_pending),
      .sched_buf_pending_last  (mutant_pending_last),
      .sched_buf_write_address (mutant_write_address),
      .sched_buf_ready         (mutant_ready),
      .sched_buf_ready_block   (mutant_ready_block),
      .sched_buf_pass_half     (mutant_pass_half),
      .sched_buf_ending_r      (mutant_ending_r),
      .sched_buf_overruns      (mutant_overruns),
      .sched_buf_overrun_pulse (mutant_overrun_pulse),
      .sched_buf_read_s1       (mutant_read_s1),
      .sched_buf_word_s2       (mutant_word_s2),
      .ram_rd_out              (ram_read_data)
  );

  // INPUT RULES
  // The buffer's own rules are assumed, not the front end's exact 26-cycle
  // cadence: samples at least two cycles apart with consecutive indices, and
  // reads at least four cycles apart. A pass is accepted only when requested
  // and none is running, as the sequencer does. Resets may come at any time.
  reg initialized = 1'b0;
  reg valid_q = 1'b0;
  reg index_seen = 1'b0;
  reg [31:0] index_q = 32'd0;
  reg [2:0] read_q = 3'b000;
  reg read_taken = 1'b0;
  reg pass_running = 1'b0;
  reg word_loaded = 1'b0;

  always @(posedge clk) begin
    initialized <= 1'b1;
    valid_q <= track_valid;
    read_q <= {read_q[1:0], sched_seq_buffer_read};
    if (!rst_n) begin
      index_seen <= 1'b0;
    end else if (track_valid) begin
      index_seen <= 1'b1;
      index_q <= track_index;
    end
    read_taken <= rst_n && sched_seq_buffer_read;
    if (!rst_n) begin
      pass_running <= 1'b0;
    end else if (sched_seq_pass_accept) begin
      pass_running <= 1'b1;
    end else if (sched_seq_pass_release) begin
      pass_running <= 1'b0;
    end
    if (!rst_n) begin
      word_loaded <= 1'b0;
    end else if (read_taken) begin
      word_loaded <= 1'b1;
    end
  end

  always @(*) begin
    if (!initialized) assume (!rst_n);
    assume (!(track_valid && valid_q));
    assume (!(track_valid && index_seen && track_index != index_q + 32'd1));
    assume (!(sched_seq_buffer_read && read_q != 3'b000));
    assume (!sched_seq_pass_accept || (gold_pass_request && !pass_running));
    assume (!sched_seq_pass_release || (pass_running && !sched_seq_pass_accept));
  end

  // EQUIVALENCE
  always @(*) begin
    if (initialized && rst_n) begin
      assert (gold_ram_enable == mutant_ram_enable);
      assert (gold_ram_write == mutant_ram_write);
      assert (!gold_ram_enable || gold_ram_address == mutant_ram_address);
      assert (!gold_ram_write || gold_ram_write_data == mutant_ram_write_data);
      assert (gold_pass_request == mutant_pass_request);
      assert (!gold_pass_request || gold_pass_block == mutant_pass_block);
      assert (gold_ending == mutant_ending);
      assert (gold_drop == mutant_drop);
      assert (gold_overrun_count == mutant_overrun_count);
      assert (gold_overrun_event == mutant_overrun_event);
      assert (!word_loaded || gold_word == mutant_word);
    end
  end

  // INDUCTION INVARIANTS
  // The write address and last flag of the two copies differ between the first
  // and last lane of a word, but never while a word is pending. The mutant
  // follows the index of the last stored sample until that sample is a last lane.
  wire last_stored = index_seen && gold_fill;
  wire [7:0] last_word_address = {index_q[9], index_q[8:2]};
  wire last_word_final = index_q[8:2] == 7'h7F;
  integer lane;

  always @(*) begin
    if (initialized && rst_n) begin
      assert (gold_full == mutant_full);
      assert (gold_fill == mutant_fill);
      assert (gold_pending == mutant_pending);
      assert (gold_ready == mutant_ready);
      assert (gold_pass_half == mutant_pass_half);
      assert (gold_ending_r == mutant_ending_r);
      assert (gold_overruns == mutant_overruns);
      assert (gold_overrun_pulse == mutant_overrun_pulse);
      assert (gold_read_s1 == mutant_read_s1);
      assert (read_taken == gold_read_s1);
      assert (!gold_fill || index_seen);
      assert (!gold_pending || (gold_write_address == mutant_write_address &&
                                gold_pending_last == mutant_pending_last &&
                                gold_hold == mutant_hold));
      assert (!gold_pending || valid_q || read_q[0]);
      assert (!gold_pending || (last_stored && index_q[1:0] == 2'd3));
      assert (!(last_stored && index_q[1:0] != 2'd3) ||
              (mutant_write_address == last_word_address &&
               mutant_pending_last == last_word_final));
      for (lane = 0; lane < 4; lane = lane + 1) begin
        assert (!(last_stored && lane <= index_q[1:0]) ||
                gold_hold[8*lane+:8] == mutant_hold[8*lane+:8]);
      end
      assert (!(gold_ready || (gold_pending && gold_pending_last) ||
                (last_stored && index_q[8:0] == 9'h1FF)) ||
              gold_ready_block == mutant_ready_block);
      assert (!word_loaded || gold_word_s2 == mutant_word_s2);
    end
  end

endmodule
