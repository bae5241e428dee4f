// ebt_txsched_guard_bind: binds the grant-condition properties into the large-send state of
//           the transmit scheduler's queue search for their proof (txsched_guard.sby).
// Function: assertion attachment only; formal runs only.
// Latency:  none.
// Handshakes: none.
bind ebt_txsched_lsend ebt_txsched_guard_props u_guard_props (
  .clk    (core_clk),
  .rst_n  (core_rst_n),
  .g_ok   (g_ok),
  .g_probe(g_probe),
  .g_cont (g_cont),
  .ctx_ok (ctx_ok),
  .cnt_g  (cnt_nz[qg])
);

bind ebt_txsched_queue ebt_txsched_rehold_props u_rehold_props (
  .clk      (core_clk),
  .rst_n    (core_rst_n),
  .meet     (r2_valid && a_ok && qa == qr),
  .reset_val(q_en[qr] && (cnt_nz[qr] || (a_ok && qa == qr)))
);
