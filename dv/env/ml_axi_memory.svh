typedef struct {
  bit [1:0]    id;
  bit [31:0]   address;
  bit [1:0]    response;
  int unsigned number;
  int unsigned ready_cycle;
} ml_burst_t;

class ml_axi_memory;
  virtual ml_axi_if vif;
  ml_random random;
  bit [127:0] beats[bit [31:0]];
  bit protect[bit [31:0]];  // committed records not yet read
  int unsigned aw_ready_percent = 60;
  int unsigned w_ready_percent = 60;
  int unsigned b_valid_percent = 60;
  int unsigned b_delay_max = 8;
  bit stall = 0;  // hold every ready low

  // ERROR INJECTION
  int error_burst = -1;  // number of the burst in address order
  bit [1:0] error_response = ML_AXI_RESP_SLVERR;

  // COUNTS
  int unsigned bursts_accepted = 0;
  int unsigned bursts_responded = 0;
  int unsigned cycle = 0;
  int unsigned max_outstanding = 0;

  ml_burst_t address_queue[$];
  bit [127:0] data_queue[$];
  bit last_queue[$];
  ml_burst_t response_queue[$];
  ml_burst_t history[$];

  // PREVIOUS CYCLE, FOR STABILITY CHECKS
  bit aw_waiting = 0;
  bit w_waiting = 0;
  bit b_waiting = 0;
  bit [31:0] aw_address_held;
  bit [1:0] aw_id_held;
  bit [127:0] w_data_held;
  bit w_last_held;
  localparam time SETTLE = 10;

  function new(virtual ml_axi_if vif, longint unsigned seed);
    this.vif = vif;
    random   = new(seed);
  endfunction

  function bit [511:0] read_record(bit [31:0] address);
    bit [511:0] record;
    for (int beat = 0; beat < ML_RECORD_BEATS; beat++) begin
      bit [31:0] beat_address = address + 32'(16 * beat);
      record[128*beat+:128] = beats.exists(beat_address) ? beats[beat_address] : '0;
    end
    return record;
  endfunction

  function void fill(bit [31:0] address, int unsigned records, bit [127:0] pattern);
    for (int unsigned index = 0; index < records * ML_RECORD_BEATS; index++)
    beats[address+32'(16*index)] = pattern;
  endfunction

  function void reset_state();
    address_queue.delete();
    data_queue.delete();
    last_queue.delete();
    response_queue.delete();
    protect.delete();
    aw_waiting = 0;
    w_waiting = 0;
    b_waiting = 0;
    vif.awready = 0;
    vif.wready = 0;
    vif.bvalid = 0;
    vif.bid = 0;
    vif.bresp = 0;
  endfunction

  function void check_address(bit [1:0] id, bit [31:0] address);
    check_equal("awlen", vif.awlen, ML_RECORD_BEATS - 1);
    check_equal("awsize", vif.awsize, 4);
    check_equal("awburst", vif.awburst, 1);
    check_equal("awcache", vif.awcache, 4'b0011);
    check_equal("awprot", vif.awprot, 0);
    check_equal("awaddr alignment", address[5:0], 0);
    check(id < ML_RINGS, $sformatf("awid %0d names no ring", id));
    if (protect.exists(address))
      fail($sformatf("ring %0d overwrites unread record at 0x%08h", id, address));
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        if (vif.awvalid || vif.wvalid) fail("AXI4 manager active during core reset");
        reset_state();
        continue;
      end

      // STABILITY
      if (aw_waiting && !(vif.awvalid && vif.awaddr == aw_address_held && vif.awid == aw_id_held))
        fail("awvalid or its payload changed before awready");
      if (w_waiting && !(vif.wvalid && vif.wdata == w_data_held && vif.wlast == w_last_held))
        fail("wvalid or its payload changed before wready");

      // READY AND RESPONSE
      vif.awready = !stall && random.chance(aw_ready_percent);
      vif.wready  = !stall && random.chance(w_ready_percent);
      if (!b_waiting) begin
        vif.bvalid = 0;
        if (response_queue.size() != 0 && response_queue[0].ready_cycle <= cycle && random.chance(
                b_valid_percent
            )) begin
          vif.bvalid = 1;
          vif.bid = response_queue[0].id;
          vif.bresp = response_queue[0].response;
        end
      end
      #SETTLE;

      // ADDRESS
      aw_waiting = vif.awvalid && !vif.awready;
      aw_address_held = vif.awaddr;
      aw_id_held = vif.awid;
      if (vif.awvalid && vif.awready) begin
        ml_burst_t burst;
        burst.id = vif.awid;
        burst.address = vif.awaddr;
        burst.number = bursts_accepted;
        burst.response = int'(bursts_accepted) == error_burst ? error_response : ML_AXI_RESP_OKAY;
        burst.ready_cycle = cycle + random.range(1, b_delay_max);
        check_address(burst.id, burst.address);
        address_queue.push_back(burst);
        bursts_accepted++;
      end

      // DATA
      w_waiting   = vif.wvalid && !vif.wready;
      w_data_held = vif.wdata;
      w_last_held = vif.wlast;
      if (vif.wvalid && vif.wready) begin
        check_equal("wstrb", vif.wstrb, 16'hFFFF);
        data_queue.push_back(vif.wdata);
        last_queue.push_back(vif.wlast);
      end
      while (address_queue.size() != 0 && data_queue.size() >= ML_RECORD_BEATS) begin
        ml_burst_t burst = address_queue.pop_front();
        for (int beat = 0; beat < ML_RECORD_BEATS; beat++) begin
          bit [127:0] data = data_queue.pop_front();
          bit last = last_queue.pop_front();
          check_equal("wlast", last, beat == ML_RECORD_BEATS - 1);
          beats[burst.address+32'(16*beat)] = burst.response == ML_AXI_RESP_OKAY ? data :
              {4{32'hBAD0_BAD0}};
        end
        response_queue.push_back(burst);
        if (response_queue.size() > max_outstanding) max_outstanding = response_queue.size();
      end

      // RESPONSE
      b_waiting = vif.bvalid && !vif.bready;
      if (vif.bvalid && vif.bready) begin
        history.push_back(response_queue.pop_front());
        bursts_responded++;
      end
    end
  endtask
endclass
