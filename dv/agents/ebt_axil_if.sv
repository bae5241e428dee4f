// ebt_axil_if: AXI4-Lite signal bundle between the testbench register driver and the block.
// Function: 32-bit data, address at the widest configuration (18 bits); the testbench
//           connects the low RegAddrW bits.
// Latency:  none (wires).
// Handshakes: AXI4-Lite; the driver drives on the falling core clock edge.
`timescale 1ns / 1ps
interface ebt_axil_if (
  input logic clk,
  input logic rst_n
);
  logic        awvalid;
  logic        awready;
  logic [17:0] awaddr;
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
  logic [17:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
endinterface
