// ebt_fm_bind: attaches ebt_fm_chk to every ebt_fm instance.
// Function: bind only. Latency: none. Handshakes: none.
bind ebt_fm ebt_fm_chk u_chk (.*);
