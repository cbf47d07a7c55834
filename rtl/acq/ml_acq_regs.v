// Acquisition register page, staged job words and the job slot.
module ml_acq_regs (
    clk,
    rst_n,
    acq_reg_request,
    ureg_write,
    ureg_address,
    ureg_write_data,
    acq_reg_done,
    acq_reg_error,
    acq_reg_read_data,
    loop_job_valid,
    loop_job_ready,
    loop_job_data,
    slot_release,
    record_first,
    job_status,
    job_tag,
    searching,
    snap_capturing,
    slot_advance,
    slot_start_next,
    slot_words,
    slot_full,
    slot_source,
    copy_active,
    cancel_now
);

  `include "ml_sizes.vh"
  `include "ml_regs.vh"
  `include "ml_acq.vh"

  input wire clk;
  input wire rst_n;
  input wire acq_reg_request;
  input wire ureg_write;
  input wire [ML_AXIL_ADDR_BITS-1:0] ureg_address;
  input wire [ML_AXIL_DATA_BITS-1:0] ureg_write_data;
  output wire acq_reg_done;
  output reg acq_reg_error;
  output reg [ML_AXIL_DATA_BITS-1:0] acq_reg_read_data;
  input wire loop_job_valid;
  output wire loop_job_ready;
  input wire [ML_ACQ_JOB_BITS-1:0] loop_job_data;
  input wire slot_release;
  input wire record_first;
  input wire [ACQ_STATUS_BITS-1:0] job_status;
  input wire [ACQ_TAG_JOB_BITS-1:0] job_tag;
  input wire searching;
  input wire snap_capturing;
  input wire slot_advance;  // start of the next aided L5 millisecond
  input wire [ACQ_START_BITS-1:0] slot_start_next;
  output wire [ML_ACQ_JOB_BITS-1:0] slot_words;
  output reg slot_full;
  output reg slot_source;
  output reg copy_active;
  output wire cancel_now;

  localparam integer WORD_BITS = ML_AXIL_DATA_BITS;
  localparam integer PACKED_BITS = 184;  // defined job bits of the six words
  localparam integer PACKED_START_LSB = 153 + ACQ_START_LSB;
  localparam integer COUNT_BITS = 32;

  // JOB PACKING
  // Only the defined bits of a job are held, in the order of the words.
  function automatic [ML_ACQ_JOB_BITS-1:0] unpack_job;
    input [PACKED_BITS-1:0] job_bits;
    begin
      unpack_job = {
        1'b0,
        job_bits[153+:31],
        job_bits[121+:32],
        job_bits[89+:32],
        5'd0,
        job_bits[62+:27],
        job_bits[30+:32],
        2'd0,
        job_bits[0+:30]
      };
    end
  endfunction

  // REGISTER REQUESTS
  reg       req_valid_s1;
  reg       req_write_s1;
  reg       req_page_s1;
  reg [7:0] req_offset_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_s1  <= 1'b0;
      req_write_s1  <= 1'b0;
      req_page_s1   <= 1'b0;
      req_offset_s1 <= 8'd0;
    end else begin
      req_valid_s1 <= acq_reg_request;
      if (acq_reg_request) begin
        req_write_s1  <= ureg_write;
        req_page_s1   <= ureg_address[15:8] == REG_ACQ_BASE[15:8];
        req_offset_s1 <= ureg_address[7:0];
      end
    end
  end

  wire       in_page = req_page_s1;
  wire [7:0] offset = req_offset_s1;
  wire       is_job = in_page && offset < ACQ_REG_POST && offset[1:0] == 2'b00;
  wire       is_post = in_page && offset == ACQ_REG_POST;
  wire       is_status = in_page && offset == ACQ_REG_STATUS;
  wire       is_done = in_page && offset == ACQ_REG_DONE;
  wire       is_rejects = in_page && offset == ACQ_REG_REJECTS;
  wire [2:0] job_word = offset[4:2];
  wire       is_cancel = in_page && offset == ACQ_REG_CANCEL;
  wire       post_now = req_valid_s1 && req_write_s1 && is_post;
  assign cancel_now = req_valid_s1 && req_write_s1 && is_cancel;

  // STAGED JOB REGISTER FILE
  // Each job word has two entries. A POST copies the slot's entries into the
  // slot one word at a time, and a write to a word not yet copied goes to its
  // other entry, so the copy always sees the words as they were at the POST.
  // Accesses are decoded in the request cycle so that a read answers in the
  // next one.
  localparam integer STAGE_WORDS = 6;
  localparam integer STAGE_WORD_BITS = 3;
  localparam integer STAGE_ENTRY_BITS = 46;
  localparam integer STAGE_DEPTH = 32;
  localparam integer STAGE_ADDR_BITS = 5;

  wire request_job = acq_reg_request && ureg_address[15:8] == REG_ACQ_BASE[15:8] &&
      ureg_address[7:0] < ACQ_REG_POST && ureg_address[1:0] == 2'b00;
  wire [STAGE_WORD_BITS-1:0] request_word = ureg_address[4:2];
  wire stage_read = request_job && !ureg_write;
  wire stage_write = request_job && ureg_write;

  reg [STAGE_WORDS-1:0] stage_bank;
  reg [STAGE_WORDS-1:0] stage_written;
  reg [STAGE_WORDS-1:0] copy_bank;
  reg [STAGE_WORDS-1:0] copy_written;
  reg copy_pending;
  reg [PACKED_BITS-1:0] slot_job;
  reg [STAGE_WORD_BITS-1:0] copy_word;

  reg [WORD_BITS-1:0] word_mask;

  always @(*) begin
    case (request_word)
      3'd0: word_mask = ACQ_JOB0_MASK;
      3'd1: word_mask = ACQ_JOB1_MASK;
      3'd2: word_mask = ACQ_JOB2_MASK;
      3'd3: word_mask = ACQ_JOB3_MASK;
      3'd4: word_mask = ACQ_JOB4_MASK;
      default: word_mask = ACQ_JOB5_MASK;
    endcase
  end

  wire post_taken = post_now && !slot_full;
  wire loop_taken = loop_job_valid && loop_job_ready;
  wire write_redirect = post_taken || (copy_active && request_word >= copy_word);
  wire write_bank = stage_bank[request_word] ^ write_redirect;
  wire copy_read = copy_active && !copy_pending && !stage_read;
  wire [STAGE_ENTRY_BITS-1:0] stage_read_data;

  wire [STAGE_ADDR_BITS-1:0] stage_write_address = {1'b0, write_bank, request_word};
  wire [STAGE_ADDR_BITS-1:0] stage_read_address = stage_read ?
      {1'b0, stage_bank[request_word], request_word} : {1'b0, copy_bank[copy_word], copy_word};
  wire [STAGE_ENTRY_BITS-1:0] stage_write_data = {
    {(STAGE_ENTRY_BITS - WORD_BITS) {1'b0}}, ureg_write_data & word_mask
  };

  ml_ram_1r1w #(
      .WIDTH(STAGE_ENTRY_BITS),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk              (clk),
      .ram_write_enable (stage_write),
      .ram_write_address(stage_write_address),
      .ram_write_data   (stage_write_data),
      .ram_read_enable  (stage_read || copy_read),
      .ram_read_address (stage_read_address),
      .ram_read_data    (stage_read_data)
  );

  wire [WORD_BITS-1:0] stage_word = stage_read_data[WORD_BITS-1:0];
  wire unused_stage = &{1'b0, stage_read_data[STAGE_ENTRY_BITS-1:WORD_BITS]};

  // SLOT
  assign slot_words = unpack_job(slot_job);
  reg [ML_ACQ_JOB_BITS-1:0] slot_copied;

  always @(*) begin
    slot_copied = slot_words;
    slot_copied[copy_word*WORD_BITS+:WORD_BITS] = copy_written[copy_word] ? stage_word :
        {WORD_BITS{1'b0}};
  end

  wire [PACKED_BITS-1:0] copied_packed = {
    slot_copied[5*WORD_BITS+:31],
    slot_copied[4*WORD_BITS+:32],
    slot_copied[3*WORD_BITS+:32],
    slot_copied[2*WORD_BITS+:27],
    slot_copied[1*WORD_BITS+:32],
    slot_copied[0*WORD_BITS+:30]
  };
  wire [PACKED_BITS-1:0] loop_packed = {
    loop_job_data[5*WORD_BITS+:31],
    loop_job_data[4*WORD_BITS+:32],
    loop_job_data[3*WORD_BITS+:32],
    loop_job_data[2*WORD_BITS+:27],
    loop_job_data[1*WORD_BITS+:32],
    loop_job_data[0*WORD_BITS+:30]
  };

  // Reserved job bits are dropped at intake.
  wire unused_reserved = &{
    1'b0,
    loop_job_data[6*WORD_BITS-1],
    loop_job_data[3*WORD_BITS-1-:5],
    loop_job_data[WORD_BITS-1-:2],
    slot_copied[6*WORD_BITS-1],
    slot_copied[3*WORD_BITS-1-:5],
    slot_copied[WORD_BITS-1-:2]
  };

  // Ready is held low through reset and its first cycle after, so a job offered
  // during reset is never taken by a slot that is being cleared.
  reg regs_running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_running <= 1'b0;
    end else begin
      regs_running <= 1'b1;
    end
  end

  assign loop_job_ready = regs_running && !slot_full && !post_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_bank    <= {STAGE_WORDS{1'b0}};
      stage_written <= {STAGE_WORDS{1'b0}};
      copy_bank     <= {STAGE_WORDS{1'b0}};
      copy_written  <= {STAGE_WORDS{1'b0}};
      copy_active   <= 1'b0;
      copy_pending  <= 1'b0;
      copy_word     <= {STAGE_WORD_BITS{1'b0}};
      slot_job      <= {PACKED_BITS{1'b0}};
      slot_full     <= 1'b0;
      slot_source   <= 1'b0;
    end else begin
      if (stage_write) begin
        stage_bank[request_word]    <= write_bank;
        stage_written[request_word] <= 1'b1;
      end

      copy_pending <= copy_read;
      if (post_taken) begin
        copy_active  <= 1'b1;
        copy_word    <= {STAGE_WORD_BITS{1'b0}};
        copy_bank    <= stage_bank;
        copy_written <= stage_written;
      end else if (copy_pending) begin
        slot_job  <= copied_packed;
        copy_word <= copy_word + 1'b1;
        if (copy_word == STAGE_WORDS[STAGE_WORD_BITS-1:0] - 1'b1) begin
          copy_active <= 1'b0;
        end
      end

      if (post_taken || loop_taken) begin
        slot_full   <= 1'b1;
        slot_source <= loop_taken;
      end else if (slot_release) begin
        slot_full <= 1'b0;
      end
      if (loop_taken) begin
        slot_job <= loop_packed;
      end else if (slot_advance) begin
        slot_job[PACKED_START_LSB+:ACQ_START_BITS] <= slot_start_next;
      end
    end
  end


  // COUNTERS AND LAST RESULT
  reg [COUNT_BITS-1:0] done_count;
  reg [COUNT_BITS-1:0] reject_count;
  reg [ACQ_STATUS_BITS-1:0] last_status;
  reg [ACQ_TAG_JOB_BITS-1:0] last_job;
  reg last_source;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_count   <= {COUNT_BITS{1'b0}};
      reject_count <= {COUNT_BITS{1'b0}};
      last_status  <= ACQ_STATUS_OK;
      last_job     <= {ACQ_TAG_JOB_BITS{1'b0}};
      last_source  <= 1'b0;
    end else if (record_first) begin
      last_status <= job_status;
      last_job    <= job_tag;
      last_source <= slot_source;
      if (job_status == ACQ_STATUS_OK) begin
        if (done_count != {COUNT_BITS{1'b1}}) done_count <= done_count + 1'b1;
      end else begin
        if (reject_count != {COUNT_BITS{1'b1}}) reject_count <= reject_count + 1'b1;
      end
    end
  end


  // REGISTER RESPONSES
  wire [WORD_BITS-1:0] status_word = {
    15'd0, last_source, last_job, last_status, 1'b0, searching, snap_capturing, slot_full
  };

  assign acq_reg_done = req_valid_s1;

  always @(*) begin
    acq_reg_error     = 1'b0;
    acq_reg_read_data = {WORD_BITS{1'b0}};
    if (req_valid_s1) begin
      if (is_job) begin
        if (!req_write_s1 && stage_written[job_word]) acq_reg_read_data = stage_word;
      end else if (is_post) begin
        if (req_write_s1 && slot_full) acq_reg_error = 1'b1;
      end else if (is_status) begin
        if (!req_write_s1) acq_reg_read_data = status_word;
      end else if (is_done) begin
        if (!req_write_s1) acq_reg_read_data = done_count;
      end else if (is_rejects) begin
        if (!req_write_s1) acq_reg_read_data = reject_count;
      end else if (is_cancel) begin
        acq_reg_read_data = {WORD_BITS{1'b0}};
      end else begin
        acq_reg_error = 1'b1;
      end
    end
  end

endmodule
