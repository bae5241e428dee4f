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
  .p1_cfg       (u_qstate.p1_valid && (u_qstate.p1_op.op == ebt_cmpl_pkg::CMO_CFG)),
  .p1_out       (u_qstate.p1_out),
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

bind ebt_cmpl_fscrub ebt_cmpl_fscrub_chk #(
  .NumFunc(NumFunc)
) u_fscrub_chk (
  .*,
  .vx_state(vx_state)
);

bind ebt_cmpl ebt_cmpl_fn_chk #(
  .NumFunc(NumFunc),
  .Outst  (Cfg.cmpl_wr_outst)
) u_fn_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .fn_outst      (u_wr.fn_outst),
  .bq_push       (u_wr.bq_push),
  .inc_func      (u_wr.inc_func),
  .b_valid       (axi_cmpl_b_valid),
  .dec_func      (u_wr.dec_func),
  .tt_done       (u_wr.tt_done),
  .issue_seq     (issue_seq),
  .retire_seq    (retire_seq),
  .flr_active    (flr_active),
  .msi_take      (u_wr.msi_take),
  .msi_issue_func(msi_issue_func),
  .scrub_valid   (fm_all_flr_scrub_valid),
  .scrub_func    (fm_all_flr_scrub_func),
  .p1_out        (u_qstate.p1_out),
  .p1_func       (u_qstate.p1_wop.func),
  .w0_pop        (u_wc.head_pop),
  .w0_func       (u_wc.head.func),
  .w0_use        (u_wc.w0_append || u_wc.w0_alloc || u_wc.w0_attach || u_wc.w0_nl_fire),
  .done_valid    (cmpl_fm_scrub_done),
  .done_func     (cmpl_fm_scrub_done_func)
);

bind ebt_cmpl ebt_cmpl_drain_chk #(
  .NumQ(Cfg.num_txq)
) u_drain_chk (
  .clk               (clk),
  .rst_n             (rst_n),
  .p1_valid          (u_qstate.p1_valid),
  .p1_op             (u_qstate.p1_op),
  .p1_fire           (u_qstate.p1_fire),
  .cmpl_qm_qack_valid(cmpl_qm_qack_valid),
  .cmpl_qm_qack      (cmpl_qm_qack),
  .dr_state          (u_drain.dr_state),
  .msia_pushed       (msia_pushed),
  .msib_pushed       (msib_pushed),
  .msia_popped       (msia_popped),
  .msib_popped       (msib_popped),
  .snap_a            (u_drain.snap_a),
  .snap_b            (u_drain.snap_b),
  .reached_a         (u_drain.reached_a),
  .reached_b         (u_drain.reached_b),
  .engine_idle       (engine_idle)
);

bind ebt_cmpl_msi ebt_cmpl_msi_chk #(
  .NumFunc(NumFunc)
) u_msi_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .vi_run             (vi_run),
  .regs_cmpl_req_ready(regs_cmpl_req_ready),
  .r_accept           (r_accept),
  .r_ctrl             (r_ctrl),
  .regs_cmpl_req      (regs_cmpl_req),
  .r_req              (r_req),
  .cmpl_regs_rsp_valid(cmpl_regs_rsp_valid),
  .cmpl_regs_rsp      (cmpl_regs_rsp),
  .e_pick             (e_pick),
  .vs_start           (vs_start),
  .vs_func            (vs_func)
);

bind ebt_cmpl_wc ebt_cmpl_wc_chk #(
  .NL(NL),
  .FW(FW)
) u_wc_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .head_valid    (head_valid),
  .head_pop      (head_pop),
  .skid_pop      (skid_pop),
  .head_key      (head.key),
  .tag_live      (tag_live),
  .tag_key       (tag_key),
  .hit_vec       (hit_vec),
  .in_valid      (in_valid),
  .skid_count    (skid_count),
  .skid_head_func(skid_head.func[FW-1:0]),
  .sk_func       (sk_func),
  .sk_wr         (sk_wr),
  .sk_rd         (sk_rd),
  .w0_evict      (w0_evict),
  .line_leaving  (line_leaving)
);
