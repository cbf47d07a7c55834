module ml_host_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic [ 15:0] s_axil_awaddr,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic [ 31:0] s_axil_rdata,
    input logic [  1:0] s_axil_rresp,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [  1:0] m_axi_awid,
    input logic [ 31:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [127:0] m_axi_wdata,
    input logic [ 15:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  1:0] m_axi_bid,
    input logic         meas_record_valid,
    input logic [  1:0] meas_record_beat,
    input logic         meas_record_ready,
    input logic         loop_record_valid,
    input logic [  1:0] loop_record_beat,
    input logic         loop_record_ready,
    input logic         irq
);

  default clocking @(posedge clk);
  endclocking

  // RESET
  always @(posedge clk) begin
    if (!rst_n) begin
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
              !s_axil_rvalid)
      else $error("AXI4-Lite handshake output high in reset");
      assert (!m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
      else $error("AXI4 manager active in reset");
      assert (!irq)
      else $error("irq high in reset");
    end
  end

  default disable iff (!rst_n);

  // AXI4-LITE HANDSHAKES
  assert property (s_axil_awready |-> s_axil_awvalid && s_axil_wvalid && s_axil_wready)
  else $error("write address taken without its data");

  assert property (s_axil_wready |-> s_axil_awready)
  else $error("write data taken without its address");

  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("B response changed while stalled");

  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("R response changed while stalled");

  assert property (s_axil_rvalid && s_axil_rresp != 2'b00 |-> s_axil_rdata == 32'd0)
  else $error("read error carries data");

  int axil_writes_open;
  int axil_reads_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_writes_open <= 0;
      axil_reads_open  <= 0;
    end else begin
      axil_writes_open <= axil_writes_open + int'(s_axil_awvalid && s_axil_awready) -
          int'(s_axil_bvalid && s_axil_bready);
      axil_reads_open <= axil_reads_open + int'(s_axil_arvalid && s_axil_arready) -
          int'(s_axil_rvalid && s_axil_rready);
    end
  end

  assert property (s_axil_bvalid |-> axil_writes_open == 1)
  else $error("B response without an open write");

  assert property (s_axil_rvalid |-> axil_reads_open == 1)
  else $error("R response without an open read");

  assert property (axil_writes_open + axil_reads_open <= 1)
  else $error("more than one register access open");

  // AXI4 MANAGER HANDSHAKES
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awid
  ))
  else $error("AW payload changed while stalled");

  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ))
  else $error("W payload changed while stalled");

  assert property (m_axi_awvalid |-> m_axi_awlen == 8'd3 && m_axi_awsize == 3'd4 &&
      m_axi_awburst == 2'b01 && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0 &&
      m_axi_awaddr[5:0] == 6'd0 && m_axi_awid != 2'd3)
  else $error("AW burst attributes wrong");

  assert property (m_axi_wvalid |-> m_axi_wstrb == 16'hFFFF)
  else $error("partial write strobe");

  int axi_beat;
  int axi_bursts_written;
  int axi_responses;
  int axi_open[4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_beat <= 0;
      axi_bursts_written <= 0;
      axi_responses <= 0;
      for (int id = 0; id < 4; id++) axi_open[id] <= 0;
    end else begin
      if (m_axi_wvalid && m_axi_wready) begin
        axi_beat <= m_axi_wlast ? 0 : axi_beat + 1;
        if (m_axi_wlast) axi_bursts_written <= axi_bursts_written + 1;
      end
      if (m_axi_bvalid && m_axi_bready) axi_responses <= axi_responses + 1;
      for (int id = 0; id < 4; id++) begin
        axi_open[id] <= axi_open[id] +
            int'(m_axi_awvalid && m_axi_awready && int'(m_axi_awid) == id) -
            int'(m_axi_bvalid && m_axi_bready && int'(m_axi_bid) == id);
      end
    end
  end

  assert property (m_axi_wvalid |-> m_axi_wlast == (axi_beat == 3))
  else $error("wlast not on the fourth beat");

  assert property (m_axi_bvalid && m_axi_bready |->
      axi_open[m_axi_bid] > 0 && axi_bursts_written > axi_responses)
  else $error("B response without a complete write");

  // RECORD READY
  // ml_time and the loop processor send beat 0 on the ready of the cycle
  // before, so their intakes may lower ready only in the cycle after taking
  // beat 3 of a record. A record is taken when its beat 0 meets ready high.
  logic meas_record_taken;
  logic loop_record_taken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_record_taken <= 1'b0;
      loop_record_taken <= 1'b0;
    end else begin
      if (meas_record_valid && meas_record_beat == 2'd0) meas_record_taken <= meas_record_ready;
      if (loop_record_valid && loop_record_beat == 2'd0) loop_record_taken <= loop_record_ready;
    end
  end

  assert property (meas_record_ready &&
      !(meas_record_valid && meas_record_beat == 2'd3 && meas_record_taken) |=> meas_record_ready)
  else $error("meas_record_ready fell without beat 3 of a taken record");

  assert property (loop_record_ready &&
      !(loop_record_valid && loop_record_beat == 2'd3 && loop_record_taken) |=> loop_record_ready)
  else $error("loop_record_ready fell without beat 3 of a taken record");

  // COVER POINTS
  cover_host_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && s_axil_bready && s_axil_bresp == 2'b10);

  cover_host_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rready && s_axil_rresp == 2'b10);

  cover_host_memory_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready);

  cover_host_irq_rise :
  cover property (@(posedge clk) disable iff (!rst_n) irq && !$past(irq));

endmodule

// Ring index invariants, bound into every ring.
module ml_host_ring_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        ring_enable,
    input logic        ring_halted,
    input logic [15:0] ring_size,
    input logic [15:0] ring_write,
    input logic [15:0] ring_read,
    input logic [15:0] ring_alloc_index,
    input logic [ 3:0] ring_inflight
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic int ring_distance(int unsigned from, int unsigned to, int unsigned size);
    return (to >= from) ? int'(to - from) : int'(to + size - from);
  endfunction

  // The writer never reaches the reader, counting records in flight.
  assert property (ring_enable && !ring_halted |-> ring_distance(
      32'(ring_read), 32'(ring_write), 32'(ring_size)
  ) + int'(ring_inflight) <= int'(ring_size) - 1)
  else $error("ring writer passed the reader");

  assert property (ring_enable && !ring_halted |->
      ring_alloc_index == 16'((32'(ring_write) + 32'(ring_inflight)) % 32'(ring_size)))
  else $error("ring allocation index out of step with write index and records in flight");

  assert property (ring_enable |-> ring_write < ring_size && ring_read < ring_size)
  else $error("ring index outside the ring");

  // COVER POINTS
  cover_host_ring_halted :
  cover property (@(posedge clk) disable iff (!rst_n) ring_halted);

  // Only an enabled ring counts, so that an idle ring cannot meet the condition.
  cover_host_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) ring_enable && $past(
      ring_write
  ) == ring_size - 16'd1 && ring_write == 16'd0);

endmodule

// Write-one-to-clear interrupt status, an event winning over a clear.
module ml_host_irq_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [30:0] irq_status,
    input logic [30:0] irq_clear,
    input logic [30:0] irq_event
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  assert property (irq_status == $past((irq_status & ~irq_clear) | irq_event) || $past(!rst_n))
  else $error("interrupt status not set by event or cleared by write");

  assert property (|irq_event |=> (irq_status & $past(irq_event)) == $past(irq_event))
  else $error("interrupt event lost");

endmodule

bind ml_host ml_host_checker u_host_checker (.*);

bind ml_host_ring ml_host_ring_checker u_ring_checker (.*);

bind ml_host_irq ml_host_irq_checker u_irq_checker (.*);

// One unit access at a time, each answered exactly once.
module ml_host_units_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       unit_start,
    input logic       unit_waiting,
    input logic       unit_done,
    input logic [2:0] fe_reg_request,
    input logic       loop_reg_request,
    input logic       sym_reg_request,
    input logic       acq_reg_request,
    input logic       time_reg_request,
    input logic       table_reg_request,
    input logic [2:0] fe_reg_done,
    input logic       loop_reg_done,
    input logic       sym_reg_done,
    input logic       acq_reg_done,
    input logic       time_reg_done,
    input logic       table_reg_done
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire [7:0] requests = {
    table_reg_request, time_reg_request, acq_reg_request, sym_reg_request, loop_reg_request, fe_reg_request
  };
  wire [7:0] answers = {table_reg_done, time_reg_done, acq_reg_done, sym_reg_done, loop_reg_done, fe_reg_done};

  assert property ($onehot0(requests))
  else $error("more than one unit request in a cycle");

  assert property ($onehot0(answers))
  else $error("more than one unit answer in a cycle");

  assert property (unit_start |-> !unit_waiting)
  else $error("unit access started while one is open");

  assert property (|requests |-> unit_waiting)
  else $error("unit request outside an access");

  assert property (unit_done |-> !unit_waiting)
  else $error("unit access answered twice");

  cover property (unit_waiting && |answers);

endmodule

bind ml_host_units ml_host_units_checker u_units_checker (.*);

// Record accounting of one ring against a model of the ring rules.
module ml_host_ring_account_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        host_access_valid_s2,
    input logic        host_access_write_s2,
    input logic        host_select_ring_s2,
    input logic [15:0] host_access_address_s2,
    input logic [31:0] host_access_data_s2,
    input logic        ring_enable,
    input logic        ring_halted,
    input logic [15:0] ring_size,
    input logic [15:0] ring_read,
    input logic [15:0] ring_write,
    input logic [31:0] ring_drops,
    input logic [15:0] ring_alloc,
    input logic        ring_admit,
    input logic        ring_refuse,
    input logic [ 1:0] ring_intake_drop,
    input logic        ring_response_valid,
    input logic [ 1:0] ring_response_code
);

  `include "ml_regs.vh"

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // MODEL
  // Records admitted since the last enable or fault are live. Records in
  // flight at a fault or a restart, or admitted while halted, are dead and
  // become drops when their responses arrive, as does a response in the cycle
  // of a restart. The failed record is not a drop. R_SIZE takes a write only
  // while the ring is disabled with no live record.
  logic access_to_ring;
  logic enable_write;
  logic size_write;
  logic response_dead;
  logic response_live;
  logic response_okay;
  logic response_fault;
  int live;
  int dead;
  logic halted;
  logic [15:0] model_write;
  logic [15:0] model_alloc;
  logic [31:0] model_drops;
  logic [32:0] drops_sum;
  logic size_taken;
  logic [15:0] model_size;
  int level;

  assign access_to_ring = host_access_valid_s2 && host_access_write_s2 && host_select_ring_s2;
  assign enable_write = access_to_ring && host_access_address_s2[4:2] == RING_CTRL_OFFSET[4:2] &&
      host_access_data_s2[RING_ENABLE_BIT] && !ring_enable && ring_size >= 16'(RING_SIZE_MIN) &&
      ring_read < ring_size;
  assign size_write = access_to_ring && host_access_address_s2[4:2] == RING_SIZE_OFFSET[4:2];
  assign size_taken = size_write && !ring_enable && live == 0;
  assign response_dead = ring_response_valid && (dead != 0 || enable_write);
  assign response_live = ring_response_valid && dead == 0 && !enable_write;
  assign response_okay = response_live && !ring_response_code[1];
  assign response_fault = response_live && ring_response_code[1];
  assign drops_sum = 33'(model_drops) + 33'(ring_refuse) + 33'(ring_intake_drop[0]) +
      33'(ring_intake_drop[1]) + 33'(response_dead);
  assign level = ring_write >= ring_read ? int'(ring_write) - int'(ring_read) :
      int'(ring_write) + int'(ring_size) - int'(ring_read);

  function automatic logic [15:0] next_index(logic [15:0] index, logic [15:0] size);
    return index == size - 16'd1 ? 16'd0 : index + 16'd1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 0;
      dead <= 0;
      halted <= 1'b0;
      model_write <= '0;
      model_alloc <= '0;
      model_drops <= '0;
      model_size <= '0;
    end else begin
      if (size_taken) model_size <= host_access_data_s2[15:0];
      model_drops <= drops_sum > 33'hFFFF_FFFF ? 32'hFFFF_FFFF : drops_sum[31:0];
      if (enable_write) begin
        dead <= dead - int'(response_dead) + live - int'(response_live) + int'(ring_admit);
        live <= 0;
        halted <= 1'b0;
        model_write <= ring_read;
        model_alloc <= ring_read;
      end else begin
        if (response_fault) begin
          dead   <= live - 1 + int'(ring_admit);
          live   <= 0;
          halted <= 1'b1;
        end else if (halted) begin
          dead <= dead - int'(response_dead) + int'(ring_admit);
          live <= live - int'(response_live);
        end else begin
          dead <= dead - int'(response_dead);
          live <= live - int'(response_live) + int'(ring_admit);
        end
        if (response_okay && !halted) model_write <= next_index(model_write, ring_size);
        if (ring_admit) model_alloc <= next_index(model_alloc, ring_size);
      end
    end
  end

  // The writer never reaches the record at R_READ, and R_WRITE and R_DROPS
  // account for every record offered to the ring.
  ring_room_for_record :
  assert property (ring_admit && !halted |-> level + live < int'(ring_size) - 1);

  ring_admit_index :
  assert property (ring_admit |-> ring_alloc == model_alloc);

  ring_write_index :
  assert property (ring_write == model_write);

  ring_size_locked :
  assert property (ring_size == model_size);

  ring_drop_count :
  assert property (ring_drops == model_drops);

  ring_halt_state :
  assert property (ring_halted == halted);

endmodule

// Bursts of each ring issued in admission order at the admitted index.
module ml_host_burst_order_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [ 2:0] ring_admit,
    input logic [47:0] ring_alloc,
    input logic [77:0] ring_base,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [ 1:0] m_axi_awid,
    input logic [31:0] m_axi_awaddr
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [25:0] expected[3][16];
  logic [3:0] expected_head[3];
  int expected_count[3];
  logic burst;

  assign burst = m_axi_awvalid && m_axi_awready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ring = 0; ring < 3; ring++) begin
        expected_head[ring]  <= '0;
        expected_count[ring] <= 0;
      end
    end else begin
      for (int ring = 0; ring < 3; ring++) begin
        if (ring_admit[ring]) begin
          expected[ring][4'(expected_head[ring]+4'(expected_count[ring]))] <=
              ring_base[ring*26+:26] + {10'd0, ring_alloc[ring*16+:16]};
        end
        if (burst && int'(m_axi_awid) == ring) expected_head[ring] <= expected_head[ring] + 4'd1;
        expected_count[ring] <= expected_count[ring] + int'(ring_admit[ring]) -
            int'(burst && int'(m_axi_awid) == ring);
      end
    end
  end

  burst_ring :
  assert property (burst |-> m_axi_awid != 2'd3);

  burst_admitted :
  assert property (burst && m_axi_awid != 2'd3 |-> expected_count[m_axi_awid] != 0);

  burst_in_order :
  assert property (burst && m_axi_awid != 2'd3 |->
      m_axi_awaddr == {expected[m_axi_awid][expected_head[m_axi_awid]], 6'd0});

endmodule

bind ml_host_ring ml_host_ring_account_checker u_ring_account_checker (.*);

bind ml_host ml_host_burst_order_checker u_burst_order_checker (.*);
