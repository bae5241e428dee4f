// ebt_qm_bind: attaches the queue manager's checker to every ebt_qm instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_qm ebt_qm_chk #(.NumErr(NumErr)) u_chk (.*);

bind ebt_qm_ctx ebt_qm_ctx_chk u_ctx_chk (.*);

bind ebt_qm_drain ebt_qm_drain_chk u_drain_chk (.*);

bind ebt_qm_flr ebt_qm_flr_chk #(.Cfg(Cfg)) u_flr_chk (.*);
