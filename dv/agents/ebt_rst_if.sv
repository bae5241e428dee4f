// ebt_rst_if: the block's resets as the testbench drives them: core reset and one reset per
// port (index 1 unused on Compact), all active low. The testbench top drives the power-up
// reset through it; the environment's reset_block task asserts and releases it mid-run.
// Latency:  none (variables read by the top).
// Handshakes: none; the environment drives on the falling core clock edge.
`timescale 1ns / 1ps
interface ebt_rst_if (
  input logic clk
);
  logic       core_rst_n;
  logic [1:0] port_rst_n;
endinterface
