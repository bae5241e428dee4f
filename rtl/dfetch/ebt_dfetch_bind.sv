// ebt_dfetch_bind: attaches the checker to every ebt_dfetch instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_dfetch ebt_dfetch_chk #(.Cfg(Cfg)) u_chk (.*);
