// ebt_rxem_bind: attaches ebt_rxem_chk to every ebt_rxem instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_rxem ebt_rxem_chk #(
  .NumPorts(NumPorts),
  .NumFunc (NumFunc)
) u_rxem_chk (
  .core_clk              (core_clk),
  .core_rst_n            (core_rst_n),
  .lk_valid              (lk_valid),
  .lk_key                (lk_key),
  .res_valid             (res_valid),
  .rxclass_rxem_req_valid(rxclass_rxem_req_valid),
  .rxem_rxclass_rsp_valid(rxem_rxclass_rsp_valid),
  .flr_active            (flr_active),
  .rxem_rxclass_walk_busy(rxem_rxclass_walk_busy)
);
