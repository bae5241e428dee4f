// ebt_cmpl_bind: attaches the cmpl checkers to every ebt_cmpl instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_cmpl ebt_cmpl_chk #(.DataW(DataW)) u_chk (.*);

bind ebt_cmpl ebt_cmpl_sub_chk #(
  .Outst(Cfg.cmpl_wr_outst)
) u_sub_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .st_valid     (st_valid),
  .skid_in_ready(u_wc.skid_in_ready),
  .bq_push      (u_wr.bq_push),
  .bq_in_ready  (u_wr.bq_in_ready),
  .scan_hit     (u_qstate.scan_hit),
  .tq_in_ready  (u_qstate.tq_in_ready),
  .msia_valid   (msia_valid),
  .qa_in_ready  (u_msi.qa_in_ready),
  .msib_valid   (msib_valid),
  .qb_in_ready  (u_msi.qb_in_ready),
  .qa_count     (u_msi.qa_count),
  .qb_count     (u_msi.qb_count),
  .um_count     (u_msi.um_count),
  .qerr_count   (u_wr.qerr_count),
  .issue_seq    (issue_seq),
  .retire_seq   (retire_seq)
);

bind ebt_cmpl_fscrub ebt_cmpl_fscrub_chk u_fscrub_chk (
  .*,
  .fx_state(fx_state)
);

bind ebt_cmpl_wc ebt_cmpl_wc_chk #(
  .NL(NL)
) u_wc_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .head_valid(head_valid),
  .head_pop  (head_pop),
  .skid_pop  (skid_pop),
  .head_key  (head.key),
  .tag_live  (tag_live),
  .tag_key   (tag_key),
  .hit_vec   (hit_vec)
);
