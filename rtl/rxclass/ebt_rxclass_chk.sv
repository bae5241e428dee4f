// ebt_rxclass_chk: concurrent assertions of ebt_rxclass, bound to every instance.
// Function: a filter command starts only while the engine is idle; the register target
//           answers only requests it accepted, one at a time. The per-port output checks are
//           in ebt_rxclass_lookup_chk.
// Latency:  checker only.
// Handshakes: observes the unit's channels.
module ebt_rxclass_chk (
  input logic core_clk,
  input logic core_rst_n,
  input logic regs_rxclass_req_valid,
  input logic regs_rxclass_req_ready,
  input logic rxclass_regs_rsp_valid,
  input logic cmd_start,
  input logic cmd_busy
);

  // Assertions sample the asynchronous reset as their disable condition, which is not a
  // synchronous use of the reset in the design.
  /* verilator lint_off SYNCASYNCNET */

  a_cmd_idle :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) cmd_start |-> !cmd_busy);

  // Requests accepted minus responses given: 0 or 1 (one request at a time).
  logic [1:0] reg_open;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      reg_open <= '0;
    end else begin
      reg_open <= reg_open + 2'(regs_rxclass_req_valid && regs_rxclass_req_ready) -
                  2'(rxclass_regs_rsp_valid);
    end
  end

  a_rsp_open :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    rxclass_regs_rsp_valid |-> (reg_open == 2'd1));

  a_one_open :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    regs_rxclass_req_valid && regs_rxclass_req_ready |-> (reg_open == 2'd0) ||
      ((reg_open == 2'd1) && rxclass_regs_rsp_valid));

  /* verilator lint_on SYNCASYNCNET */

endmodule
