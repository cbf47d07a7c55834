module ml_sched_props (
    input wire clk,
    input wire rst_n,
    input wire host_cmd_valid,
    input wire [115:0] host_cmd_data,
    input wire loop_cmd_valid,
    input wire [115:0] loop_cmd_data,
    input wire [1155:0] profile_bus,  // four profiles of PBUS_BITS
    input wire [2:0] chan_state,
    input wire [3:0] chan_generation,
    input wire window,
    input wire [1:0] slew_state,
    input wire slew_busy,
    input wire cl_busy,
    input wire [127:0] ctx_data,
    input wire watch_pick
);

  localparam integer HOLD_CYCLES = 32;
  localparam integer ENTRIES = 6;
  localparam [1:0] SLEWC_STORE = 2'd3;

  // Open cycles are those in which a command may start, with the window open
  // and no slew store. A command reaches the head at most two cycles after
  // the previous pop, starts in the next open cycle, needs at most ten window
  // cycles for the loads of INIT, SLEW or CL_PHASE and three to finish.
  localparam integer COMMAND_OPEN_CYCLES = 2 + 1 + 10 + 3;

  // QUEUE AND COMMAND PROCESSOR
  wire host_cmd_ready;
  wire loop_cmd_ready;
  wire queue_pop;
  wire queue_valid;
  wire [115:0] queue_head;
  wire ram_low_wen_in;
  wire [5:0] ram_low_waddr_in;
  wire [63:0] ram_low_wdata_in;
  wire ram_low_ren_in;
  wire [5:0] ram_low_raddr_in;
  reg [63:0] ram_low_rdata_out;
  wire ram_high_wen_in;
  wire [5:0] ram_high_waddr_in;
  wire [63:0] ram_high_wdata_in;
  wire ram_high_ren_in;
  wire [5:0] ram_high_raddr_in;
  reg [63:0] ram_high_rdata_out;
  wire ram_low_rclk, ram_low_wclk, ram_high_rclk, ram_high_wclk;
  wire [2:0] queue_count;
  wire [2:0] queue_host_count;
  wire [1:0] queue_loop_count;
  wire [2:0] write_pointer;
  wire [2:0] read_pointer;
  wire push_s1;
  wire pop_s1;
  wire [2:0] cmd_state;
  wire [5:0] hold_count;
  wire [3:0] load_index;
  wire [1:0] wait_count;
  wire [63:0] ram_low_wmask_in, ram_high_wmask_in;

  ml_sched_queue u_queue (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .host_cmd_valid           (host_cmd_valid),
      .host_cmd_ready           (host_cmd_ready),
      .host_cmd_data            (host_cmd_data),
      .loop_cmd_valid           (loop_cmd_valid),
      .loop_cmd_ready           (loop_cmd_ready),
      .loop_cmd_data            (loop_cmd_data),
      .sched_cmd_pop            (queue_pop),
      .sched_queue_valid        (queue_valid),
      .sched_queue_head         (queue_head),
      .ram_low_rclk             (ram_low_rclk),
      .ram_low_ren_in           (ram_low_ren_in),
      .ram_low_raddr_in         (ram_low_raddr_in),
      .ram_low_rdata_out        (ram_low_rdata_out),
      .ram_low_wclk             (ram_low_wclk),
      .ram_low_wen_in           (ram_low_wen_in),
      .ram_low_waddr_in         (ram_low_waddr_in),
      .ram_low_wdata_in         (ram_low_wdata_in),
      .ram_low_wmask_in         (ram_low_wmask_in),
      .ram_high_rclk            (ram_high_rclk),
      .ram_high_ren_in          (ram_high_ren_in),
      .ram_high_raddr_in        (ram_high_raddr_in),
      .ram_high_rdata_out       (ram_high_rdata_out),
      .ram_high_wclk            (ram_high_wclk),
      .ram_high_wen_in          (ram_high_wen_in),
      .ram_high_waddr_in        (ram_high_waddr_in),
      .ram_high_wdata_in        (ram_high_wdata_in),
      .ram_high_wmask_in        (ram_high_wmask_in),
      .sched_queue_count        (queue_count),
      .sched_queue_host_count   (queue_host_count),
      .sched_queue_loop_count   (queue_loop_count),
      .sched_queue_write_pointer(write_pointer),
      .sched_queue_read_pointer (read_pointer),
      .sched_queue_push_s1      (push_s1),
      .sched_queue_pop_s1       (pop_s1)
  );

  wire commit;
  wire host_result_valid;
  wire [44:0] host_result_data;
  wire loop_result_valid;
  wire [44:0] loop_result_data;
  wire [4:0] cmd_channel;
  wire [3:0] cmd_op;
  wire [15:0] cmd_start_block;
  wire slew_begin, cmd_cl, cmd_inflight, ctx_read, ctx_write;
  wire [  7:0] ctx_address;
  wire [127:0] ctx_write_data;
  wire slew_load_valid, slew_start, slew_init;
  wire [ 3:0] slew_load_index;
  wire [ 4:0] slew_channel;
  wire [23:0] slew_count;
  wire [95:0] slew_args;
  wire [31:0] cmd_status, reject_count, stale_count;
  wire reject_event;

  ml_sched_cmd u_cmd (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sched_queue_valid       (queue_valid),
      .sched_queue_head        (queue_head),
      .sched_cmd_pop           (queue_pop),
      .profile_bus             (profile_bus),
      .sched_chan_state        (chan_state),
      .sched_chan_generation   (chan_generation),
      .sched_cmd_commit        (commit),
      .sched_cmd_channel       (cmd_channel),
      .sched_cmd_op            (cmd_op),
      .sched_cmd_start_block   (cmd_start_block),
      .sched_seq_window        (window),
      .sched_slew_state        (slew_state),
      .slew_busy               (slew_busy),
      .sched_slew_cl_busy      (cl_busy),
      .sched_cmd_slew_begin    (slew_begin),
      .sched_cmd_cl            (cmd_cl),
      .sched_cmd_inflight      (cmd_inflight),
      .sched_cmd_ctx_read      (ctx_read),
      .sched_cmd_ctx_write     (ctx_write),
      .sched_cmd_ctx_address   (ctx_address),
      .sched_cmd_ctx_write_data(ctx_write_data),
      .sched_ctx_data_s2       (ctx_data),
      .slew_load_valid         (slew_load_valid),
      .slew_load_index         (slew_load_index),
      .slew_start              (slew_start),
      .slew_init               (slew_init),
      .slew_channel            (slew_channel),
      .slew_count              (slew_count),
      .slew_args               (slew_args),
      .host_result_valid       (host_result_valid),
      .host_result_data        (host_result_data),
      .loop_result_valid       (loop_result_valid),
      .loop_result_data        (loop_result_data),
      .sched_cmd_status        (cmd_status),
      .sched_reject_count      (reject_count),
      .sched_stale_count       (stale_count),
      .sched_reject_event      (reject_event),
      .sched_cmd_state         (cmd_state),
      .sched_cmd_hold_count    (hold_count),
      .sched_cmd_load_index    (load_index),
      .sched_cmd_wait_count    (wait_count)
  );

  // ENTRY ARRAY
  // The queue macros are cut out of the design and modelled here with eight
  // rows, so the invariants can name the rows. Rows hold any value at start.
  reg [63:0] row_low [0:7];
  reg [63:0] row_high[0:7];

  always @(posedge clk) begin
    if (ram_low_wen_in) row_low[ram_low_waddr_in[2:0]] <= ram_low_wdata_in;
    if (ram_high_wen_in) row_high[ram_high_waddr_in[2:0]] <= ram_high_wdata_in;
    if (ram_low_ren_in) ram_low_rdata_out <= row_low[ram_low_raddr_in[2:0]];
    if (ram_high_ren_in) ram_high_rdata_out <= row_high[ram_high_raddr_in[2:0]];
  end

  // ENVIRONMENT
  reg  initialized = 1'b0;
  wire start_open = window && slew_state != SLEWC_STORE;

  always @(posedge clk) initialized <= 1'b1;

  always @(*) begin
    if (!initialized) assume (!rst_n);
  end

  // ACCEPTED AND ANSWERED COMMANDS
  wire push = (host_cmd_valid && host_cmd_ready) || (loop_cmd_valid && loop_cmd_ready);
  wire push_loop = loop_cmd_valid && loop_cmd_ready;
  wire [115:0] push_data = push_loop ? loop_cmd_data : host_cmd_data;
  wire [9:0] push_fields = {push_loop, push_data[110:107], push_data[106:102]};
  wire result = host_result_valid || loop_result_valid;
  wire [44:0] result_data = host_result_valid ? host_result_data : loop_result_data;
  wire [9:0] result_fields = {loop_result_valid, result_data[38:35], result_data[43:39]};

  reg [3:0] accepted;
  reg [3:0] answered;
  reg [5:0] since_reset;
  reg [7:0] head_wait;
  reg watch_armed;
  reg watch_done;
  reg [3:0] watch_tag;
  reg [9:0] watch_fields;
  wire hold_over = since_reset == HOLD_CYCLES[5:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      accepted <= 4'd0;
      answered <= 4'd0;
      since_reset <= 6'd0;
      head_wait <= 8'd0;
      watch_armed <= 1'b0;
      watch_done <= 1'b0;
    end else begin
      if (push) accepted <= accepted + 4'd1;
      if (result) answered <= answered + 4'd1;
      if (!hold_over) since_reset <= since_reset + 6'd1;
      if (queue_pop || queue_count == 3'd0 || !hold_over) begin
        head_wait <= 8'd0;
      end else if (start_open) begin
        head_wait <= head_wait + 8'd1;
      end
      if (push && watch_pick && !watch_armed && !watch_done) begin
        watch_armed <= 1'b1;
        watch_tag <= accepted;
        watch_fields <= push_fields;
      end else if (watch_armed && result && answered == watch_tag) begin
        watch_armed <= 1'b0;
        watch_done  <= 1'b1;
      end
    end
  end

  wire [3:0] outstanding = accepted - answered;
  wire [3:0] watch_ahead = watch_tag - answered;
  wire watch_answer = watch_armed && result && answered == watch_tag;

  // PROPERTIES
  // Results come in the order the commands were accepted, one for each, and
  // none in the hold after reset. The command at the head is answered within
  // COMMAND_OPEN_CYCLES open cycles, so a command queued behind five others
  // is answered within 6 x COMMAND_OPEN_CYCLES open cycles after the hold.
  always @(*) begin
    if (initialized && rst_n) begin
      one_accept_a_cycle : assert (!(host_cmd_valid && host_cmd_ready && push_loop));
      one_result_a_cycle : assert (!(host_result_valid && loop_result_valid));
      never_more_results : assert (outstanding <= ENTRIES + 1);
      result_in_order : assert (!watch_answer || result_fields == watch_fields);
      watch_not_passed : assert (!watch_armed || watch_ahead < outstanding);
      reset_hold : assert (hold_over || !(queue_pop || commit || result));
      head_progress : assert (head_wait <= COMMAND_OPEN_CYCLES);
    end
  end

  // INDUCTION INVARIANTS
  localparam [2:0] CMDP_IDLE = 3'd0;
  localparam [2:0] CMDP_CHECK = 3'd1;
  localparam [2:0] CMDP_WAIT = 3'd2;
  localparam [2:0] CMDP_FINISH = 3'd3;
  localparam [2:0] CMDP_SLEW_LOAD = 3'd4;
  localparam [2:0] CMDP_SLEW_WAIT = 3'd5;

  wire result_pending = host_result_valid || loop_result_valid;
  wire head_fresh = !pop_s1 && queue_count > {2'd0, push_s1};
  wire [3:0] watch_place = watch_ahead - {3'd0, result_pending};
  wire [3:0] watch_slot_sum = {1'b0, read_pointer} + watch_place;
  wire [2:0] watch_slot = watch_slot_sum >= 4'd6 ? watch_slot_sum[2:0] - 3'd6 : watch_slot_sum[2:0];
  wire [63:0] watch_row = row_high[watch_slot];
  wire [2:0] pointer_gap = write_pointer >= read_pointer ? write_pointer - read_pointer :
      write_pointer + 3'd6 - read_pointer;

  // Loop entries among the queued rows
  integer position;
  reg [2:0] loop_rows;
  reg [3:0] row_slot;

  always @(*) begin
    loop_rows = 3'd0;
    for (position = 0; position < ENTRIES; position = position + 1) begin
      row_slot = {1'b0, read_pointer} + position[3:0];
      if (row_slot >= 4'd6) row_slot = row_slot - 4'd6;
      if (position < queue_count) loop_rows = loop_rows + {2'd0, row_high[row_slot[2:0]][51]};
    end
  end

  always @(*) begin
    if (initialized && rst_n) begin
      assert (hold_count == since_reset);
      assert (loop_rows == {1'b0, queue_loop_count});
      assert (queue_count == {1'b0, queue_loop_count} + queue_host_count);
      assert (queue_host_count <= 3'd4 && queue_loop_count <= 2'd2);
      assert (write_pointer < 3'd6 && read_pointer < 3'd6);
      assert (pointer_gap == (queue_count == 3'd6 ? 3'd0 : queue_count));
      assert (outstanding == {1'b0, queue_count} + {3'd0, result_pending});
      assert (cmd_state <= CMDP_SLEW_WAIT && load_index <= 4'd10);
      assert (cmd_state != CMDP_SLEW_LOAD || load_index <= 4'd9);
      assert (cmd_state != CMDP_SLEW_WAIT || wait_count <= 2'd2);
      assert (cmd_state == CMDP_IDLE || (head_fresh && hold_over));
      assert (!head_fresh || (ram_high_rdata_out == row_high[read_pointer] &&
                              ram_low_rdata_out == row_low[read_pointer]));
      assert (!(watch_armed && !(result_pending && watch_ahead == 4'd0)) ||
              (watch_place < {1'b0, queue_count} &&
               {watch_row[51], watch_row[46:43], watch_row[42:38]} == watch_fields));
      assert (!watch_done || !watch_armed);
      assert (!(cmd_state == CMDP_IDLE) || head_wait <= 8'd1);
      assert (!(cmd_state == CMDP_CHECK) || head_wait <= 8'd2);
      assert (!(cmd_state == CMDP_WAIT) || head_wait <= 8'd3);
      assert (!(cmd_state == CMDP_FINISH) || head_wait <= 8'd4);
      assert (!(cmd_state == CMDP_SLEW_LOAD) || head_wait <= 8'd3 + {4'd0, load_index});
      assert (!(cmd_state == CMDP_SLEW_WAIT) || head_wait <= 8'd13 + {6'd0, wait_count});
    end
  end

endmodule

module ml_sched_cl_props (
    input wire clk,
    input wire rst_n,
    input wire slew_begin,
    input wire cmd_cl,
    input wire cmd_overlay,
    input wire [4:0] cmd_channel,
    input wire [3:0] cmd_generation,
    input wire [15:0] cmd_epoch,
    input wire cmd_inflight,
    input wire window,
    input wire slew_start,
    input wire slew_done,
    input wire [127:0] slew_store_data,
    input wire eng_slot_start,
    input wire [4:0] eng_channel,
    input wire [3:0] eng_generation,
    input wire eng_store_request,
    input wire [3:0] eng_store_index,
    input wire [127:0] eng_store_data,
    input wire chan_event_valid,
    input wire [4:0] chan_event_channel,
    input wire [4:0] status_channel
);

  localparam [1:0] SLEWC_IDLE = 2'd0;
  localparam [1:0] SLEWC_LOAD = 2'd1;
  localparam [1:0] SLEWC_RUN = 2'd2;
  localparam [1:0] SLEWC_STORE = 2'd3;
  localparam [3:0] WORD_CODE = 4'd5;
  localparam [3:0] WORD_EPOCH = 4'd8;

  // SLEW ENGINE CONTROL
  wire [1:0] slew_state;
  wire store_request;
  wire [3:0] store_index;
  wire ctx_write;
  wire [7:0] ctx_address;
  wire finish;
  wire [4:0] slew_channel;
  wire cl_busy;
  wire cl_load_valid;
  wire [127:0] cl_load_data;
  wire [2:0] cl_status;
  wire [2:0] entry_state;
  wire [4:0] entry_channel;
  wire [3:0] entry_generation;
  wire [15:0] entry_epoch;
  wire [26:0] entry_lfsr;
  wire [19:0] entry_count;
  wire [10:0] entry_state1;
  wire entry_overlay;
  wire late_event;
  wire cl_run;
  wire deliver_s1;
  wire [3:0] store_count;
  wire requested;
  wire take_s1;
  wire last_s1;

  ml_sched_slew u_slew (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sched_cmd_slew_begin  (slew_begin),
      .sched_cmd_cl          (cmd_cl),
      .sched_cmd_overlay     (cmd_overlay),
      .sched_cmd_channel     (cmd_channel),
      .sched_cmd_generation  (cmd_generation),
      .sched_cmd_cl_epoch    (cmd_epoch),
      .sched_cmd_inflight    (cmd_inflight),
      .sched_seq_window      (window),
      .slew_start            (slew_start),
      .slew_done             (slew_done),
      .slew_store_data       (slew_store_data),
      .sched_slew_state      (slew_state),
      .slew_store_request    (store_request),
      .slew_store_index      (store_index),
      .sched_slew_ctx_write  (ctx_write),
      .sched_slew_ctx_address(ctx_address),
      .sched_slew_finish     (finish),
      .sched_slew_channel    (slew_channel),
      .eng_slot_start        (eng_slot_start),
      .eng_channel           (eng_channel),
      .eng_generation        (eng_generation),
      .eng_store_request     (eng_store_request),
      .eng_store_index       (eng_store_index),
      .eng_store_data        (eng_store_data),
      .chan_event_valid      (chan_event_valid),
      .chan_event_channel    (chan_event_channel),
      .status_channel        (status_channel),
      .sched_slew_cl_busy    (cl_busy),
      .sched_cl_load_valid   (cl_load_valid),
      .sched_cl_load_data    (cl_load_data),
      .sched_cl_status       (cl_status),
      .sched_cl_state        (entry_state),
      .sched_cl_channel      (entry_channel),
      .sched_cl_generation   (entry_generation),
      .sched_cl_epoch        (entry_epoch),
      .sched_cl_lfsr         (entry_lfsr),
      .sched_cl_count        (entry_count),
      .sched_cl_state1       (entry_state1),
      .sched_cl_overlay      (entry_overlay),
      .sched_entry_late_event(late_event),
      .sched_slew_cl_run     (cl_run),
      .sched_cl_deliver_s1   (deliver_s1),
      .sched_slew_count      (store_count),
      .sched_slew_requested  (requested),
      .sched_slew_take_s1    (take_s1),
      .sched_slew_last_s1    (last_s1)
  );

  // MODEL OF THE ENTRY
  // The entry belongs to the slew engine from the request until the engine
  // installs it, it is found late or a generation event of its channel
  // discards it. It holds the tag of the request and word 5 of the slew run.
  reg computing;
  reg owned;
  reg ready;
  reg code_pending;
  reg [4:0] tag_channel;
  reg [3:0] tag_generation;
  reg [15:0] tag_epoch;
  reg [26:0] tag_lfsr;
  reg [19:0] tag_count;
  reg tag_overlay;
  reg [10:0] tag_state1;
  reg snoop_pending;
  reg slot_pending;
  reg captured_q;

  wire request = slew_begin && cmd_cl;
  wire tag_slot = eng_channel == tag_channel && eng_generation == tag_generation;
  wire discard = chan_event_valid && chan_event_channel == tag_channel;
  wire [15:0] stored_age = eng_store_data[123:108] - tag_epoch;
  wire installed = snoop_pending && eng_store_data[126];
  wire late = snoop_pending && !eng_store_data[126] && stored_age != 16'd0 && !stored_age[15];
  wire capture = code_pending;

  // ENVIRONMENT
  // The command processor starts the slew engine only when it is idle, and
  // a CL request only when the entry is neither computing nor waiting. The
  // slew engine starts after the loads and is done only while it runs. A
  // slot never starts in the cycle after a word 8 store request, because
  // word 9 is requested then. A generation event follows the change of the
  // generation, so it never meets a slot that still carries the old one.
  reg initialized = 1'b0;

  always @(posedge clk) initialized <= 1'b1;

  always @(*) begin
    if (!initialized) assume (!rst_n);
    assume (!slew_begin || (slew_state == SLEWC_IDLE && !(cmd_cl && cl_busy)));
    assume (!slew_start || slew_state == SLEWC_LOAD);
    assume (!slew_done || slew_state == SLEWC_RUN);
    assume (!(eng_slot_start && (snoop_pending || (discard && tag_slot))));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      computing <= 1'b0;
      owned <= 1'b0;
      ready <= 1'b0;
      code_pending <= 1'b0;
      snoop_pending <= 1'b0;
      slot_pending <= 1'b0;
      captured_q <= 1'b0;
    end else begin
      code_pending <= store_request && computing && store_index == WORD_CODE;
      snoop_pending <= eng_store_request && eng_store_index == WORD_EPOCH && owned && tag_slot;
      slot_pending <= eng_slot_start && ready && tag_slot;
      captured_q <= capture;
      if (request) begin
        computing <= 1'b1;
        owned <= 1'b1;
        ready <= 1'b0;
        tag_channel <= cmd_channel;
        tag_generation <= cmd_generation;
        tag_epoch <= cmd_epoch;
        tag_overlay <= cmd_overlay;
      end else begin
        if (capture) computing <= 1'b0;
        if (owned && discard) begin
          owned <= 1'b0;
          ready <= 1'b0;
        end else if (installed && ready) begin
          owned <= 1'b0;
          ready <= 1'b0;
        end else if (late) begin
          owned <= 1'b0;
          ready <= 1'b0;
        end else if (capture && owned) begin
          ready <= 1'b1;
        end
      end
      if (capture) begin
        tag_lfsr  <= slew_store_data[26:0];
        tag_count <= slew_store_data[100:81];
        tag_state1 <= tag_overlay ? slew_store_data[37:27] : 11'd0;
      end
    end
  end

  // PROPERTIES
  // A CL run writes no context word and frees the slew engine as soon as
  // word 5 is taken. The entry reaches the engine only at a slot of its own
  // channel and generation, unchanged, and is busy for other requests until
  // it ends.
  always @(*) begin
    if (initialized && rst_n) begin
      cl_run_writes_nothing : assert (!(computing && ctx_write));
      slew_free_after_state : assert (!captured_q || slew_state == SLEWC_IDLE);
      entry_delivered_owned : assert (!cl_load_valid || (slot_pending && ready));
      entry_unchanged :
      assert (!cl_load_valid || cl_load_data == {21'd0, tag_state1, 16'd0, tag_epoch, 12'd0,
                                                                tag_count, 5'd0, tag_lfsr});
      entry_busy : assert (!owned || cl_busy);
    end
  end

  // INDUCTION INVARIANTS
  always @(*) begin
    if (initialized && rst_n) begin
      assert (cl_run == computing && (!computing || slew_state != SLEWC_IDLE));
      assert (!(computing && slew_state == SLEWC_STORE) || (requested ?
              (take_s1 && last_s1 && code_pending && store_count == 4'd3) :
              (!take_s1 && store_count == 4'd2)));
      assert (!computing || owned || entry_state == 3'd5 || entry_state == 3'd4);
      assert (!(computing && ready));
      assert (owned == (entry_state == 3'd1 || entry_state == 3'd2));
      assert (ready == (entry_state == 3'd2));
      assert (!owned || (entry_channel == tag_channel && entry_generation == tag_generation &&
                         entry_epoch == tag_epoch));
      assert (!ready || (entry_lfsr == tag_lfsr && entry_count == tag_count &&
                         entry_state1 == tag_state1));
      assert (!owned || entry_overlay == tag_overlay);
      assert (deliver_s1 == cl_load_valid);
      assert (!cl_load_valid || slot_pending);
    end
  end

endmodule
