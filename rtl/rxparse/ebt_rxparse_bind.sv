// ebt_rxparse_bind: attaches ebt_rxparse_chk to every ebt_rxparse instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_rxparse ebt_rxparse_chk #(.Cfg(Cfg)) u_chk (.*);
