// ebt_txsched_bind: attaches the checkers to every ebt_txsched and ebt_txsched_lsend instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_txsched ebt_txsched_chk #(.Cfg(Cfg)) u_chk (.*);
bind ebt_txsched_lsend ebt_txsched_lsend_chk #(.Cfg(Cfg)) u_chk (.*);
