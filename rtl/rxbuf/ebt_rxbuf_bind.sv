// ebt_rxbuf_bind: attaches the receive buffer's checkers to every ebt_rxbuf instance and to
//                 every ebt_rxbuf_adm instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_rxbuf ebt_rxbuf_chk #(.Cfg(Cfg)) u_chk (.*);

bind ebt_rxbuf_adm ebt_rxbuf_adm_chk #(.Cfg(Cfg)) u_chk (.*);
