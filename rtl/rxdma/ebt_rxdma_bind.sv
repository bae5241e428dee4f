// ebt_rxdma_bind: attaches the receive DMA writer's checkers to every ebt_rxdma instance.
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_rxdma ebt_rxdma_chk #(.Cfg(Cfg)) u_chk (.*);

bind ebt_rxdma ebt_rxdma_epoch_chk #(
  .Cfg(Cfg)
) u_epoch_chk (
  .clk           (core_clk),
  .rst_n         (core_rst_n),
  .qcfg_valid    (qm_all_qcfg_valid),
  .qcfg          (qm_all_qcfg),
  .q_live        (q_live),
  .sel_valid     (sel_valid),
  .sel_q         (sel_q),
  .sel_pop       (u_wr.sel_pop),
  .sel_skip      (u_wr.sel_skip),
  .iss_take      (u_wr.iss_take),
  .head_q        (u_wr.sel_head.q),
  .ag_start      (u_wr.ag_start),
  .disc_now      (u_wr.disc_now),
  .meta_q        (u_wr.meta_head.q),
  .meta_drop     (u_wr.meta_head.drop),
  .meta_desc_sent(u_wr.meta_head.desc_sent),
  .frm_empty     (u_wr.frmq_head.empty)
);

bind ebt_rxdma ebt_rxdma_drain_chk #(
  .Cfg     (Cfg),
  .RetDepth(RetDepth)
) u_drain_chk (
  .clk         (core_clk),
  .rst_n       (core_rst_n),
  .qcfg_valid  (qm_all_qcfg_valid),
  .qcfg        (qm_all_qcfg),
  .qev_valid   (rxbuf_rxdma_qev_valid),
  .qev_ready   (rxbuf_rxdma_qev_ready),
  .qev         (rxbuf_rxdma_qev),
  .sel_valid   (sel_valid),
  .sel_q       (sel_q),
  .sel_skip    (u_wr.sel_skip),
  .head_q      (u_wr.sel_head.q),
  .ag_start    (u_wr.ag_start),
  .meta_q      (u_wr.meta_head.q),
  .retire_valid(retire_valid),
  .retire_skip (retire_skip),
  .cmpl_valid  (rxdma_cmpl_req_valid),
  .cmpl        (rxdma_cmpl_req),
  .qack_valid  (rxdma_qm_qack_valid),
  .qack        (rxdma_qm_qack)
);

bind ebt_rxdma ebt_rxdma_credit_chk #(
  .FrmCredits(FrmCredits)
) u_credit_chk (
  .clk           (core_clk),
  .rst_n         (core_rst_n),
  .iss_take      (u_wr.iss_take),
  .frm_done_rel  (u_wr.frm_done_rel),
  .frm_done_empty(u_wr.frm_done_empty),
  .frm_inflight  (u_wr.frm_inflight)
);

bind ebt_rxdma ebt_rxdma_resv_chk #(
  .Outst   (Cfg.rx_wr_outst),
  .RetDepth(RetDepth),
  .NumTags ((RetDepth > (1 << ebt_pkg::AXI_TAG_W)) ? Cfg.rx_wr_outst : RetDepth)
) u_resv_chk (
  .clk        (core_clk),
  .rst_n      (core_rst_n),
  .iss_take   (u_wr.iss_take),
  .sel_skip   (u_wr.sel_skip),
  .take_pieces(u_wr.sel_head.pieces),
  .take_slots (u_wr.resv_slots),
  .take_part  (u_wr.resv_part),
  .head_own   (u_wr.resv_own),
  .take_desc  (u_wr.iss_take && u_wr.q_on[u_wr.sel_head.q]),
  .deq_fire   (rxdma_rxbuf_deq_valid && rxdma_rxbuf_deq_ready),
  .desc_fire  (rxdma_dfetch_desc_req_valid && rxdma_dfetch_desc_req_ready),
  .run        (2'(u_wr.ag_state) == 2'd1),
  .disc       (2'(u_wr.ag_state) == 2'd2),
  .buf_valid  (u_wr.buf_valid),
  .cur_part   (u_wr.cur.part),
  .cur_slots  (u_wr.cur_slots),
  .cur_ring   (u_wr.cur_ring),
  .aw_load    (u_wr.aw_load),
  .tag_alloc  (u_wr.tag_alloc),
  .tag_room   (u_wr.tag_room),
  .wr_room    (u_wr.wr_room),
  .rel_valid  (u_wr.resv_rel),
  .rel_slots  (u_wr.rel_slots),
  .rel_ring   (u_wr.rel_ring),
  .b_valid    (axi_rxdma_b_valid),
  .load_tag   (u_wr.load_id),
  .b_tag      (u_wr.b_id),
  .ring_used  (($clog2(RetDepth + 1))'(u_wr.ring_used)),
  .wr_outst   (u_wr.wr_outst),
  .wr_pend    (u_wr.wr_pend),
  .ring_pend  (u_wr.ring_pend),
  .part_busy  (u_wr.part_busy)
);
