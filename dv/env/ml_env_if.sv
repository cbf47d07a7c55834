`timescale 1ps / 1ps

interface ml_axil_if (
    input logic clk,
    input logic rst_n
);
  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
endinterface

interface ml_axi_if (
    input logic clk,
    input logic rst_n
);
  logic         awvalid;
  logic         awready;
  logic [  1:0] awid;
  logic [ 31:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         wvalid;
  logic         wready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  1:0] bid;
  logic [  1:0] bresp;
endinterface

interface ml_rf_if (
    input logic clk_sample
);
  logic [3:0] l1_i;
  logic [3:0] l1_q;
  logic [3:0] l2_i;
  logic [3:0] l2_q;
  logic [3:0] l5_i;
  logic [3:0] l5_q;
endinterface
