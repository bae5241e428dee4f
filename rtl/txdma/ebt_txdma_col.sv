// ebt_txdma_col: descriptor collector and probe end of the txdma job intake.
// Function: takes dfetch's responses in request order for the job at the pending queue's
//           head: the first descriptor's offload fields, the counts and the length sum;
//           each non-zero buffer to the port's buffer queue. A probe whose first descriptor
//           has tso allocates a segmentation context, writes every descriptor into its rows
//           and passes only the first segment's bytes. Stage fin, after the job's last
//           response, checks a send's limits and builds the job-queue entry, the charge and
//           the context outcome (live or freed).
// Latency:  response to buffer queue push 1 cycle (rsp_s0); last response to fin 2 cycles.
// Handshakes: responses have no ready; the caller's reservations guarantee room for every
//           buffer push and fin entry. Queue state for fin is looked up combinationally by
//           the caller with the last response (fin_lk_*).
module ebt_txdma_col
  import ebt_pkg::*;
  import ebt_txdma_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg    = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumCtx = Cfg.tso_ctx,
  localparam int unsigned           CtxW   = ebt_cfg_pkg::idx_w(NumCtx)
) (
  input  logic                              core_clk,
  input  logic                              core_rst_n,
  // Descriptor responses from dfetch (no ready)
  input  logic                              dfetch_txdma_desc_rsp_valid,
  input  ebt_tx_desc_rsp_t                  dfetch_txdma_desc_rsp,
  // Head of the pending job queue (pend_valid is observed by the checker only)
  input  logic                              pend_valid,
  input  txd_pend_t                         pend_head,
  input  logic                              cont_head,
  // Job end: the last (or stale) response is in rsp_s0; the head is popped
  output logic                              col_end,
  // Buffer push to the head job's port queue
  output logic                              rsp_push,
  output txd_buf_t                          rsp_buf,
  // Context allocation and descriptor rows (port of the head job)
  output logic                              alloc_en,
  output txd_ctx_t                          alloc_fields,
  input  logic             [      CtxW-1:0] alloc_idx,
  output logic                              row_wr_en,
  output logic             [      CtxW-1:0] row_wr_ctx,
  output logic             [           3:0] row_wr_row,
  output txd_row_t                          row_wr_data,
  // Queue configuration stage of the caller (TX pushes only)
  input  logic                              qcfg_s0_valid,
  input  ebt_qop_e                          qcfg_s0_op,
  input  logic             [     QID_W-1:0] qcfg_s0_qid,
  // Queue state lookup with the last response (combinational in the caller)
  output logic             [     QID_W-1:0] fin_lk_qid,
  input  logic             [   EPOCH_W-1:0] fin_lk_epoch,
  // Stage fin: job-queue entry, charge and context outcome of the finished job
  output logic                              fin_valid,
  output logic             [    PORT_W-1:0] fin_port,
  output txd_job_t                          fin_jq,
  output ebt_tx_charge_t                    fin_chg,
  output logic                              fin_live,
  output logic                              fin_free,
  output logic             [      CtxW-1:0] fin_ctx,
  output txd_cur_t                          fin_cur,
  output logic             [DESC_CNT_W-1:0] fin_cnt
);

  if (TSO_MAX_SEND != (1 << PKT_LEN_W) - 1) begin : g_bad_max_send
    $error("ebt_txdma_col: the send limit is checked as the length field's overflow");
  end

  localparam int unsigned MaxFrame = Cfg.max_frame_bytes;
  localparam int unsigned VlanB = 4;  // bytes of an inserted VLAN tag
  localparam int unsigned TunWin = tx_win_bytes(Cfg.data_w);  // txoff's tunnel window

  // ---------------------------------------------------------------------------- collector
  // Stage rsp_s0: the registered response, taken by the job at the pending queue's head.
  logic                                 rsp_s0_valid;
  ebt_tx_desc_rsp_t                     rsp_s0;
  logic                                 col_first;  // next response is the first of its job
  logic             [    PKT_LEN_W-1:0] col_len;
  logic                                 col_ov;  // the length sum overflowed the field
  logic             [   DESC_CNT_W-1:0] col_cnt;
  logic             [   DESC_CNT_W-1:0] col_nbufs;  // buffers pushed so far
  // Only the offload fields of the first descriptor are used.
  /* verilator lint_off UNUSEDSIGNAL */
  ebt_tx_desc_t                         col_desc0;
  ebt_tx_desc_t                         col_d0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [   RING_IDX_W-1:0] col_idx0;
  logic             [   RING_IDX_W-1:0] col_i0;
  logic             [    PKT_LEN_W-1:0] col_len_next;
  logic             [      PKT_LEN_W:0] col_len_sum;
  logic                                 col_ov_next;
  logic             [   DESC_CNT_W-1:0] col_cnt_next;
  logic             [   DESC_CNT_W-1:0] col_nbufs_next;
  // Large send of the job being collected
  logic                                 col_tso;  // the first descriptor has tso
  logic                                 col_ctx_on;  // a context is allocated to the job
  logic             [         CtxW-1:0] col_ctx;
  logic                                 col_lim;  // mss and header length within the limits
  logic             [    PKT_LEN_W-1:0] col_target;  // bytes of a full first segment
  logic             [              3:0] col_cur_d;  // cursor after the first segment
  logic             [    BUF_LEN_W-1:0] col_cur_off;
  logic                                 tso_now;
  logic                                 ctx_on_now;
  logic             [         CtxW-1:0] ctx_now;
  logic                                 lim_now;
  logic                                 lim_first;
  logic             [    PKT_LEN_W-1:0] target_now;
  logic             [    PKT_LEN_W-1:0] sum_before;
  logic                                 below;
  logic             [    PKT_LEN_W-1:0] room;
  logic             [    BUF_LEN_W-1:0] piece;
  logic                                 push_ok;
  logic                                 crosses;
  txd_off_raw_t                         rsp_raw;  // offload bytes of the response
  logic             [TUN_HDR_LEN_W-1:0] rsp_hdr;  // header length in bytes, decoded
  logic             [        MSS_W-1:0] rsp_mss;
  logic                                 lim_tun;  // tunnel limits of a large send

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rsp_s0_valid <= 1'b0;
    end else begin
      rsp_s0_valid <= dfetch_txdma_desc_rsp_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (dfetch_txdma_desc_rsp_valid) begin
      rsp_s0 <= dfetch_txdma_desc_rsp;
    end
  end

  assign col_d0 = col_first ? rsp_s0.desc : col_desc0;
  assign col_i0 = col_first ? rsp_s0.idx : col_idx0;
  // The length saturates: a packet longer than the field can hold is still far over the
  // maximum frame, and txoff drops it as too long; a large send that long is refused.
  assign sum_before = col_first ? '0 : col_len;
  assign col_len_sum = {1'b0, sum_before} + (PKT_LEN_W + 1)'(rsp_s0.desc.len);
  assign col_len_next = col_len_sum[PKT_LEN_W] ? '1 : col_len_sum[PKT_LEN_W-1:0];
  assign col_ov_next = col_len_sum[PKT_LEN_W] || (!col_first && col_ov);
  assign col_cnt_next = (col_first ? '0 : col_cnt) + 1'b1;
  assign col_nbufs_next = (col_first ? '0 : col_nbufs) + DESC_CNT_W'(rsp_push);
  assign col_end = rsp_s0_valid && (rsp_s0.last || rsp_s0.stale);

  // First segment of a large send: hdr_len + mss bytes from the packet's start, fewer when
  // the packet ends first. The first descriptor's limits decide whether any read is made.
  // A tunneled send (host interface, "Tunnel offload fields"): a header of at least
  // TSO_MIN_HDR_TUN bytes that fits txoff's tunnel window as sent, tun 1 or 2.
  assign rsp_raw = txd_raw(rsp_s0.desc);
  assign rsp_hdr = txd_raw_hdr(rsp_raw);
  assign rsp_mss = txd_raw_mss(rsp_raw);
  assign lim_tun = (rsp_raw.tun == 2'd0) ||
                   ((rsp_raw.tun != 2'd3) &&
                    (rsp_hdr >= TUN_HDR_LEN_W'(TSO_MIN_HDR_TUN)) &&
                    ((PKT_LEN_W'(rsp_hdr) + (rsp_s0.desc.vlan_ins ? PKT_LEN_W'(VlanB) : '0))
                     <= PKT_LEN_W'(TunWin)));
  assign lim_first = (rsp_mss >= MSS_W'(TSO_MIN_MSS)) &&
                     (rsp_hdr >= TUN_HDR_LEN_W'(TSO_MIN_HDR)) && lim_tun &&
                     ((PKT_LEN_W'(rsp_hdr) + PKT_LEN_W'(rsp_mss) +
                       (rsp_s0.desc.vlan_ins ? PKT_LEN_W'(VlanB) : '0)) <= PKT_LEN_W'(MaxFrame));
  assign tso_now = col_first ? (rsp_s0.desc.tso && !rsp_s0.stale) : col_tso;
  assign ctx_on_now = col_first ? alloc_en : col_ctx_on;
  assign ctx_now = col_first ? alloc_idx : col_ctx;
  assign lim_now = col_first ? lim_first : col_lim;
  assign target_now = col_first ? (PKT_LEN_W'(rsp_hdr) + PKT_LEN_W'(rsp_mss)) : col_target;
  assign below = (sum_before < target_now);
  assign room = target_now - sum_before;
  assign crosses = tso_now && below && (PKT_LEN_W'(rsp_s0.desc.len) >= room);
  always_comb begin
    if (!tso_now) begin
      piece = rsp_s0.desc.len;
    end else if (!below) begin
      piece = '0;
    end else if (crosses) begin
      piece = BUF_LEN_W'(room);
    end else begin
      piece = rsp_s0.desc.len;
    end
  end
  // A tso packet that is not a probe holds no context and is refused without reads.
  assign push_ok = !tso_now || (ctx_on_now && lim_now);

  // Allocation: a probe's first descriptor with tso (a free context always exists, since
  // the scheduler's credits never exceed the free contexts).
  assign alloc_en = rsp_s0_valid && col_first && rsp_s0.desc.tso && !rsp_s0.stale &&
                    pend_head.job.probe && !cont_head;
  assign alloc_fields.qid = pend_head.job.qid;
  assign alloc_fields.epoch = pend_head.job.epoch;
  assign alloc_fields.func = pend_head.job.func;
  assign alloc_fields.first_idx = rsp_s0.idx;
  assign alloc_fields.ip_csum = rsp_s0.desc.ip_csum;
  assign alloc_fields.l4_csum = rsp_s0.desc.l4_csum;
  assign alloc_fields.vlan_ins = rsp_s0.desc.vlan_ins;
  assign alloc_fields.vlan_tci = rsp_s0.desc.vlan_tci;
  assign alloc_fields.off_raw = rsp_raw;
  assign alloc_fields.seq = pend_head.job.seq;

  // Every descriptor of a send with a context is kept, zero-length ones included.
  assign row_wr_en = rsp_s0_valid && !rsp_s0.stale && ctx_on_now;
  assign row_wr_ctx = ctx_now;
  assign row_wr_row = 4'(col_cnt_next - 1'b1);
  assign row_wr_data.addr = rsp_s0.desc.addr;
  assign row_wr_data.len = rsp_s0.desc.len;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      col_first <= 1'b1;
      col_len   <= '0;
      col_ov    <= 1'b0;
      col_cnt   <= '0;
      col_nbufs <= '0;
    end else if (rsp_s0_valid) begin
      col_nbufs <= col_nbufs_next;
      col_first <= col_end;
      col_len   <= col_len_next;
      col_ov    <= col_ov_next;
      col_cnt   <= col_cnt_next;
    end
  end

  always_ff @(posedge core_clk) begin
    if (rsp_s0_valid && col_first) begin
      col_desc0  <= rsp_s0.desc;
      col_idx0   <= rsp_s0.idx;
      col_tso    <= tso_now;
      col_ctx_on <= alloc_en;
      col_ctx    <= alloc_idx;
      col_lim    <= lim_first;
      col_target <= target_now;
    end
    if (rsp_s0_valid && crosses) begin
      col_cur_d   <= 4'(col_cnt_next - 1'b1);
      col_cur_off <= BUF_LEN_W'(room);
    end
  end

  // Buffers of zero length carry no bytes and make no read.
  // Same as piece != 0, without the subtract in the enable: a crossing buffer's piece is
  // the non-zero room before the end of the first segment.
  assign rsp_push     = rsp_s0_valid && !rsp_s0.stale && (rsp_s0.desc.len != '0) && push_ok &&
                        (!tso_now || below);
  assign rsp_buf.port = pend_head.port;
  assign rsp_buf.func = pend_head.job.func;
  assign rsp_buf.addr = rsp_s0.desc.addr;
  assign rsp_buf.len = piece;

  // ---------------------------------------------------------------------------- fin
  // Stage fin: the job's last response is in; decide the meta, the charge and the context.
  ebt_tx_job_t                   fin_job;
  logic                          fin_stale;
  /* verilator lint_off UNUSEDSIGNAL */
  ebt_tx_desc_t                  fin_d0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [RING_IDX_W-1:0] fin_idx0;
  logic         [ PKT_LEN_W-1:0] fin_len;
  logic                          fin_ov;
  logic         [DESC_CNT_W-1:0] fin_nbufs;
  logic                          fin_tso;
  logic                          fin_ctx_on;
  logic                          fin_lim;
  logic         [ PKT_LEN_W-1:0] fin_target;
  logic         [           3:0] fin_cur_d;
  logic         [ BUF_LEN_W-1:0] fin_cur_off;
  logic                          fin_kill;
  logic         [   EPOCH_W-1:0] fin_epoch_q;  // the queue's epoch at the last response
  logic                          qcfg_s0_ep;  // a queue operation that changes the epoch
  logic                          qcfg_s1_ep;  // ... in the previous cycle
  logic         [     QID_W-1:0] qcfg_s1_qid;
  logic                          fin_good;
  logic                          fin_single;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fin_valid <= 1'b0;
    end else begin
      fin_valid <= col_end;
    end
  end

  always_ff @(posedge core_clk) begin
    if (col_end) begin
      fin_port    <= pend_head.port;
      fin_epoch_q <= fin_lk_epoch;
      fin_job     <= pend_head.job;
      fin_stale   <= rsp_s0.stale;
      fin_d0      <= col_d0;
      fin_idx0    <= col_i0;
      fin_cnt     <= col_cnt_next;
      fin_len     <= col_len_next;
      fin_ov      <= col_ov_next;
      fin_nbufs   <= col_nbufs_next;
      fin_tso     <= tso_now;
      fin_ctx_on  <= ctx_on_now;
      fin_ctx     <= ctx_now;
      fin_lim     <= lim_now;
      fin_target  <= target_now;
      fin_cur_d   <= crosses ? 4'(col_cnt_next - 1'b1) : col_cur_d;
      fin_cur_off <= crosses ? BUF_LEN_W'(room) : col_cur_off;
    end
  end

  // A queue operation since the grant that changes the queue's epoch (a disable or scrub,
  // or an enable straight after a stop; seen as a changed epoch, or in this very cycle)
  // means no one would free the context later: the send is dropped here. A stop keeps the
  // epoch and leaves the probe to go on: its send runs to its end and frees the context.
  // The epoch is looked up with the last response (it changes the cycle after a queue
  // operation's stage s0), so the operations of that cycle and the next are compared here
  // directly.
  assign qcfg_s0_ep = qcfg_s0_valid && (qcfg_s0_op != QOP_STOP);
  assign fin_lk_qid = pend_head.job.qid;
  assign fin_kill = (fin_epoch_q != fin_job.epoch) ||
                    (qcfg_s0_ep && (qcfg_s0_qid == fin_job.qid)) ||
                    (qcfg_s1_ep && (qcfg_s1_qid == fin_job.qid));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      qcfg_s1_ep <= 1'b0;
    end else begin
      qcfg_s1_ep <= qcfg_s0_ep;
    end
  end

  always_ff @(posedge core_clk) begin
    if (qcfg_s0_valid) begin
      qcfg_s1_qid <= qcfg_s0_qid;
    end
  end
  // TSO_MAX_SEND is the largest length the field holds: the overflow flag checks it.
  assign fin_good     = fin_lim && !fin_ov && (fin_len > PKT_LEN_W'(txd_raw_hdr(txd_raw(fin_d0))));
  assign fin_single   = (fin_len <= fin_target);

  assign fin_live     = fin_valid && fin_ctx_on && fin_good && !fin_kill && !fin_single;
  assign fin_free     = fin_valid && fin_ctx_on && !fin_live;
  assign fin_cur.left = fin_len - fin_target;
  assign fin_cur.d    = fin_cur_d;
  assign fin_cur.off  = fin_cur_off;

  always_comb begin
    fin_jq                = '0;
    fin_jq.meta.qid       = fin_job.qid;
    fin_jq.meta.func      = fin_job.func;
    fin_jq.meta.epoch     = fin_job.epoch;
    fin_jq.meta.seq       = fin_job.seq;
    fin_jq.meta.first_idx = fin_idx0;
    fin_chg               = '0;
    fin_chg.qid           = fin_job.qid;
    fin_chg.func          = fin_job.func;
    fin_chg.hold          = fin_job.probe;
    fin_chg.ctx_rel       = fin_job.probe;
    if (fin_stale) begin
      fin_jq.meta.flush = 1'b1;
    end else begin
      fin_jq.meta.desc_count = fin_cnt;
      fin_jq.meta.len        = fin_len;
      fin_jq.meta.ip_csum    = fin_d0.ip_csum;
      fin_jq.meta.l4_csum    = fin_d0.l4_csum;
      fin_jq.meta.tso        = fin_d0.tso;
      fin_jq.meta.vlan_ins   = fin_d0.vlan_ins;
      fin_jq.meta.vlan_tci   = fin_d0.vlan_tci;
      fin_jq.meta.off_raw    = txd_raw(fin_d0);
      fin_jq.nbufs           = fin_nbufs;
      fin_jq.has_data        = (fin_nbufs != '0);
      fin_chg.bytes          = fin_len;
      if (fin_tso && (!fin_ctx_on || !fin_good)) begin
        // Refused: no data follows (reads already made are discarded by the drain).
        fin_jq.meta.tso_bad = 1'b1;
      end else if (fin_tso && fin_kill) begin
        fin_jq.meta.flush = 1'b1;
        fin_chg.bytes     = '0;
      end else if (fin_tso) begin
        fin_jq.meta.seg       = 1'b1;
        fin_jq.meta.seg_first = 1'b1;
        fin_jq.meta.seg_last  = fin_single;
        fin_jq.meta.ctx       = TSO_CTX_W'(fin_ctx);
        fin_jq.meta.len       = fin_single ? fin_len : fin_target;
        fin_chg.bytes         = fin_jq.meta.len;
        fin_chg.seg_more      = !fin_single;
        fin_chg.ctx_rel       = fin_single;
      end
    end
  end

  // The pending head's valid is checked against every response in the checker module.
  logic unused_col;
  assign unused_col = pend_valid ^ fin_job.cont;

endmodule
