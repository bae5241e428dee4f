// ebt_stats_bind: attaches the checkers of the statistics unit.
// Function: bind only. Latency: none. Handshakes: none.
bind ebt_stats ebt_stats_chk #(.Cfg(Cfg)) u_chk (.*);
bind ebt_stats_bank ebt_stats_bank_chk u_chk (.*);
bind ebt_stats_pipe ebt_stats_pipe_chk #(.NumF(NumF)) u_chk (.*);
