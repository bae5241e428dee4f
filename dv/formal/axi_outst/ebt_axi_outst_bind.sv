// ebt_axi_outst_bind: binds the formally proved count properties to every ebt_axi_outst
//           instance in simulation (Verilator checks the text SymbiYosys proves).
// Function: assertion attachment only; not part of synthesis file lists.
// Latency:  none.
// Handshakes: none.
bind ebt_axi_outst ebt_axi_outst_props #(.NumFunc(NumFunc)) u_axi_outst_props (.*);
