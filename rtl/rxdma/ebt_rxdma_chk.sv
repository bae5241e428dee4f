// ebt_rxdma_chk: concurrent assertions of the receive DMA writer, bound to ebt_rxdma.
// Function: valid/ready stability on every channel rxdma drives (AW, W, completion, error,
//           dequeue, descriptor request), AW within one 4 KB page, outstanding-frame count
//           bounds, a frame retired when cmpl takes its completion, a dropped selection with
//           at least one descriptor, the drain acknowledgement only while a drain is
//           pending, a drain's count never below its selections waiting for issue; drop
//           events with an rxdma cause only, a no-buffer completion as specified and always
//           with its DESC_ERR drop.
// Latency:  none (checker).
// Handshakes: none (observes only).
module ebt_rxdma_chk
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg   = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           DataW = Cfg.data_w,
  localparam int unsigned           StrbW = DataW / 8
) (
  input logic                         core_clk,
  input logic                         core_rst_n,
  input logic                         rxdma_axi_aw_valid,
  input logic                         rxdma_axi_aw_ready,
  input ebt_axi_req_t                 rxdma_axi_aw,
  input logic                         rxdma_axi_w_valid,
  input logic                         rxdma_axi_w_ready,
  input logic             [DataW-1:0] rxdma_axi_w_data,
  input logic             [StrbW-1:0] rxdma_axi_w_strb,
  input logic                         rxdma_axi_w_last,
  input logic                         rxdma_cmpl_req_valid,
  input logic                         rxdma_cmpl_req_ready,
  input ebt_cmpl_req_t                rxdma_cmpl_req,
  input logic                         rxdma_qm_qerr_valid,
  input logic                         rxdma_qm_qerr_ready,
  input ebt_qerr_t                    rxdma_qm_qerr,
  input logic                         rxdma_rxbuf_deq_valid,
  input logic                         rxdma_rxbuf_deq_ready,
  input ebt_rxbuf_deq_t               rxdma_rxbuf_deq,
  input logic                         rxdma_dfetch_desc_req_valid,
  input logic                         rxdma_dfetch_desc_req_ready,
  input ebt_rx_desc_req_t             rxdma_dfetch_desc_req,
  input logic                         rxdma_qm_qack_valid,
  input logic                         dr_active,
  input logic                         grant_valid,
  input logic                         retire_valid,
  input logic                         sel_valid,
  input logic                         sel_drop,
  input logic             [      2:0] sel_bufs,
  input logic             [      9:0] in_flight,
  input logic             [      9:0] dr_left,
  input logic             [      9:0] dr_sel_left,
  input logic                         rxdma_stats_drop_valid,
  input ebt_rxbuf_drop_t              rxdma_stats_drop
);

  localparam int unsigned BeatB = DataW / 8;

  /* verilator lint_off UNUSEDSIGNAL */  // only length, count and flags are checked
  ebt_rx_cmpl_t cmpl_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  assign cmpl_entry = ebt_rx_cmpl_t'(rxdma_cmpl_req.entry);

  default clocking cb @(posedge core_clk);
  endclocking
  default disable iff (!core_rst_n); a_aw_stable :
  assert property (rxdma_axi_aw_valid && !rxdma_axi_aw_ready |=> rxdma_axi_aw_valid && $stable(
    rxdma_axi_aw
  ));
  a_w_stable :
  assert property (rxdma_axi_w_valid && !rxdma_axi_w_ready |=> rxdma_axi_w_valid && $stable(
    rxdma_axi_w_data
  ) && $stable(
    rxdma_axi_w_strb
  ) && $stable(
    rxdma_axi_w_last
  ));
  a_cmpl_stable :
  assert property (rxdma_cmpl_req_valid && !rxdma_cmpl_req_ready |=>
                                   rxdma_cmpl_req_valid && $stable(
    rxdma_cmpl_req
  ));
  a_qerr_stable :
  assert property (rxdma_qm_qerr_valid && !rxdma_qm_qerr_ready |=> rxdma_qm_qerr_valid && $stable(
    rxdma_qm_qerr
  ));
  a_deq_stable :
  assert property (rxdma_rxbuf_deq_valid && !rxdma_rxbuf_deq_ready |=>
                                  rxdma_rxbuf_deq_valid && $stable(
    rxdma_rxbuf_deq
  ));
  a_dreq_stable :
  assert property (rxdma_dfetch_desc_req_valid &&
                                   !rxdma_dfetch_desc_req_ready |=>
                                   rxdma_dfetch_desc_req_valid &&
                                   $stable(
    rxdma_dfetch_desc_req
  ));

  // a burst stays inside one 4 KB page and starts on a beat
  a_aw_4k :
  assert property (rxdma_axi_aw_valid |->
                             ({1'b0, rxdma_axi_aw.addr[11:0]} +
                              ((13'(rxdma_axi_aw.len) + 13'd1) * 13'(BeatB))) <= 13'h1000);
  a_aw_align :
  assert property (rxdma_axi_aw_valid |-> (rxdma_axi_aw.addr[$clog2(BeatB)-1:0] == '0));
  a_dreq_count :
  assert property (rxdma_dfetch_desc_req_valid |-> (rxdma_dfetch_desc_req.count != '0));
  // a frame dropped for too few descriptors (after a read error) still takes at least one,
  // so that its request releases dfetch's held error report
  a_drop_bufs :
  assert property (sel_valid && sel_drop |-> (sel_bufs != '0));
  // a selected frame that is written claims at least one buffer (a grant on a state with no
  // head frame, such as a queue enabled again, would claim none)
  a_sel_bufs :
  assert property (sel_valid && !sel_drop |-> (sel_bufs != '0));
  a_cmpl_rx :
  assert property (rxdma_cmpl_req_valid |-> rxdma_cmpl_req.rx);
  // drop events: rxdma's causes only; the no-buffer completion is loaded in the cycle of its
  // DESC_ERR drop event, and carries no bytes, at least one descriptor and no other flag
  a_drop_cause :
  assert property (rxdma_stats_drop_valid |->
                   (rxdma_stats_drop.cause inside {RXB_DROP_DESC_ERR, RXB_DROP_QUEUE_OFF}) &&
                   (rxdma_stats_drop.len == '0));
  a_drop_desc_err_cmpl :
  assert property (rxdma_stats_drop_valid && (rxdma_stats_drop.cause == RXB_DROP_DESC_ERR) |->
                   rxdma_cmpl_req_valid && cmpl_entry.flags.no_buf &&
                   (rxdma_cmpl_req.qid == rxdma_stats_drop.qid) &&
                   (rxdma_cmpl_req.func == rxdma_stats_drop.func));
  a_nobuf_entry :
  assert property (rxdma_cmpl_req_valid && cmpl_entry.flags.no_buf |->
                   (cmpl_entry.length == '0) &&
                   (cmpl_entry.buf_count != '0) &&
                   (cmpl_entry.flags ==
                    ebt_rx_flags_t'(16'(1) << 11)));
  a_qerr_cause :
  assert property (rxdma_qm_qerr_valid |-> (rxdma_qm_qerr.cause == QERR_PAY_WR));

  // frames in flight never go below zero; a frame with a completion counts as retired when
  // cmpl takes the completion (so a disable's count never ends ahead of it); acknowledgements
  // only for a pending drain
  a_fly :
  assert property (retire_valid && !grant_valid |-> (in_flight != '0));
  a_retire_at_take :
  assert property (rxdma_cmpl_req_valid && rxdma_cmpl_req_ready |-> retire_valid);
  a_qack :
  assert property (rxdma_qm_qack_valid |-> dr_active);
  // the frames a drain still counts include its selections still waiting for issue (a stale
  // selection granted after the disable or stop takes no frame's count)
  a_drain_sel :
  assert property (dr_active |-> (dr_sel_left <= dr_left));

endmodule
