// ebt_txoff_bind: attaches ebt_txoff_chk to every ebt_txoff.
// Function: bind only.
// Latency:  none.
// Handshakes: none.
bind ebt_txoff ebt_txoff_chk #(
  .Cfg(Cfg)
) u_chk (
  .clk           (core_clk),
  .rst_n         (core_rst_n),
  .meta_valid    (txdma_txoff_meta_valid),
  .meta_ready    (txdma_txoff_meta_ready),
  .meta          (txdma_txoff_meta),
  .in_valid      (txdma_txoff_valid),
  .in_ready      (txdma_txoff_ready),
  .in_data       (txdma_txoff_data),
  .in_last       (txdma_txoff_last),
  .port_valid    (txoff_port_valid),
  .port_ready    (txoff_port_ready),
  .port_data     (txoff_port_data),
  .port_keep     (txoff_port_keep),
  .port_last     (txoff_port_last),
  .cmpl_valid    (txoff_cmpl_req_valid),
  .cmpl_ready    (txoff_cmpl_req_ready),
  .cmpl          (txoff_cmpl_req),
  .prs_valid     (u_scan.prs_valid && !u_scan.bypass),
  .prs_fifo_ready(u_scan.prs_fifo_ready),
  .bsum_push     (body_out_valid),
  .bsum_in_ready (bsum_in_ready),
  .end_push      (route_fire && fb_last),
  .end_in_ready  (end_in_ready),
  .pend_push     (u_scan.scan_last),
  .pend_in_ready (u_scan.pend_in_ready),
  .res_push      (u_scan.ip_out_valid && !u_scan.res_bypass),
  .res_in_ready  (u_scan.res_in_ready),
  .ip_out_valid  (u_scan.ip_out_valid),
  .l4_out_valid  (u_scan.l4_out_valid),
  .body_pend     (body_pend),
  .body_wr_done  (body_wr_done),
  .frames        (frames),
  .fin_cmpl_valid(fin_cmpl_valid),
  .fin_cmpl_ready(fin_cmpl_ready),
  .rd_valid      (rd_valid),
  .rd_ready      (rd_ready)
);
