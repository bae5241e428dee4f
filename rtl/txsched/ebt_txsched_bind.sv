// ebt_txsched_bind: attaches the checker to every ebt_txsched instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_txsched ebt_txsched_chk #(.Cfg(Cfg)) u_chk (.*);
