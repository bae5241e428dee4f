// ebt_rxem_table_bind: attaches ebt_rxem_table_chk to every ebt_rxem_table instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_rxem_table ebt_rxem_table_chk #(
  .NumPorts(NumPorts),
  .NumFunc (NumFunc),
  .Slots   (Slots),
  .UsedW   (ebt_rxem_pkg::EM_USED_W)
) u_em_chk (.*);
