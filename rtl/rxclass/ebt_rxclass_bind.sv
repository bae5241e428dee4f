// ebt_rxclass_bind: attaches the classifier's checkers to every instance of ebt_rxclass, its
//           lookup, its RSS register side and its hash unit.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_rxclass ebt_rxclass_chk u_chk (.*);

bind ebt_rxclass_lookup ebt_rxclass_lookup_chk u_lookup_chk (.*);

bind ebt_rxclass_rss ebt_rxclass_rss_chk #(
  .Words   (Words),
  .NumFunc (NumFunc),
  .FuncIdxW(FuncIdxW)
) u_rss_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .tbl_wr_en  (tbl_wr_en),
  .tbl_rd_en  (tbl_rd_en),
  .tbl_func   (tbl_func),
  .commit_en  (commit_en),
  .commit_func(commit_func),
  .rss_hold   (rss_hold),
  .commit_hold(commit_hold),
  .scrub_busy (scrub_fn_busy),
  .state_q    (state_q),
  .op_idx     (8'(op_idx)),
  .op_func    (op_func),
  .scrub_now  (scrub_now),
  .ref_key_q  (ref_key_q),
  .ref_ind_q  (ref_ind_q),
  .ind_wr_en  (ind_wr_en)
);

bind ebt_rxclass_hash ebt_rxclass_hash_chk #(
  .NumPorts(NumPorts),
  .NumFunc (NumFunc),
  .IndWords(IndWords)
) u_hash_chk (
  .core_clk           (core_clk),
  .core_rst_n         (core_rst_n),
  .rxclass_hash_valid (rxclass_hash_valid),
  .rxclass_hash_map   (rxclass_hash_map),
  .rxclass_hash_in    (rxclass_hash_in),
  .rxclass_hash_key_wr(rxclass_hash_key_wr),
  .rxclass_hash_ind_wr(rxclass_hash_ind_wr),
  .ind_rd_en          (ind_rd_en)
);
