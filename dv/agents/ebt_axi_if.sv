// ebt_axi_if: AXI4 signal bundle between the block's manager port and the testbench memory.
// Function: carries every AW/W/B/AR/R signal at the widest configuration (512-bit data);
//           the testbench connects the low DataW bits in a narrower configuration.
// Latency:  none (wires).
// Handshakes: AXI4; the testbench drives on the falling core clock edge and samples after it.
`timescale 1ns / 1ps
interface ebt_axi_if (
  input logic clk,
  input logic rst_n
);
  logic         awvalid;
  logic         awready;
  logic [  7:0] awid;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic [ 15:0] awuser;
  logic         wvalid;
  logic         wready;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  7:0] bid;
  logic [  1:0] bresp;
  logic         arvalid;
  logic         arready;
  logic [  7:0] arid;
  logic [ 63:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic [ 15:0] aruser;
  logic         rvalid;
  logic         rready;
  logic [  7:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
endinterface
