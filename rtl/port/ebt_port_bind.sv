// ebt_port_bind: attaches ebt_port_chk to every ebt_port instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_port ebt_port_chk #(.Cfg(Cfg)) u_chk (.*);
