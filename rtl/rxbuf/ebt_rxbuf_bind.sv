// ebt_rxbuf_bind: attaches the receive buffer's checker to every ebt_rxbuf instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_rxbuf ebt_rxbuf_chk #(.Cfg(Cfg)) u_chk (.*);
