// ebt_rxparse_bind: attaches ebt_rxparse_chk to every ebt_rxparse instance and
// ebt_rxparse_status_chk to every ebt_rxparse_status instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_rxparse ebt_rxparse_chk #(.Cfg(Cfg)) u_chk (.*);
bind ebt_rxparse_status ebt_rxparse_status_chk u_chk (.*);
