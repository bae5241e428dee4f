// ebt_rxclass_em_regs_bind: attaches ebt_rxclass_em_regs_chk to every ebt_rxclass_em_regs
//           instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_rxclass_em_regs ebt_rxclass_em_regs_chk #(
  .CmdW($bits(ebt_rxclass_em_pkg::ebt_em_cmd_t))
) u_em_regs_chk (.*);
