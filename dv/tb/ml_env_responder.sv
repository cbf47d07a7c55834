`timescale 1ps / 1ps

// Behavioral AXI4-Lite register file and AXI4 record writer for the environment self-test
module ml_env_responder (
    ml_axil_if axil,
    ml_axi_if  axi
);
  import ml_env_pkg::*;

  // AXI4-LITE REGISTER FILE
  // Sixteen registers at 0x000; every other address answers SLVERR.
  logic [31:0] registers     [16];
  logic        have_address;
  logic        have_data;
  logic [15:0] write_address;
  logic [31:0] write_data;
  logic [ 3:0] write_strobe;

  always @(posedge axil.clk or negedge axil.rst_n) begin
    if (!axil.rst_n) begin
      axil.awready <= 0;
      axil.wready <= 0;
      axil.bvalid <= 0;
      axil.bresp <= 0;
      axil.arready <= 0;
      axil.rvalid <= 0;
      axil.rdata <= 0;
      axil.rresp <= 0;
      have_address <= 0;
      have_data <= 0;
      for (int index = 0; index < 16; index++) registers[index] <= 0;
    end else begin
      axil.awready <= 0;
      axil.wready  <= 0;
      axil.arready <= 0;

      // WRITE
      if (axil.bvalid && axil.bready) axil.bvalid <= 0;
      if (axil.awvalid && axil.wvalid && axil.awready && axil.wready) begin
        axil.bvalid <= 1;
        if (axil.awaddr[15:6] == 0 && axil.wstrb == 4'hF) begin
          registers[axil.awaddr[5:2]] <= axil.wdata;
          axil.bresp <= ML_AXI_RESP_OKAY;
        end else axil.bresp <= ML_AXI_RESP_SLVERR;
      end else if (!axil.bvalid && axil.awvalid && axil.wvalid && ($urandom % 2 == 0)) begin
        axil.awready <= 1;
        axil.wready  <= 1;
      end

      // READ
      if (axil.rvalid && axil.rready) axil.rvalid <= 0;
      if (axil.arvalid && axil.arready) begin
        axil.rvalid <= 1;
        axil.rdata  <= axil.araddr[15:6] == 0 ? registers[axil.araddr[5:2]] : 32'h0;
        axil.rresp  <= axil.araddr[15:6] == 0 ? ML_AXI_RESP_OKAY : ML_AXI_RESP_SLVERR;
      end else if (!axil.rvalid && axil.arvalid && ($urandom % 3 == 0)) axil.arready <= 1;
    end
  end

  // AXI4 RECORD WRITER
  // Writes record k of a test pattern to 0x100 + 64k, address and data phases independent.
  int unsigned records_to_send = 0;
  int unsigned addresses_sent = 0;
  int unsigned beats_sent = 0;
  int unsigned responses = 0;
  logic [1:0] response_log[$];

  function automatic logic [127:0] pattern(int unsigned record, int unsigned beat);
    return {32'(record), 32'(beat), 32'hA5A5_0000 | 32'(record), ~32'(record * 4 + beat)};
  endfunction

  int unsigned next_address;
  int unsigned next_beat;

  always @(posedge axi.clk or negedge axi.rst_n) begin
    if (!axi.rst_n) begin
      axi.awvalid <= 0;
      axi.wvalid  <= 0;
      axi.bready  <= 0;
    end else begin
      if (axi.awvalid && axi.awready) addresses_sent <= addresses_sent + 1;
      if (axi.wvalid && axi.wready) beats_sent <= beats_sent + 1;
      if (axi.bvalid && axi.bready) begin
        responses <= responses + 1;
        response_log.push_back(axi.bresp);
        if (axi.bid != 2'(responses % 3)) fail("bid out of order");
      end

      if (!(axi.awvalid && !axi.awready)) begin
        next_address = addresses_sent + (axi.awvalid ? 1 : 0);
        axi.awvalid <= next_address < records_to_send && ($urandom % 2 == 0);
        axi.awid <= 2'(next_address % 3);
        axi.awaddr <= 32'h100 + 32'(64 * next_address);
      end
      if (!(axi.wvalid && !axi.wready)) begin
        next_beat = beats_sent + (axi.wvalid ? 1 : 0);
        axi.wvalid <= next_beat < 4 * records_to_send && ($urandom % 4 != 0);
        axi.wdata  <= pattern(next_beat / 4, next_beat % 4);
        axi.wlast  <= next_beat % 4 == 3;
      end
      axi.bready <= ($urandom % 3 != 0);
    end
  end

  initial begin
    axi.awlen = 3;
    axi.awsize = 4;
    axi.awburst = 1;
    axi.awcache = 4'b0011;
    axi.awprot = 0;
    axi.wstrb = 16'hFFFF;
    axi.awid = 0;
    axi.awaddr = 0;
    axi.wdata = 0;
    axi.wlast = 0;
  end
endmodule
