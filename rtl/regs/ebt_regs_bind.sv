// ebt_regs_bind: attaches ebt_regs_chk to every ebt_regs instance.
// Function: bind only. Latency: none. Handshakes: none.
bind ebt_regs ebt_regs_chk #(.Cfg(Cfg)) u_chk (.*);
