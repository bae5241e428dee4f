// ebt_txoff_sav_bind: attaches ebt_txoff_sav_chk to every ebt_txoff_sav.
// Function: bind only.
// Latency:  none.
// Handshakes: none.
bind ebt_txoff_sav ebt_txoff_sav_chk #(.Cfg(Cfg)) u_chk (.*);
