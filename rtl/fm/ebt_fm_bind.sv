// ebt_fm_bind: attaches ebt_fm_chk to every ebt_fm instance, ebt_fm_flr_chk to every
//              ebt_fm_flr instance, ebt_fm_err_chk to every ebt_fm_err instance and
//              ebt_fm_mbox_chk to every ebt_fm_mbox instance.
// Function: bind only. Latency: none. Handshakes: none.
bind ebt_fm ebt_fm_chk u_chk (.*);
bind ebt_fm_flr ebt_fm_flr_chk #(
  .NumFunc(NumFunc)
) u_chk (
  .*,
  .q_state(q_state)
);
bind ebt_fm_err ebt_fm_err_chk #(.NumFunc(NumFunc)) u_chk (.*);
bind ebt_fm_mbox ebt_fm_mbox_chk #(.NumFunc(NumFunc)) u_chk (.*);
