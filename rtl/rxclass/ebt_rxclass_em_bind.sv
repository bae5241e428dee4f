// ebt_rxclass_em_bind: attaches ebt_rxclass_em_chk to every ebt_rxclass_em instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_rxclass_em ebt_rxclass_em_chk #(
  .NumPorts(NumPorts),
  .NumFunc (NumFunc),
  .Slots   (Slots),
  .UsedW   (ebt_rxclass_em_pkg::EM_USED_W)
) u_em_chk (.*);
