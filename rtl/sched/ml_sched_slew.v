// Slew engine control of one band: ownership, write-back and the CL or overlay entry.
module ml_sched_slew (
    clk,
    rst_n,
    sched_cmd_slew_begin,
    sched_cmd_cl,
    sched_cmd_overlay,
    sched_cmd_channel,
    sched_cmd_generation,
    sched_cmd_cl_epoch,
    sched_cmd_inflight,
    sched_seq_window,
    slew_start,
    slew_done,
    slew_store_data,
    sched_slew_state,
    slew_store_request,
    slew_store_index,
    sched_slew_ctx_write,
    sched_slew_ctx_address,
    sched_slew_finish,
    sched_slew_channel,
    eng_slot_start,
    eng_channel,
    eng_generation,
    eng_store_request,
    eng_store_index,
    eng_store_data,
    chan_event_valid,
    chan_event_channel,
    status_channel,
    sched_slew_cl_busy,
    sched_cl_load_valid,
    sched_cl_load_data,
    sched_cl_status,
    sched_entry_late_event
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_cmd.vh"
  `include "ml_sched.vh"

  input wire clk;
  input wire rst_n;
  input wire sched_cmd_slew_begin;
  input wire sched_cmd_cl;  // CL or overlay request
  input wire sched_cmd_overlay;
  input wire [ML_CHANNEL_BITS-1:0] sched_cmd_channel;
  input wire [ML_GENERATION_BITS-1:0] sched_cmd_generation;
  input wire [ML_EPOCH_BITS-1:0] sched_cmd_cl_epoch;
  input wire sched_cmd_inflight;
  input wire sched_seq_window;
  input wire slew_start;
  input wire slew_done;
  input wire [ML_CTX_WORD_BITS-1:0] slew_store_data;
  output wire [SLEWC_STATE_BITS-1:0] sched_slew_state;
  output wire slew_store_request;
  output wire [ML_CTX_INDEX_BITS-1:0] slew_store_index;
  output wire sched_slew_ctx_write;
  output wire [ML_CTX_ADDR_BITS-1:0] sched_slew_ctx_address;
  output wire sched_slew_finish;
  output wire [ML_CHANNEL_BITS-1:0] sched_slew_channel;
  input wire eng_slot_start;
  input wire [ML_CHANNEL_BITS-1:0] eng_channel;
  input wire [ML_GENERATION_BITS-1:0] eng_generation;
  input wire eng_store_request;
  input wire [ML_CTX_INDEX_BITS-1:0] eng_store_index;
  input wire [ML_CTX_WORD_BITS-1:0] eng_store_data;
  input wire chan_event_valid;
  input wire [ML_CHANNEL_BITS-1:0] chan_event_channel;
  input wire [ML_CHANNEL_BITS-1:0] status_channel;
  output wire sched_slew_cl_busy;
  output wire sched_cl_load_valid;
  output wire [ML_CTX_WORD_BITS-1:0] sched_cl_load_data;
  output wire [CL_STATE_BITS-1:0] sched_cl_status;
  output wire sched_entry_late_event;

  localparam [ML_CTX_INDEX_BITS-1:0] FIRST_DYNAMIC = CTX_FIRST_DYNAMIC[ML_CTX_INDEX_BITS-1:0];
  localparam [ML_CTX_INDEX_BITS-1:0] STORE_LAST = SEQ_STORE_WORDS[ML_CTX_INDEX_BITS-1:0] - 1'b1;
  localparam [ML_CTX_INDEX_BITS-1:0] CODE_OFFSET = CTX_W_CODE[ML_CTX_INDEX_BITS-1:0] -
      FIRST_DYNAMIC;
  localparam [ML_CTX_INDEX_BITS-1:0] EPOCH_WORD = CTX_W_ACC2[ML_CTX_INDEX_BITS-1:0];
  localparam integer STATE1_BITS = 11;  // overlay LFSR 1

  reg [SLEWC_STATE_BITS-1:0] sched_slew_state_r;
  reg [ML_CHANNEL_BITS-1:0] sched_slew_channel_r;
  reg [ML_CTX_ADDR_BITS-1:0] sched_slew_base;
  reg [ML_CTX_INDEX_BITS-1:0] sched_slew_count;
  reg sched_slew_requested;  // every word requested
  reg sched_slew_cl_run;  // the slew engine computes a CL state
  reg sched_slew_take_s1;
  reg sched_slew_last_s1;
  reg [ML_CTX_ADDR_BITS-1:0] sched_slew_address_s1;

  wire [ML_CTX_ADDR_BITS-1:0] sched_slew_channel_wide = {
    {(ML_CTX_ADDR_BITS - ML_CHANNEL_BITS) {1'b0}}, sched_cmd_channel
  };

  // A store word is requested only when the port is free in the next cycle,
  // because the slew engine returns it then and it is written at once. A CL
  // run reads word 5 only and writes nothing.
  wire sched_slew_request = sched_slew_state_r == SLEWC_STORE && !sched_slew_requested &&
      sched_seq_window && !sched_cmd_inflight;
  wire sched_slew_word_last = sched_slew_count == STORE_LAST || sched_slew_cl_run;
  wire sched_slew_end = sched_slew_take_s1 && sched_slew_last_s1;
  wire sched_slew_capture = sched_slew_take_s1 && sched_slew_cl_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_slew_state_r <= SLEWC_IDLE;
      sched_slew_count <= {ML_CTX_INDEX_BITS{1'b0}};
      sched_slew_requested <= 1'b0;
      sched_slew_cl_run <= 1'b0;
      sched_slew_take_s1 <= 1'b0;
      sched_slew_last_s1 <= 1'b0;
    end else begin
      sched_slew_take_s1 <= sched_slew_request;
      sched_slew_last_s1 <= sched_slew_word_last;
      case (sched_slew_state_r)
        SLEWC_IDLE: begin
          if (sched_cmd_slew_begin) begin
            sched_slew_state_r <= SLEWC_LOAD;
            sched_slew_cl_run  <= sched_cmd_cl;
          end
        end

        SLEWC_LOAD: begin
          if (slew_start) begin
            sched_slew_state_r <= SLEWC_RUN;
          end
        end

        SLEWC_RUN: begin
          if (slew_done) begin
            sched_slew_state_r <= SLEWC_STORE;
            sched_slew_count <= sched_slew_cl_run ? CODE_OFFSET : {ML_CTX_INDEX_BITS{1'b0}};
            sched_slew_requested <= 1'b0;
          end
        end

        default: begin
          if (sched_slew_request) begin
            sched_slew_count <= sched_slew_count + 1'b1;
            sched_slew_requested <= sched_slew_word_last;
          end
          if (sched_slew_end) begin
            sched_slew_state_r <= SLEWC_IDLE;
            sched_slew_cl_run  <= 1'b0;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (sched_cmd_slew_begin) begin
      sched_slew_channel_r <= sched_cmd_channel;
      sched_slew_base <= (sched_slew_channel_wide << 3) + (sched_slew_channel_wide << 1);
    end
    sched_slew_address_s1 <= sched_slew_base + {4'd0, FIRST_DYNAMIC} +
        {{(ML_CTX_ADDR_BITS - ML_CTX_INDEX_BITS) {1'b0}}, sched_slew_count};
  end

  // CL OR OVERLAY ENTRY
  // One entry a band. It is tagged at the request, filled from word 5 of the
  // slew engine and sent to the engine at the slot start of its channel. The
  // outcome is read from word 8 as the engine stores it. An overlay entry
  // also carries overlay LFSR 1, which a CL entry leaves at 0.
  reg [CL_STATE_BITS-1:0] sched_cl_state;
  reg [ML_CHANNEL_BITS-1:0] sched_cl_channel;
  reg [ML_GENERATION_BITS-1:0] sched_cl_generation;
  reg [ML_BLOCK_TAG_BITS-1:0] sched_cl_epoch;
  reg [ML_LFSR_BITS-1:0] sched_cl_lfsr;
  reg [CTX_COUNT0_BITS-1:0] sched_cl_count;
  reg [STATE1_BITS-1:0] sched_cl_state1;
  reg sched_cl_overlay;
  reg sched_cl_late_pulse;
  reg sched_cl_deliver_s1;
  reg sched_cl_snoop_s1;
  reg [CL_STATE_BITS-1:0] sched_cl_status_r;

  wire sched_cl_open = sched_cl_state == CL_COMPUTING || sched_cl_state == CL_WAITING;
  wire sched_cl_slot = eng_channel == sched_cl_channel && eng_generation == sched_cl_generation;
  wire [ML_BLOCK_TAG_BITS-1:0] sched_cl_stored_epoch =
      eng_store_data[CTX_EPOCH_COUNT_LSB+:ML_BLOCK_TAG_BITS];
  wire [ML_BLOCK_TAG_BITS-1:0] sched_cl_age = sched_cl_stored_epoch - sched_cl_epoch;
  wire sched_cl_past = sched_cl_age != {ML_BLOCK_TAG_BITS{1'b0}} &&
      !sched_cl_age[ML_BLOCK_TAG_BITS-1];
  wire sched_cl_installed = sched_cl_snoop_s1 && eng_store_data[CTX_FLAG_CL_BIT];
  wire sched_cl_missed = sched_cl_snoop_s1 && !eng_store_data[CTX_FLAG_CL_BIT] && sched_cl_past;
  wire sched_cl_discard = chan_event_valid && chan_event_channel == sched_cl_channel;
  wire sched_cl_begin = sched_cmd_slew_begin && sched_cmd_cl;
  wire sched_cl_to_late = !sched_cl_begin && !(sched_cl_open && sched_cl_discard) &&
      !(sched_cl_installed && sched_cl_state == CL_WAITING) && sched_cl_missed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_cl_state <= CL_NONE;
      sched_cl_deliver_s1 <= 1'b0;
      sched_cl_snoop_s1 <= 1'b0;
      sched_cl_status_r <= CL_NONE;
      sched_cl_late_pulse <= 1'b0;
    end else begin
      sched_cl_late_pulse <= sched_cl_to_late;
      sched_cl_deliver_s1 <= eng_slot_start && sched_cl_state == CL_WAITING && sched_cl_slot;
      sched_cl_snoop_s1 <= eng_store_request && eng_store_index == EPOCH_WORD && sched_cl_open &&
          sched_cl_slot;
      sched_cl_status_r <= status_channel == sched_cl_channel ? sched_cl_state : CL_NONE;

      if (sched_cl_begin) begin
        sched_cl_state <= CL_COMPUTING;
      end else if (sched_cl_open && sched_cl_discard) begin
        sched_cl_state <= CL_DISCARDED;
      end else if (sched_cl_installed && sched_cl_state == CL_WAITING) begin
        sched_cl_state <= CL_INSTALLED;
      end else if (sched_cl_to_late) begin
        sched_cl_state <= CL_LATE;
      end else if (sched_slew_capture && sched_cl_state == CL_COMPUTING) begin
        sched_cl_state <= CL_WAITING;
      end
    end
  end

  always @(posedge clk) begin
    if (sched_cl_begin) begin
      sched_cl_channel <= sched_cmd_channel;
      sched_cl_generation <= sched_cmd_generation;
      sched_cl_epoch <= sched_cmd_cl_epoch;
      sched_cl_overlay <= sched_cmd_overlay;
    end
    if (sched_slew_capture) begin
      sched_cl_lfsr <= slew_store_data[CTX_LFSR0_LSB+:ML_LFSR_BITS];
      sched_cl_count <= slew_store_data[CTX_COUNT0_LSB+:CTX_COUNT0_BITS];
      sched_cl_state1 <= sched_cl_overlay ? slew_store_data[CTX_OVERLAY1_LSB+:STATE1_BITS] :
          {STATE1_BITS{1'b0}};
    end
  end

  wire unused_code = &{
    1'b0,
    slew_store_data[ML_CTX_WORD_BITS-1:CTX_COUNT0_LSB+CTX_COUNT0_BITS],
    slew_store_data[CTX_COUNT0_LSB-1:CTX_OVERLAY1_LSB+STATE1_BITS]
  };

  assign sched_slew_state = sched_slew_state_r;
  assign slew_store_request = sched_slew_request;
  assign slew_store_index = FIRST_DYNAMIC + sched_slew_count;
  assign sched_slew_ctx_write = sched_slew_take_s1 && !sched_slew_cl_run;
  assign sched_slew_ctx_address = sched_slew_address_s1;
  assign sched_slew_finish = sched_slew_end && !sched_slew_cl_run;
  assign sched_slew_channel = sched_slew_channel_r;

  assign sched_slew_cl_busy = sched_cl_open;
  assign sched_cl_load_valid = sched_cl_deliver_s1;
  assign sched_cl_load_data = {
    {(ML_CTX_WORD_BITS - CL_WORD_STATE1_LSB - STATE1_BITS) {1'b0}},
    sched_cl_state1,
    {(CL_WORD_STATE1_LSB - CL_WORD_EPOCH_LSB - ML_BLOCK_TAG_BITS) {1'b0}},
    sched_cl_epoch,
    {(CL_WORD_EPOCH_LSB - CL_WORD_COUNT_LSB - CTX_COUNT0_BITS) {1'b0}},
    sched_cl_count,
    {(CL_WORD_COUNT_LSB - ML_LFSR_BITS) {1'b0}},
    sched_cl_lfsr
  };
  assign sched_cl_status = sched_cl_status_r;
  assign sched_entry_late_event = sched_cl_late_pulse;

endmodule
