module ml_host_ring_props (
    input wire clk,
    input wire rst_n,
    input wire access_valid,
    input wire access_write,
    input wire [15:0] access_address,
    input wire [31:0] access_data,
    input wire admit,
    input wire refuse,
    input wire [1:0] intake_drop,
    input wire response_valid,
    input wire [1:0] response_code
);

  // RING
  wire ring_open;
  wire ring_room;
  wire [15:0] ring_alloc;
  wire [25:0] ring_base;
  wire ring_enable;
  wire ring_halted;
  wire [15:0] ring_size;
  wire [15:0] ring_read;
  wire [15:0] ring_write;
  wire [31:0] ring_drops;
  wire [3:0] ring_inflight;
  wire [3:0] ring_discard;
  wire [15:0] ring_alloc_next;
  wire [31:0] read_data;
  wire access_error;
  wire mark_event;
  wire error_event;
  wire drop_event;

  ml_host_ring u_ring (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_access_valid_s2  (access_valid),
      .host_access_write_s2  (access_write),
      .host_select_ring_s2   (1'b1),
      .host_access_address_s2(access_address),
      .host_access_data_s2   (access_data),
      .ring_read_data_s3     (read_data),
      .ring_error_s3         (access_error),
      .ring_open             (ring_open),
      .ring_room             (ring_room),
      .ring_alloc            (ring_alloc),
      .ring_base             (ring_base),
      .ring_admit            (admit),
      .ring_refuse           (refuse),
      .ring_intake_drop      (intake_drop),
      .ring_response_valid   (response_valid),
      .ring_response_code    (response_code),
      .ring_mark_event       (mark_event),
      .ring_error_event      (error_event),
      .ring_drop_event       (drop_event),
      .ring_enable           (ring_enable),
      .ring_halted           (ring_halted),
      .ring_size             (ring_size),
      .ring_read             (ring_read),
      .ring_write            (ring_write),
      .ring_drops            (ring_drops),
      .ring_inflight         (ring_inflight),
      .ring_discard          (ring_discard),
      .ring_alloc_next       (ring_alloc_next)
  );

  // ENVIRONMENT
  // The manager decides at most every other cycle, on the open and room
  // flags of the cycle before, and keeps at most eight records in flight.
  // Responses come only for records in flight, in any cycle, also in the
  // cycle of a restart. Software frees only records that were committed, and
  // it may write R_SIZE at any time. Register writes carry values below 8, so
  // rings hold at most seven records.
  reg initialized = 1'b0;
  reg access_q;
  reg decision_q;
  reg accepting_q;
  reg [3:0] live;
  reg [3:0] dead;

  always @(posedge clk) begin
    initialized <= 1'b1;
    if (!rst_n) begin
      access_q <= 1'b0;
      decision_q <= 1'b0;
      accepting_q <= 1'b0;
    end else begin
      access_q <= access_valid;
      decision_q <= admit || refuse;
      accepting_q <= ring_open && ring_room;
    end
  end

  wire [16:0] committed_span = ring_write >= ring_read ? {1'b0, ring_write - ring_read} :
      {1'b0, ring_write} + {1'b0, ring_size} - {1'b0, ring_read};
  wire [16:0] freed_span = access_data[15:0] >= ring_read ? {1'b0, access_data[15:0] - ring_read} :
      {1'b0, access_data[15:0]} + {1'b0, ring_size} - {1'b0, ring_read};
  wire read_write = access_valid && access_write && access_address[4:2] == 3'd3;
  wire size_write = access_valid && access_write && access_address[4:2] == 3'd1;

  always @(*) begin
    if (!initialized) assume (!rst_n);
    assume (!(access_valid && access_q));
    assume (!(access_valid && access_write) || access_data[31:3] == 29'd0);
    assume (!(admit && refuse) && !((admit || refuse) && decision_q));
    assume (!admit || (accepting_q && {1'b0, live} + {1'b0, dead} < 5'd8));
    assume (!response_valid || live != 4'd0 || dead != 4'd0);
    assume (!(read_write && ring_enable) || freed_span <= committed_span);
  end

  // MODEL
  // Records admitted since the last enable or fault are live. Records that
  // were in flight at a fault or a restart, or admitted while halted, are
  // dead and count as drops when their responses come back, and so does a
  // response in the cycle of a restart. The failed record itself is not a
  // drop. R_SIZE takes a write only while the ring is disabled with no live
  // record.
  reg halted;
  reg [15:0] model_write;
  reg [15:0] model_alloc;
  reg [31:0] model_drops;
  reg [15:0] model_size;

  wire enable_write = access_valid && access_write && access_address[4:2] == 3'd4 &&
      access_data[0] && !ring_enable && ring_size >= 16'd2 && ring_read < ring_size;
  wire response_dead = response_valid && (dead != 4'd0 || enable_write);
  wire response_live = response_valid && dead == 4'd0 && !enable_write;
  wire size_taken = size_write && !ring_enable && live == 4'd0;
  wire response_okay = response_live && !response_code[1];
  wire response_fault = response_live && response_code[1];
  wire [15:0] size_last = ring_size - 16'd1;
  wire [15:0] alloc_next = model_alloc == size_last ? 16'd0 : model_alloc + 16'd1;
  wire [15:0] write_next = model_write == size_last ? 16'd0 : model_write + 16'd1;
  wire [2:0] drop_step = {2'd0, refuse} + {2'd0, intake_drop[0]} + {2'd0, intake_drop[1]} +
      {2'd0, response_dead};
  wire [32:0] drops_sum = {1'b0, model_drops} + {30'd0, drop_step};
  wire [16:0] level = committed_span;

  always @(posedge clk) begin
    if (!rst_n) begin
      live <= 4'd0;
      dead <= 4'd0;
      halted <= 1'b0;
      model_write <= 16'd0;
      model_alloc <= 16'd0;
      model_drops <= 32'd0;
      model_size <= 16'd0;
    end else begin
      model_drops <= drops_sum[32] ? 32'hFFFF_FFFF : drops_sum[31:0];
      if (size_taken) model_size <= access_data[15:0];

      if (enable_write) begin
        live   <= 4'd0;
        dead   <= dead - {3'd0, response_dead} + live - {3'd0, response_live} + {3'd0, admit};
        halted <= 1'b0;
      end else if (response_fault) begin
        live   <= 4'd0;
        dead   <= live - 4'd1 + {3'd0, admit};
        halted <= 1'b1;
      end else if (halted) begin
        live <= live - {3'd0, response_live};
        dead <= dead - {3'd0, response_dead} + {3'd0, admit};
      end else begin
        live <= live + {3'd0, admit} - {3'd0, response_live};
        dead <= dead - {3'd0, response_dead};
      end

      if (enable_write) begin
        model_write <= ring_read;
        model_alloc <= ring_read;
      end else begin
        if (response_okay && !halted) model_write <= write_next;
        if (admit) model_alloc <= alloc_next;
      end
    end
  end

  // PROPERTIES
  // A record is admitted only while the level plus the records in flight is
  // below R_SIZE - 1, at the next index, and R_WRITE and R_DROPS account for
  // every record offered.
  always @(*) begin
    if (initialized && rst_n) begin
      room_for_record :
      assert (!admit || halted || level + {13'd0, live} < {1'b0, ring_size} - 17'd1);
      admit_index : assert (!admit || ring_alloc == model_alloc);
      write_index : assert (ring_write == model_write);
      drop_count : assert (ring_drops == model_drops);
      halted_state : assert (ring_halted == halted);
      size_locked : assert (ring_size == model_size);
    end
  end

  // INDUCTION INVARIANTS
  // The halt_admit task leaves them out, so its trace runs on to the
  // property that the ring breaks.
`ifndef ML_FORMAL_HALT_ADMIT
  wire [16:0] alloc_sum = {1'b0, ring_write} + {13'd0, live};
  wire [16:0] alloc_expected = alloc_sum >= {1'b0, ring_size} ? alloc_sum - {1'b0, ring_size} :
      alloc_sum;

  always @(*) begin
    if (initialized && rst_n) begin
      assert (ring_inflight == live && ring_discard == dead);
      assert (ring_size < 16'd8 && ring_read < 16'd8);
      assert (ring_write < 16'd8 && ring_alloc < 16'd8 && ring_alloc_next < 16'd8);
      assert (live == 4'd0 || (ring_write < ring_size && ring_alloc < ring_size));
      assert ({1'b0, live} + {1'b0, dead} <= 5'd8);
      assert (ring_alloc == model_alloc);
      assert (!ring_enable || ring_alloc_next == alloc_next);
      assert (!halted || live == 4'd0);
      assert (!ring_enable || (ring_write < ring_size && ring_read < ring_size &&
                               model_alloc < ring_size && ring_size >= 16'd2));
      assert (!(ring_enable && !halted) || (level + {13'd0, live} < {1'b0, ring_size} &&
                                            {1'b0, model_alloc} == alloc_expected));
    end
  end
`endif

endmodule

module ml_host_axim_props (
    input wire clk,
    input wire rst_n,
    input wire [6:0] queue_available,
    input wire [6:0] queue_settled,
    input wire [2:0] ring_open,
    input wire [2:0] ring_room,
    input wire [47:0] ring_alloc,
    input wire [77:0] ring_base,
    input wire awready,
    input wire wready,
    input wire bvalid,
    input wire [1:0] bid,
    input wire [1:0] bresp
);

  localparam integer FIFO_DEPTH = 16;

  // MANAGER
  // Record data is held at zero, because no property looks at it.
  wire [6:0] queue_admit;
  wire [6:0] queue_discard;
  wire [6:0] queue_read;
  wire [1:0] queue_read_beat;
  wire queue_read_last;
  wire [2:0] ring_admit;
  wire [2:0] ring_refuse;
  wire [2:0] ring_response_valid;
  wire [1:0] ring_response_code;
  wire awvalid;
  wire [1:0] awid;
  wire [31:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire [3:0] awcache;
  wire [2:0] awprot;
  wire wvalid;
  wire [127:0] wdata;
  wire [15:0] wstrb;
  wire wlast;
  wire bready;
  wire [2:0] issue_push;
  wire [2:0] issue_address_pointer;
  wire [7:0] issue_ring;
  wire [103:0] issue_address;
  wire [25:0] axim_address;
  wire [3:0] axim_outstanding;

  ml_host_axim u_axim (
      .clk                  (clk),
      .rst_n                (rst_n),
      .queue_available      (queue_available),
      .queue_settled        (queue_settled),
      .queue_admit          (queue_admit),
      .queue_discard        (queue_discard),
      .queue_read           (queue_read),
      .queue_read_beat      (queue_read_beat),
      .queue_read_last      (queue_read_last),
      .queue_read_data      (896'd0),
      .ring_open            (ring_open),
      .ring_room            (ring_room),
      .ring_alloc           (ring_alloc),
      .ring_base            (ring_base),
      .ring_admit           (ring_admit),
      .ring_refuse          (ring_refuse),
      .ring_response_valid  (ring_response_valid),
      .ring_response_code   (ring_response_code),
      .m_axi_awvalid        (awvalid),
      .m_axi_awready        (awready),
      .m_axi_awid           (awid),
      .m_axi_awaddr         (awaddr),
      .m_axi_awlen          (awlen),
      .m_axi_awsize         (awsize),
      .m_axi_awburst        (awburst),
      .m_axi_awcache        (awcache),
      .m_axi_awprot         (awprot),
      .m_axi_wvalid         (wvalid),
      .m_axi_wready         (wready),
      .m_axi_wdata          (wdata),
      .m_axi_wstrb          (wstrb),
      .m_axi_wlast          (wlast),
      .m_axi_bvalid         (bvalid),
      .m_axi_bready         (bready),
      .m_axi_bid            (bid),
      .m_axi_bresp          (bresp),
      .issue_push           (issue_push),
      .issue_address_pointer(issue_address_pointer),
      .issue_ring           (issue_ring),
      .issue_address        (issue_address),
      .axim_address         (axim_address),
      .axim_outstanding     (axim_outstanding)
  );

  // ENVIRONMENT
  // The memory answers a burst only after its address and last beat, in
  // order within an ID.
  reg initialized = 1'b0;
  reg [3:0] bursts_open[0:3];
  reg [3:0] bursts_unanswered;
  wire aw_taken = awvalid && awready;
  wire b_taken = bvalid && bready;
  wire last_taken = wvalid && wready && wlast;
  integer id;

  always @(posedge clk) begin
    initialized <= 1'b1;
    if (!rst_n) begin
      for (id = 0; id < 4; id = id + 1) bursts_open[id] <= 4'd0;
      bursts_unanswered <= 4'd0;
    end else begin
      for (id = 0; id < 4; id = id + 1) begin
        bursts_open[id] <= bursts_open[id] + {3'd0, aw_taken && awid == id} -
            {3'd0, b_taken && bid == id};
      end
      bursts_unanswered <= bursts_unanswered + {3'd0, last_taken} - {3'd0, b_taken};
    end
  end

  always @(*) begin
    if (!initialized) assume (!rst_n);
    assume (!bvalid || (bursts_open[bid] != 4'd0 && bursts_unanswered != 4'd0));
  end

  // EXPECTED BURSTS OF RING 0
  reg [25:0] expected[0:FIFO_DEPTH-1];
  reg [4:0] expected_count;
  reg [3:0] expected_head;
  reg [3:0] expected_tail;
  reg [2:0] response_expected;
  wire aw_ring0 = aw_taken && awid == 2'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      expected_count <= 5'd0;
      expected_head <= 4'd0;
      expected_tail <= 4'd0;
      response_expected <= 3'd0;
    end else begin
      if (ring_admit[0]) begin
        expected[expected_tail] <= ring_base[25:0] + {10'd0, ring_alloc[15:0]};
        expected_tail <= expected_tail + 4'd1;
      end
      if (aw_ring0) expected_head <= expected_head + 4'd1;
      expected_count <= expected_count + {4'd0, ring_admit[0]} - {4'd0, aw_ring0};
      response_expected <= b_taken && bid != 2'd3 ? 3'd1 << bid : 3'd0;
    end
  end

  // PROPERTIES
  // Every record admitted to ring 0 is written by exactly one burst, in
  // admission order, at its ring slot, and every response reaches its ring.
  always @(*) begin
    if (initialized && rst_n) begin
      burst_expected : assert (!aw_ring0 || expected_count != 5'd0);
      burst_in_order : assert (!aw_ring0 || awaddr == {expected[expected_head], 6'd0});
      burst_id : assert (!awvalid || awid != 2'd3);
      response_routed : assert (ring_response_valid == response_expected);
    end
  end

  // INDUCTION INVARIANTS
  // Records of ring 0 waiting in the issue queue or on the address channel
  // match the expected addresses, oldest first.
  integer slot;
  reg [2:0] issue_entry;
  reg [4:0] waiting;
  reg [3:0] waiting_index;
  reg issue_match;
  wire [2:0] issue_count = issue_push - issue_address_pointer;
  wire aw_waiting = awvalid && awid == 2'd0;

  always @(*) begin
    waiting = {4'd0, aw_waiting};
    issue_match = !aw_waiting || axim_address == expected[expected_head];
    for (slot = 0; slot < 4; slot = slot + 1) begin
      issue_entry = issue_address_pointer + slot[2:0];
      if (slot < issue_count && issue_ring[issue_entry[1:0]*2+:2] == 2'd3) begin
        issue_match = 1'b0;
      end
      if (slot < issue_count && issue_ring[issue_entry[1:0]*2+:2] == 2'd0) begin
        waiting_index = expected_head + waiting[3:0];
        if (issue_address[issue_entry[1:0]*26+:26] != expected[waiting_index]) begin
          issue_match = 1'b0;
        end
        waiting = waiting + 5'd1;
      end
    end
  end

  always @(*) begin
    if (initialized && rst_n) begin
      assert (expected_count == waiting && expected_count <= 5'd8);
      assert (expected_tail - expected_head == expected_count[3:0]);
      assert (issue_match);
      assert (issue_count <= 3'd4);
      assert (axim_outstanding <= 4'd8 && bursts_open[3] == 4'd0);
      assert (bursts_open[0] <= 4'd8 && bursts_open[1] <= 4'd8 && bursts_open[2] <= 4'd8);
      assert ({4'd0, axim_outstanding} == {5'd0, issue_count} + {7'd0, awvalid} +
              {4'd0, bursts_open[0]} + {4'd0, bursts_open[1]} + {4'd0, bursts_open[2]});
    end
  end

endmodule
