// ebt_rxem_chk: concurrent assertions on the boundary of the unit ebt_rxem, bound to every
//           instance.
// Function: a register request arrives only while none is outstanding and every answer
//           closes the one outstanding; each port's lookup result comes two cycles after its
//           lookup, and a lookup's key is known; a function's walk busy rises only after its
//           flr_active was high.
// Latency:  checker only.
// Handshakes: observes the lookup, register and walk-busy signals of the unit.
module ebt_rxem_chk
  import ebt_pkg::*;
  import ebt_rxem_pkg::*;
#(
  parameter int unsigned NumPorts = 2,
  parameter int unsigned NumFunc  = 64
) (
  input logic                       core_clk,
  input logic                       core_rst_n,
  input logic        [NumPorts-1:0] lk_valid,
  input ebt_em_key_t [NumPorts-1:0] lk_key,
  input logic        [NumPorts-1:0] res_valid,
  input logic                       rxclass_rxem_req_valid,
  input logic                       rxem_rxclass_rsp_valid,
  input logic        [ NumFunc-1:0] flr_active,
  input logic        [ NumFunc-1:0] rxem_rxclass_walk_busy
);

  // Assertions sample the asynchronous reset as their disable condition, which is not a
  // synchronous use of the reset in the design.
  /* verilator lint_off SYNCASYNCNET */

  logic req_open;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      req_open <= 1'b0;
    end else if (rxclass_rxem_req_valid) begin
      req_open <= 1'b1;
    end else if (rxem_rxclass_rsp_valid) begin
      req_open <= 1'b0;
    end
  end

  a_req_one :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    rxclass_rxem_req_valid |-> !req_open);

  a_rsp_open :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    rxem_rxclass_rsp_valid |-> req_open && !rxclass_rxem_req_valid);

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    a_res_timing :
    assert property (@(posedge core_clk) disable iff (!core_rst_n) ##2 (res_valid[p] == $past(
      lk_valid[p], 2
    )));

    a_key_known :
    assert property (@(posedge core_clk) disable iff (!core_rst_n) lk_valid[p] |-> !$isunknown(
      lk_key[p]
    ));
  end

  for (genvar f = 0; f < NumFunc; f++) begin : g_func
    a_busy_after_flr :
    assert property (@(posedge core_clk) disable iff (!core_rst_n) $rose(
      rxem_rxclass_walk_busy[f]
    ) |-> $past(
      flr_active[f]
    ));
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
