// Weil chips of both arms from four table streams, with the pad and the TMBOC slot.
module ml_cgen_weil (
    clk,
    rst_n,
    weil_enable,
    weil_length,
    weil_pad,
    weil_tmboc_mask,
    weil_load_valid,
    weil_load_index,
    weil_load_data,
    weil_advance,
    weil_table_read,
    weil_table_row,
    weil_table_data,
    weil_head,
    weil_chip,
    weil_chip_zero,
    weil_tmboc,
    weil_primed,
    weil_regen,
    weil_regen_chips,
    weil_regen_flags,
    weil_index,
    weil_slot
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_engine.vh"
  `include "ml_profile.vh"

  localparam integer ARMS = 2;
  localparam integer STREAMS = 4;  // u of arm 0 and 1, then u + w of arm 0 and 1
  localparam integer WORD_BITS = 32;
  localparam integer OFFSET_BITS = 5;
  localparam integer ROW_BITS = 8;
  localparam integer PAD_POSITION_BITS = 3;
  localparam integer STEP_COUNT_BITS = 3;
  localparam integer PRIME_STATE_BITS = 3;
  localparam [PRIME_STATE_BITS-1:0] PRIME_IDLE = 3'd0;
  localparam [PRIME_STATE_BITS-1:0] PRIME_ADDRESS = 3'd1;  // pad test and u
  localparam [PRIME_STATE_BITS-1:0] PRIME_SUM = 3'd2;  // u + w
  localparam [PRIME_STATE_BITS-1:0] PRIME_MODULO = 3'd3;  // (u + w) mod N
  localparam [PRIME_STATE_BITS-1:0] PRIME_FILL = 3'd4;  // table words of the four streams
  localparam [PRIME_STATE_BITS-1:0] PRIME_STEP = 3'd5;  // chips of window entries 0 to 4
  localparam [STEP_COUNT_BITS-1:0] LAST_PRIME_STEP = ML_WINDOW_CHIPS[STEP_COUNT_BITS-1:0] - 1'b1;
  localparam [PAD_POSITION_BITS-1:0] LAST_PAD_CHIP = WEIL_PAD_CHIPS[PAD_POSITION_BITS-1:0] - 1'b1;
  localparam [TMBOC_SLOT_BITS-1:0] LAST_SLOT = TMBOC_SLOTS[TMBOC_SLOT_BITS-1:0] - 1'b1;
  localparam [WEIL_LENGTH_BITS-1:0] PAD_TAIL = WEIL_PAD_CHIPS[WEIL_LENGTH_BITS-1:0] - 1'b1;
  localparam integer SUM_BITS = WEIL_LENGTH_BITS + 1;
  localparam integer WORD_INDEX_BITS = WEIL_LENGTH_BITS - OFFSET_BITS;

  input wire clk;
  input wire rst_n;
  input wire weil_enable;
  input wire [WEIL_LENGTH_BITS-1:0] weil_length;
  input wire [WEIL_PAD_CHIPS-1:0] weil_pad;
  input wire [TMBOC_SLOTS-1:0] weil_tmboc_mask;
  input wire weil_load_valid;
  input wire [ML_CTX_INDEX_BITS-1:0] weil_load_index;
  input wire [ML_CTX_WORD_BITS-1:0] weil_load_data;
  input wire weil_advance;
  output wire weil_table_read;
  output wire [ROW_BITS-1:0] weil_table_row;
  input wire [2*WORD_BITS-1:0] weil_table_data;
  input wire [2*WORD_BITS-1:0] weil_head;
  output wire [ARMS-1:0] weil_chip;
  output wire weil_chip_zero;
  output wire weil_tmboc;
  output wire weil_primed;
  output wire weil_regen;
  output wire [ARMS*ML_WINDOW_CHIPS-1:0] weil_regen_chips;
  output wire [ML_WINDOW_CHIPS-1:0] weil_regen_flags;
  output wire [WEIL_LENGTH_BITS-1:0] weil_index;
  output wire [TMBOC_SLOT_BITS-1:0] weil_slot;

  localparam [3:0] WORD_WEIL = CTX_W_WEIL[3:0];

  genvar arm;
  genvar stream;
  integer select;

  // CODE CONSTANTS
  // Both are registered from the profile, which is stable long before the
  // context load reaches word 5.
  reg [WEIL_LENGTH_BITS-1:0] weil_last;  // N - 1
  reg [WEIL_LENGTH_BITS-1:0] weil_code_last;  // N + 6

  always @(posedge clk) begin
    weil_last <= weil_length - 1'b1;
    weil_code_last <= weil_length + PAD_TAIL;
  end

  // ARM PARAMETERS
  // INIT2 holds the data arm and the Weil lane the pilot arm. The insertion
  // index is kept as p - 1, the first pad chip.
  reg [ARMS*WEIL_INDEX_BITS-1:0] weil_w;
  reg [ARMS*WEIL_LENGTH_BITS-1:0] weil_pad_first;

  wire [ML_CTX_LANE_BITS-1:0] data_lane =
      weil_load_data[(CTX_LANE_INIT2%ML_CTX_LANES)*ML_CTX_LANE_BITS+:ML_CTX_LANE_BITS];
  wire [ML_CTX_LANE_BITS-1:0] pilot_lane = weil_load_data[ML_CTX_LANE_BITS-1:0];
  wire load_data_arm = weil_load_valid && weil_load_index == WORD_PENDING;
  wire load_pilot_arm = weil_load_valid && weil_load_index == WORD_WEIL;

  always @(posedge clk) begin
    if (load_data_arm) begin
      weil_w[0+:WEIL_INDEX_BITS] <= data_lane[WEIL_W_LSB+:WEIL_INDEX_BITS];
      weil_pad_first[0+:WEIL_LENGTH_BITS] <= data_lane[WEIL_P_LSB+:WEIL_INSERT_BITS] - 1'b1;
    end
    if (load_pilot_arm) begin
      weil_w[WEIL_INDEX_BITS+:WEIL_INDEX_BITS] <= pilot_lane[WEIL_W_LSB+:WEIL_INDEX_BITS];
      weil_pad_first[WEIL_LENGTH_BITS+:WEIL_LENGTH_BITS] <=
          pilot_lane[WEIL_P_LSB+:WEIL_INSERT_BITS] - 1'b1;
    end
  end

  wire unused_lanes = &{
    1'b0,
    weil_load_data[ML_CTX_WORD_BITS-1:CTX_WEIL_SLOT_LSB+TMBOC_SLOT_BITS],
    weil_load_data[CTX_WEIL_INDEX_LSB-1:ML_CTX_LANE_BITS],
    data_lane[ML_CTX_LANE_BITS-1:WEIL_P_LSB+WEIL_INSERT_BITS],
    pilot_lane[ML_CTX_LANE_BITS-1:WEIL_P_LSB+WEIL_INSERT_BITS]
  };

  // PRIME SEQUENCE
  reg [PRIME_STATE_BITS-1:0] weil_prime_state;
  reg [STEP_COUNT_BITS-1:0] weil_prime_count;
  wire [STREAMS-1:0] need_current;
  wire [STREAMS-1:0] need_next;
  wire prime_start = weil_enable && weil_load_valid && weil_load_index == WORD_CODE;
  wire prime_address = weil_prime_state == PRIME_ADDRESS;
  wire prime_sum = weil_prime_state == PRIME_SUM;
  wire prime_modulo = weil_prime_state == PRIME_MODULO;
  wire prime_step = weil_prime_state == PRIME_STEP;
  wire prime_last = prime_step && weil_prime_count == LAST_PRIME_STEP;
  wire fill_done = !(|need_current) && !(|need_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weil_prime_state <= PRIME_IDLE;
      weil_prime_count <= {STEP_COUNT_BITS{1'b0}};
    end else if (prime_start) begin
      weil_prime_state <= PRIME_ADDRESS;
      weil_prime_count <= {STEP_COUNT_BITS{1'b0}};
    end else begin
      case (weil_prime_state)
        PRIME_IDLE: weil_prime_state <= PRIME_IDLE;
        PRIME_ADDRESS: weil_prime_state <= PRIME_SUM;
        PRIME_SUM: weil_prime_state <= PRIME_MODULO;
        PRIME_MODULO: weil_prime_state <= PRIME_FILL;
        PRIME_FILL: begin
          if (fill_done) begin
            weil_prime_state <= PRIME_STEP;
          end
        end
        PRIME_STEP: begin
          weil_prime_count <= weil_prime_count + 1'b1;
          if (prime_last) begin
            weil_prime_state <= PRIME_IDLE;
          end
        end
        default: weil_prime_state <= PRIME_IDLE;
      endcase
    end
  end

  // ENTRY 0 AT THE LOAD
  reg [WEIL_LENGTH_BITS-1:0] weil_load_entry;
  reg [ TMBOC_SLOT_BITS-1:0] weil_load_slot;

  always @(posedge clk) begin
    if (prime_start) begin
      weil_load_entry <= weil_load_data[CTX_WEIL_INDEX_LSB+:WEIL_LENGTH_BITS];
      weil_load_slot  <= weil_load_data[CTX_WEIL_SLOT_LSB+:TMBOC_SLOT_BITS];
    end
  end

  // STAGE 1: PAD TEST AND u
  // d = T - (p - 1) places entry 0 before, inside or after the pad. Inside
  // it, both streams wait at u = p - 1, the u of the first chip after it.
  wire [WEIL_LENGTH_BITS-1:0] entry_after_pad =
      weil_load_entry - WEIL_PAD_CHIPS[WEIL_LENGTH_BITS-1:0];
  wire [ARMS-1:0] prime_in_pad;
  wire [ARMS*PAD_POSITION_BITS-1:0] prime_pad_position;
  wire [ARMS*WEIL_LENGTH_BITS-1:0] prime_u;

  generate
    for (arm = 0; arm < ARMS; arm = arm + 1) begin : g_address
      wire [WEIL_LENGTH_BITS-1:0] pad_first = weil_pad_first[arm*WEIL_LENGTH_BITS+:WEIL_LENGTH_BITS];
      wire [SUM_BITS-1:0] distance = {1'b0, weil_load_entry} - {1'b0, pad_first};
      wire before_pad = distance[SUM_BITS-1];
      wire inside_pad = !before_pad && distance[WEIL_LENGTH_BITS-1:PAD_POSITION_BITS] == 0 &&
          distance[PAD_POSITION_BITS-1:0] != {PAD_POSITION_BITS{1'b1}};

      assign prime_in_pad[arm] = inside_pad;
      assign prime_pad_position[arm*PAD_POSITION_BITS+:PAD_POSITION_BITS] =
          distance[PAD_POSITION_BITS-1:0];
      assign prime_u[arm*WEIL_LENGTH_BITS+:WEIL_LENGTH_BITS] = before_pad ? weil_load_entry :
          (inside_pad ? pad_first : entry_after_pad);
    end
  endgenerate

  // STAGE 2: u + w
  // The u streams hold u here, because nothing steps them before the prime
  // steps.
  wire [STREAMS*WEIL_LENGTH_BITS-1:0] stream_pointer;
  reg [ARMS*SUM_BITS-1:0] weil_sum;

  generate
    for (arm = 0; arm < ARMS; arm = arm + 1) begin : g_sum
      always @(posedge clk) begin
        if (prime_sum) begin
          weil_sum[arm*SUM_BITS+:SUM_BITS] <=
              {1'b0, stream_pointer[arm*WEIL_LENGTH_BITS+:WEIL_LENGTH_BITS]} +
              {{(SUM_BITS - WEIL_INDEX_BITS) {1'b0}}, weil_w[arm*WEIL_INDEX_BITS+:WEIL_INDEX_BITS]};
        end
      end
    end
  endgenerate

  // STAGE 3: MODULO N
  wire [ARMS*WEIL_LENGTH_BITS-1:0] shifted_pointer;

  generate
    for (arm = 0; arm < ARMS; arm = arm + 1) begin : g_modulo
      wire [SUM_BITS-1:0] sum = weil_sum[arm*SUM_BITS+:SUM_BITS];
      wire [SUM_BITS-1:0] reduced = sum - {1'b0, weil_length};
      assign shifted_pointer[arm*WEIL_LENGTH_BITS+:WEIL_LENGTH_BITS] = reduced[SUM_BITS-1] ?
          sum[WEIL_LENGTH_BITS-1:0] : reduced[WEIL_LENGTH_BITS-1:0];
    end
  endgenerate

  // CURSOR
  // The cursor is the chip the next step produces. It starts at entry 0 and
  // the five prime steps bring it past entry 4, while the entry 0 index and
  // slot kept for the store move with the run steps only.
  wire step = prime_step || weil_advance;
  reg [WEIL_LENGTH_BITS-1:0] weil_cursor;
  reg [TMBOC_SLOT_BITS-1:0] weil_cursor_slot;
  reg [WEIL_LENGTH_BITS-1:0] weil_entry_index;
  reg [TMBOC_SLOT_BITS-1:0] weil_entry_slot;

  wire [WEIL_LENGTH_BITS-1:0] cursor_up = weil_cursor == weil_code_last ?
      {WEIL_LENGTH_BITS{1'b0}} : weil_cursor + 1'b1;
  wire [TMBOC_SLOT_BITS-1:0] cursor_slot_up = weil_cursor_slot == LAST_SLOT ?
      {TMBOC_SLOT_BITS{1'b0}} : weil_cursor_slot + 1'b1;

  always @(posedge clk) begin
    if (prime_address) begin
      weil_cursor <= weil_load_entry;
      weil_cursor_slot <= weil_load_slot;
      weil_entry_index <= weil_load_entry;
      weil_entry_slot <= weil_load_slot;
    end else begin
      if (step) begin
        weil_cursor <= cursor_up;
        weil_cursor_slot <= cursor_slot_up;
      end
      if (weil_advance) begin
        weil_entry_index <= weil_entry_index == weil_code_last ? {WEIL_LENGTH_BITS{1'b0}} :
            weil_entry_index + 1'b1;
        weil_entry_slot <= weil_entry_slot == LAST_SLOT ? {TMBOC_SLOT_BITS{1'b0}} :
            weil_entry_slot + 1'b1;
      end
    end
  end

  // PAD
  wire [ARMS-1:0] in_pad;
  wire [ARMS*PAD_POSITION_BITS-1:0] pad_position;

  generate
    for (arm = 0; arm < ARMS; arm = arm + 1) begin : g_pad
      reg weil_in_pad;
      reg [PAD_POSITION_BITS-1:0] weil_pad_position;

      always @(posedge clk) begin
        if (prime_address) begin
          weil_in_pad <= prime_in_pad[arm];
          weil_pad_position <= prime_pad_position[arm*PAD_POSITION_BITS+:PAD_POSITION_BITS];
        end else if (step) begin
          if (weil_in_pad) begin
            weil_in_pad <= weil_pad_position != LAST_PAD_CHIP;
            weil_pad_position <= weil_pad_position + 1'b1;
          end else if (cursor_up == weil_pad_first[arm*WEIL_LENGTH_BITS+:WEIL_LENGTH_BITS]) begin
            weil_in_pad <= 1'b1;
            weil_pad_position <= {PAD_POSITION_BITS{1'b0}};
          end
        end
      end

      assign in_pad[arm] = weil_in_pad;
      assign pad_position[arm*PAD_POSITION_BITS+:PAD_POSITION_BITS] = weil_pad_position;
    end
  endgenerate

  // STREAMS
  wire [STREAMS-1:0] stream_chip;
  wire [STREAMS-1:0] grant_current;
  wire [STREAMS-1:0] grant_next;
  reg weil_fill_valid;
  reg [1:0] weil_fill_stream;
  reg weil_fill_next;
  reg weil_fill_half;
  wire [WORD_BITS-1:0] fill_data = weil_fill_half ? weil_table_data[WORD_BITS+:WORD_BITS] :
      weil_table_data[0+:WORD_BITS];

  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_stream
      localparam integer ARM = stream % ARMS;
      wire load = stream < ARMS ? prime_address : prime_modulo;
      wire [WEIL_LENGTH_BITS-1:0] load_pointer = stream < ARMS ?
          prime_u[ARM*WEIL_LENGTH_BITS+:WEIL_LENGTH_BITS] :
          shifted_pointer[ARM*WEIL_LENGTH_BITS+:WEIL_LENGTH_BITS];
      wire fill_here = weil_fill_valid && weil_fill_stream == stream;

      ml_cgen_weil_stream u_stream (
          .clk                 (clk),
          .rst_n               (rst_n),
          .stream_load         (load),
          .stream_load_pointer (load_pointer),
          .stream_step         (step && !in_pad[ARM]),
          .stream_last         (weil_last),
          .stream_head         (weil_head),
          .stream_fill_current (fill_here && !weil_fill_next),
          .stream_fill_next    (fill_here && weil_fill_next),
          .stream_fill_data    (fill_data),
          .stream_grant_current(grant_current[stream]),
          .stream_grant_next   (grant_next[stream]),
          .stream_chip         (stream_chip[stream]),
          .stream_pointer      (stream_pointer[stream*WEIL_LENGTH_BITS+:WEIL_LENGTH_BITS]),
          .stream_need_current (need_current[stream]),
          .stream_need_next    (need_next[stream])
      );
    end
  endgenerate

  // TABLE FETCH
  // One word a cycle, current words before next words. The engine always
  // owns the table, so a grant is read in the same cycle and lands in the
  // stream in the next one.
  reg [1:0] grant_stream;
  reg grant_is_next;
  reg grant_any;

  always @(*) begin
    grant_any = 1'b0;
    grant_is_next = 1'b0;
    grant_stream = 2'd0;
    for (select = STREAMS - 1; select >= 0; select = select - 1) begin
      if (need_next[select]) begin
        grant_any = 1'b1;
        grant_is_next = 1'b1;
        grant_stream = select[1:0];
      end
    end
    for (select = STREAMS - 1; select >= 0; select = select - 1) begin
      if (need_current[select]) begin
        grant_any = 1'b1;
        grant_is_next = 1'b0;
        grant_stream = select[1:0];
      end
    end
  end

  wire [WORD_INDEX_BITS-1:0] grant_word_now =
      stream_pointer[grant_stream*WEIL_LENGTH_BITS+OFFSET_BITS+:WORD_INDEX_BITS];
  wire [WORD_INDEX_BITS-1:0] grant_word = grant_is_next ? grant_word_now + 1'b1 : grant_word_now;

  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_grant
      assign grant_current[stream] = grant_any && !grant_is_next && grant_stream == stream;
      assign grant_next[stream] = grant_any && grant_is_next && grant_stream == stream;
    end
  endgenerate

  // A fill still in flight when the next prime starts belongs to the last
  // channel, so it is dropped.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weil_fill_valid <= 1'b0;
    end else begin
      weil_fill_valid <= grant_any && !prime_start;
    end
  end

  always @(posedge clk) begin
    weil_fill_stream <= grant_stream;
    weil_fill_next   <= grant_is_next;
    weil_fill_half   <= grant_word[0];
  end

  assign weil_table_read = grant_any;
  assign weil_table_row  = grant_word[WORD_INDEX_BITS-1:1];

  // CHIPS
  wire [ARMS-1:0] chips;

  generate
    for (arm = 0; arm < ARMS; arm = arm + 1) begin : g_chip
      assign chips[arm] = in_pad[arm] ?
          weil_pad[pad_position[arm*PAD_POSITION_BITS+:PAD_POSITION_BITS]] :
          stream_chip[arm] ^ stream_chip[arm+ARMS];
    end
  endgenerate

  // REGENERATION
  // The prime steps collect the chips and TMBOC flags of entries 0 to 4, and
  // the last one hands them over with its own.
  wire flag = weil_tmboc_mask[weil_cursor_slot];
  localparam integer KEPT_ENTRIES = ML_WINDOW_CHIPS - 1;
  reg [ARMS*KEPT_ENTRIES-1:0] weil_prime_chips;
  reg [KEPT_ENTRIES-1:0] weil_prime_flags;

  always @(posedge clk) begin
    if (prime_step) begin
      weil_prime_chips <= {chips, weil_prime_chips[ARMS*KEPT_ENTRIES-1:ARMS]};
      weil_prime_flags <= {flag, weil_prime_flags[KEPT_ENTRIES-1:1]};
    end
  end

  assign weil_chip = chips;
  assign weil_chip_zero = weil_cursor == {WEIL_LENGTH_BITS{1'b0}};
  assign weil_tmboc = flag;
  assign weil_primed = weil_prime_state == PRIME_IDLE;
  assign weil_regen = prime_last;
  assign weil_regen_chips = {chips, weil_prime_chips};
  assign weil_regen_flags = {flag, weil_prime_flags};
  assign weil_index = weil_entry_index;
  assign weil_slot = weil_entry_slot;

endmodule
