// ebt_rxclass_bind: attaches ebt_rxclass_chk to every ebt_rxclass instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_rxclass ebt_rxclass_chk u_chk (.*);

bind ebt_rxclass_lookup ebt_rxclass_lookup_chk u_lookup_chk (.*);
