// ebt_rxem_regs_bind: attaches ebt_rxem_regs_chk to every ebt_rxem_regs instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_rxem_regs ebt_rxem_regs_chk #(.CmdW($bits(ebt_rxem_pkg::ebt_em_cmd_t))) u_em_regs_chk (.*);
