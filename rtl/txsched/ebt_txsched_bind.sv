// ebt_txsched_bind: attaches the checkers to the scheduler, its large-send, count and table units.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_txsched ebt_txsched_chk #(
  .Cfg (Cfg),
  .Port(Port)
) u_chk (.*);
bind ebt_txsched_lsend ebt_txsched_lsend_chk #(.Cfg(Cfg)) u_chk (.*);
bind ebt_txsched_qcnt ebt_txsched_qcnt_chk u_chk (.*);
bind ebt_txsched_qtab ebt_txsched_qtab_chk #(.Depth(Depth)) u_chk (.*);
