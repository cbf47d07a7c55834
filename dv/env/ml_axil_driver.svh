class ml_axil_driver;
  virtual ml_axil_if vif;
  semaphore          lock;
  ml_random          random;
  int unsigned       max_delay      = 3;  // cycles before a valid is raised
  int unsigned       ready_percent  = 75;  // bready and rready
  int unsigned       timeout_cycles = 100000;
  int unsigned       accesses       = 0;
  localparam time SETTLE = 10;

  function new(virtual ml_axil_if vif, longint unsigned seed);
    this.vif = vif;
    lock = new(1);
    random = new(seed);
  endfunction

  task idle();
    vif.awvalid = 0;
    vif.awaddr  = 0;
    vif.awprot  = 0;
    vif.wvalid  = 0;
    vif.wdata   = 0;
    vif.wstrb   = 0;
    vif.bready  = 0;
    vif.arvalid = 0;
    vif.araddr  = 0;
    vif.arprot  = 0;
    vif.rready  = 0;
  endtask

  // The handshake is judged just after the falling edge, where every subordinate output is
  // stable until the rising edge that completes the transfer.
  task write(input bit [15:0] address, input bit [31:0] data, output bit [1:0] response,
             input bit [3:0] strobe = 4'hF);
    int unsigned aw_wait, w_wait, cycles;
    bit aw_done, w_done, b_done;

    lock.get();
    accesses++;
    aw_wait = random.range(0, max_delay);
    w_wait  = random.range(0, max_delay);
    aw_done = 0;
    w_done  = 0;
    b_done  = 0;
    cycles  = 0;
    while (!b_done) begin
      @(negedge vif.clk);
      cycles++;
      if (cycles > timeout_cycles) begin
        fail($sformatf("AXI4-Lite write to 0x%04h timed out", address));
        break;
      end

      vif.awvalid = !aw_done && aw_wait == 0;
      vif.awaddr  = address;
      vif.awprot  = 3'(random.next());
      vif.wvalid  = !w_done && w_wait == 0;
      vif.wdata   = data;
      vif.wstrb   = strobe;
      vif.bready  = random.chance(ready_percent);
      if (aw_wait != 0) aw_wait--;
      if (w_wait != 0) w_wait--;
      #SETTLE;

      if (vif.bvalid && !(aw_done && w_done)) fail("AXI4-Lite bvalid before address and data");
      if (vif.bvalid && vif.bready && aw_done && w_done) begin
        response = vif.bresp;
        b_done   = 1;
      end
      if (vif.awvalid && vif.awready) aw_done = 1;
      if (vif.wvalid && vif.wready) w_done = 1;
    end
    @(negedge vif.clk);
    vif.awvalid = 0;
    vif.wvalid  = 0;
    vif.bready  = 0;
    lock.put();
  endtask

  task read(input bit [15:0] address, output bit [31:0] data, output bit [1:0] response);
    int unsigned ar_wait, cycles;
    bit ar_done, r_done;

    lock.get();
    accesses++;
    ar_wait = random.range(0, max_delay);
    ar_done = 0;
    r_done  = 0;
    cycles  = 0;
    while (!r_done) begin
      @(negedge vif.clk);
      cycles++;
      if (cycles > timeout_cycles) begin
        fail($sformatf("AXI4-Lite read of 0x%04h timed out", address));
        data = 32'hDEAD_BEEF;
        response = 2'b11;
        break;
      end

      vif.arvalid = !ar_done && ar_wait == 0;
      vif.araddr  = address;
      vif.arprot  = 3'(random.next());
      vif.rready  = random.chance(ready_percent);
      if (ar_wait != 0) ar_wait--;
      #SETTLE;

      if (vif.rvalid && !ar_done) fail("AXI4-Lite rvalid before the address");
      if (vif.rvalid && vif.rready && ar_done) begin
        data = vif.rdata;
        response = vif.rresp;
        r_done = 1;
      end
      if (vif.arvalid && vif.arready) ar_done = 1;
    end
    @(negedge vif.clk);
    vif.arvalid = 0;
    vif.rready  = 0;
    lock.put();
  endtask

  // Address phase alone, data phase some cycles later; both must wait for each other.
  task write_split(input bit [15:0] address, input bit [31:0] data, input int unsigned gap,
                   input bit data_first, output bit [1:0] response, output bit early_accept);
    int unsigned cycles;
    bit aw_done, w_done, b_done;

    lock.get();
    accesses++;
    aw_done = 0;
    w_done = 0;
    b_done = 0;
    cycles = 0;
    early_accept = 0;
    while (!b_done) begin
      @(negedge vif.clk);
      cycles++;
      if (cycles > timeout_cycles) begin
        fail($sformatf("AXI4-Lite split write to 0x%04h timed out", address));
        break;
      end

      vif.awvalid = !aw_done && (data_first ? cycles > gap : 1'b1);
      vif.awaddr  = address;
      vif.wvalid  = !w_done && (data_first ? 1'b1 : cycles > gap);
      vif.wdata   = data;
      vif.wstrb   = 4'hF;
      vif.bready  = 1;
      #SETTLE;

      if (vif.bvalid && aw_done && w_done) begin
        response = vif.bresp;
        b_done   = 1;
      end
      if (cycles <= gap && ((vif.awvalid && vif.awready) || (vif.wvalid && vif.wready)))
        early_accept = 1;
      if (vif.awvalid && vif.awready) aw_done = 1;
      if (vif.wvalid && vif.wready) w_done = 1;
    end
    @(negedge vif.clk);
    vif.awvalid = 0;
    vif.wvalid  = 0;
    vif.bready  = 0;
    lock.put();
  endtask
endclass
