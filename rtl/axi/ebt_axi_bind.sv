// ebt_axi_bind: attaches the checkers of the axi unit to every instance.
// Function: bind only. Latency: none. Handshakes: none.
bind ebt_axi ebt_axi_chk #(.Cfg(Cfg)) u_chk (.*);

bind ebt_axi_outst ebt_axi_outst_chk #(.NumFunc(NumFunc)) u_chk (.*);
