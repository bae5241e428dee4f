// ebt_axis_if: one AXI4-Stream direction of an Ethernet port (MAC side), port clock domain.
// Function: tdata/tkeep at the widest configuration (512 bits); tready is unused on RX.
// Latency:  none (wires).
// Handshakes: AXI4-Stream; the MAC agents drive on the falling port clock edge.
`timescale 1ns / 1ps
interface ebt_axis_if (
  input logic clk,
  input logic rst_n
);
  logic         tvalid;
  logic         tready;
  logic [511:0] tdata;
  logic [ 63:0] tkeep;
  logic         tlast;
  logic         tuser;
endinterface
