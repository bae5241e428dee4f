// ebt_txoff: transmit offload pipeline of one Ethernet port.
// Function: takes a job's meta and beats from txdma; inserts the VLAN tag after the source MAC
//           (vlan_ins); builds a continuation segment of a large send from its context's header
//           template (ebt_ram_1r1w) and its payload beats; streams each frame's header window beats
//           into the parser and into the header ring (RAM banks of the finalize stage) and writes
//           the rest into the TX buffer as it streams; checks the source MAC and VLAN against the
//           function's allowed set (lookup at the meta); parses the window beats as they pass
//           (ebt_txoff_parse), sums them (ebt_txoff_scan) and the body (ebt_csum), finishes
//           checksums and segment fields (ebt_txoff_fin), writes the header rows into their
//           reserved TX buffer rows and releases the whole frame to the port (ebt_txoff_txbuf).
//           Credits return in job order, after the frame's release and cmpl's take of its
//           completion (ebt_txoff_credit); dropped frames and refused sends complete with a
//           status; a failed send's later segments are dropped silently, its first segment's
//           failure is reported to txdma (txoff_txdma_fail), it completes at its last job; a
//           job txdma flushed after its meta (txdma_txoff_flush) is dropped without completion.
// Latency:  last beat in to frame valid at the port at most 23 cycles on Dual (28 Compact),
//           depending on the frame's window beats (measured by the unit test).
// Handshakes: meta and data valid-ready in (a job's meta before its beats); port, cmpl req
//           valid-ready out; txoff_sav_req (no ready) answered SAV_LAT cycles later;
//           txoff_txsched_credit one pulse per job (sent, dropped or flushed), in job order.
module ebt_txoff #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg   = ebt_cfg_pkg::CFG_DUAL,
  parameter  int unsigned           Port  = 0,
  localparam int unsigned           DataW = Cfg.data_w,
  localparam int unsigned           KeepW = DataW / 8
) (
  input  logic                                            core_clk,
  input  logic                                            core_rst_n,
  // queue configuration push (qm -> all)
  input  logic                                            qm_all_qcfg_valid,
  // Only the fields this unit uses are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input  ebt_pkg::ebt_qcfg_t                              qm_all_qcfg,
  /* verilator lint_on UNUSEDSIGNAL */
  // job meta (txdma -> txoff)
  input  logic                                            txdma_txoff_meta_valid,
  output logic                                            txdma_txoff_meta_ready,
  // Only the fields this unit uses are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input  ebt_pkg::ebt_tx_meta_t                           txdma_txoff_meta,
  /* verilator lint_on UNUSEDSIGNAL */
  // job data (txdma -> txoff), byte 0 in lane 0
  input  logic                                            txdma_txoff_valid,
  output logic                                            txdma_txoff_ready,
  input  logic                      [          DataW-1:0] txdma_txoff_data,
  input  logic                      [          KeepW-1:0] txdma_txoff_keep,
  input  logic                                            txdma_txoff_last,
  input  logic                                            txdma_txoff_err,
  input  logic                                            txdma_txoff_flush,
  // frame out (txoff -> port)
  output logic                                            txoff_port_valid,
  input  logic                                            txoff_port_ready,
  output logic                      [          DataW-1:0] txoff_port_data,
  output logic                      [          KeepW-1:0] txoff_port_keep,
  output logic                                            txoff_port_last,
  // source address check lookup (txoff -> sav, answered SAV_LAT cycles later)
  output logic                                            txoff_sav_req_valid,
  output logic                      [ebt_pkg::FUNC_W-1:0] txoff_sav_req_func,
  input  ebt_pkg::ebt_sav_entry_t                         sav_txoff_rsp,
  // TX completion request (txoff -> cmpl)
  output logic                                            txoff_cmpl_req_valid,
  input  logic                                            txoff_cmpl_req_ready,
  output ebt_pkg::ebt_cmpl_req_t                          txoff_cmpl_req,
  // job credit (txoff -> txsched)
  output logic                                            txoff_txsched_credit,
  // large send failed at its first segment (txoff -> txdma, pulse)
  output logic                                            txoff_txdma_fail_valid,
  output ebt_pkg::ebt_tx_seg_fail_t                       txoff_txdma_fail
);

  import ebt_pkg::*;
  import ebt_txoff_pkg::*;

  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned ByteIdxW = $clog2(BeatBytes);
  localparam int unsigned NbW = ByteIdxW + 1;  // bytes of one beat, 0..B
  localparam int unsigned RowBeats = TXOFF_ROW_BEATS;
  localparam int unsigned RowW = RowBeats * DataW;
  localparam int unsigned RowBytes = RowW / 8;
  localparam int unsigned RowByteW = $clog2(RowBytes);
  localparam int unsigned TxRows = Cfg.txbuf_bytes / RowBytes;
  localparam int unsigned RowAddrW = $clog2(TxRows);
  localparam int unsigned WinBytes = (RowBytes >= 128) ? RowBytes : 128;
  localparam int unsigned WinBeats = WinBytes / BeatBytes;
  localparam int unsigned RingBeats = 4096 / DataW;
  localparam int unsigned RingIdxW = $clog2(RingBeats);
  localparam int unsigned MaxRows = (Cfg.max_frame_bytes + RowBytes - 1) / RowBytes;
  localparam int unsigned Lanes = DataW / 16;
  localparam int unsigned NumCtx = Cfg.tso_ctx;
  localparam int unsigned CtxIdxW = ebt_cfg_pkg::idx_w(NumCtx);
  localparam int unsigned TplBeats = WinBeats;  // a template is at most one header window
  localparam int unsigned TplBeatW = $clog2(TplBeats);
  localparam int unsigned TplAddrW = CtxIdxW + TplBeatW;
  localparam int unsigned NwW = TXOFF_NW_W;

  if (Port >= Cfg.num_ports) begin : g_bad_port
    $error("ebt_txoff: Port beyond the configuration's ports");
  end
  if (!ebt_cfg_pkg::cfg_ok(Cfg)) begin : g_bad_cfg
    $error("ebt_txoff: inconsistent configuration");
  end
  if (WinBeats > RingBeats / 2) begin : g_bad_ring
    $error("ebt_txoff: header ring must hold two header windows");
  end
  if (MaxRows >= TxRows) begin : g_bad_txbuf
    $error("ebt_txoff: TX buffer smaller than two maximum frames");
  end
  if ((NumCtx < 1) || (NumCtx > (1 << TSO_CTX_W)) || ((1 << CtxIdxW) != NumCtx)) begin : g_bad_ctx
    $error("ebt_txoff: segmentation contexts must be a power of two within the meta's field");
  end
  if (BeatBytes > (1 << LANE_W)) begin : g_bad_lane
    $error("ebt_txoff: beat wider than the meta's lane field");
  end

  logic clk;
  logic rst_n;
  assign clk   = core_clk;
  assign rst_n = core_rst_n;

  // ------------------------------------------------------------------------------------
  // Input stage: contexts, template injection, VLAN insertion (ebt_txoff_in)
  // ------------------------------------------------------------------------------------
  logic                      meta_fire;
  logic                      meta_flush;
  logic                      meta_cont;
  logic                      fb_valid;  // stage register: one beat of the frame as sent
  logic       [   DataW-1:0] fb_data;
  logic       [     NbW-1:0] fb_nb;
  logic                      fb_first;
  logic                      fb_last;
  logic                      fb_err;
  logic                      fb_flush;
  txoff_job_t                fb_job;
  logic                      route_fire;
  logic                      tpl_wr_en;
  logic       [TplAddrW-1:0] tpl_wr_addr;

  ebt_txoff_in #(
    .Cfg(Cfg)
  ) u_in (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .qm_all_qcfg_valid     (qm_all_qcfg_valid),
    .qm_all_qcfg           (qm_all_qcfg),
    .txdma_txoff_meta_valid(txdma_txoff_meta_valid),
    .txdma_txoff_meta_ready(txdma_txoff_meta_ready),
    .txdma_txoff_meta      (txdma_txoff_meta),
    .txdma_txoff_valid     (txdma_txoff_valid),
    .txdma_txoff_ready     (txdma_txoff_ready),
    .txdma_txoff_data      (txdma_txoff_data),
    .txdma_txoff_keep      (txdma_txoff_keep),
    .txdma_txoff_last      (txdma_txoff_last),
    .txdma_txoff_err       (txdma_txoff_err),
    .txdma_txoff_flush     (txdma_txoff_flush),
    .meta_fire             (meta_fire),
    .meta_flush            (meta_flush),
    .meta_cont             (meta_cont),
    .tpl_wr_en             (tpl_wr_en),
    .tpl_wr_addr           (tpl_wr_addr),
    .tpl_wr_data           (fb_data),
    .fb_valid              (fb_valid),
    .fb_data               (fb_data),
    .fb_nb                 (fb_nb),
    .fb_first              (fb_first),
    .fb_last               (fb_last),
    .fb_err                (fb_err),
    .fb_flush              (fb_flush),
    .fb_job                (fb_job),
    .route_fire            (route_fire)
  );

  // ------------------------------------------------------------------------------------
  // Source address check: lookup at the meta, answer SAV_LAT cycles later, checked on the
  // frame's first beat as sent (after VLAN insertion). Continuations are covered by their
  // send's first segment (same template); refused sends need no check.
  // ------------------------------------------------------------------------------------
  logic sav_need;  // the first beat in the stage register needs the check
  logic sav_head_valid;
  logic sav_deny;
  logic sav_deny_now;

  assign sav_need = fb_first && !fb_job.silent && !fb_job.tso_bad
                 && !(fb_job.seg.seg && !fb_job.seg.first);

  ebt_txoff_srccheck #(
    .DataW(DataW)
  ) u_src (
    .clk                (clk),
    .rst_n              (rst_n),
    .req_valid          (meta_fire && !meta_flush && !txdma_txoff_meta.tso_bad && !meta_cont),
    .req_func           (txdma_txoff_meta.func),
    .txoff_sav_req_valid(txoff_sav_req_valid),
    .txoff_sav_req_func (txoff_sav_req_func),
    .sav_txoff_rsp      (sav_txoff_rsp),
    .chk_pop            (route_fire && sav_need),
    .chk_data           (fb_data[127:0]),
    .chk_nb             (fb_nb),
    .ans_valid          (sav_head_valid),
    .deny               (sav_deny)
  );

  assign sav_deny_now = sav_need && sav_deny;

  // ------------------------------------------------------------------------------------
  // Route: header window beats to the ring, body beats to the TX buffer and the body sum
  // ------------------------------------------------------------------------------------
  logic [RingIdxW-1:0] ring_wr;
  logic [RingIdxW:0] ring_count;
  logic ring_free;  // a frame's ring beats are freed this cycle
  // Wider than the ring count of the larger beat; the used bits suffice.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TXOFF_NW_W-1:0] ring_free_nw;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] frames;  // frames between first beat and commit
  logic frame_done;
  logic [RowAddrW:0] alloc_ptr;  // rows reserved so far (wrap bit)
  logic [RowAddrW:0] free_ptr;
  logic [RowAddrW:0] rows_used;
  logic [TXOFF_LEN_W-1:0] rt_beat;  // beat index of the next beat, saturating
  logic [TXOFF_LEN_W-1:0] rt_len;  // bytes before the next beat, saturating
  logic [RingIdxW-1:0] rt_base;
  logic [RowAddrW:0] rt_start;
  // The stage register holds every beat of a job with the job's record; only the fields
  // its first beat sets differ for the later beats.
  logic rt_sav_deny;
  logic rt_runt;
  logic [TXOFF_LEN_W-1:0] cur_beat;
  logic [TXOFF_LEN_W:0] cur_len;  // bytes through this beat
  logic [RingIdxW-1:0] cur_base;
  logic [RowAddrW:0] cur_start;
  txoff_job_t cur_job;
  logic cur_win;  // beat belongs to the header window
  logic [TXOFF_LEN_W-1:0] cur_row;  // row of the frame holding this beat
  logic cur_row_end;  // beat completes a body row
  logic route_ok;
  logic body_pend;  // a complete body row waits for a write slot
  logic body_wr_done;
  logic [RowAddrW-1:0] body_addr;
  logic [RowW-1:0] body_row;
  logic [DataW-1:0] body_stage[RowBeats-1];
  logic [DataW-1:0] body_first;  // beat 0 of the row waiting for its write slot
  logic [DataW-1:0] body_end;  // the beat that completed it

  assign cur_beat  = fb_first ? '0 : rt_beat;
  assign cur_len   = (fb_first ? '0 : {1'b0, rt_len}) + (TXOFF_LEN_W + 1)'(fb_nb);
  assign cur_base  = fb_first ? ring_wr : rt_base;
  assign cur_start = fb_first ? alloc_ptr : rt_start;

  always_comb begin
    cur_job          = fb_job;
    cur_job.sav_deny = fb_first ? sav_deny_now : rt_sav_deny;
    cur_job.runt     = fb_first ? fb_job.runt : rt_runt;
  end

  assign cur_win = (cur_beat < TXOFF_LEN_W'(WinBeats));
  assign cur_row = cur_beat >> 2;
  assign cur_row_end = !cur_win && (fb_last || (cur_beat[1:0] == 2'(RowBeats - 1)))
                    && (cur_row < TXOFF_LEN_W'(MaxRows));
  assign rows_used = alloc_ptr - free_ptr;

  always_comb begin
    route_ok = 1'b1;
    if (fb_first && ((frames >= 4'(TXOFF_MAX_FRAMES))
                     || ((RowAddrW + 1)'(TxRows) - rows_used < (RowAddrW + 1)'(MaxRows)))) begin
      route_ok = 1'b0;
    end
    if (cur_win && (ring_count >= (RingIdxW + 1)'(RingBeats))) route_ok = 1'b0;
    if (cur_row_end && body_pend && !body_wr_done) route_ok = 1'b0;
    if (sav_need && !sav_head_valid) route_ok = 1'b0;
  end

  assign route_fire = fb_valid && route_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_beat <= '0;
      rt_len  <= '0;
    end else if (route_fire) begin
      rt_beat <= (cur_beat == '1) ? cur_beat : cur_beat + 1'b1;
      rt_len  <= cur_len[TXOFF_LEN_W] ? '1 : cur_len[TXOFF_LEN_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (route_fire && fb_first) begin
      rt_base     <= ring_wr;
      rt_start    <= alloc_ptr;
      rt_sav_deny <= sav_deny_now;
      rt_runt     <= fb_job.runt;
    end
  end

  // Header template of a large send: the first segment's window beats as sent, per context
  // (the template RAM is in ebt_txoff_in).
  assign tpl_wr_en   = route_fire && cur_win && cur_job.seg.seg && cur_job.seg.first
                    && !cur_job.silent;
  assign tpl_wr_addr = {CtxIdxW'(cur_job.seg.ctx), TplBeatW'(cur_beat)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr    <= '0;
      ring_count <= '0;
    end else begin
      if (route_fire && cur_win) ring_wr <= ring_wr + 1'b1;
      ring_count <= ring_count + (RingIdxW + 1)'(route_fire && cur_win)
                  - (ring_free ? (RingIdxW + 1)'(ring_free_nw) : '0);
    end
  end

  assign ring_free = frame_done;

  // Frames in flight and TX buffer rows.
  logic [TXOFF_NROW_W-1:0] end_rows;
  logic [   TXOFF_LEN_W:0] end_rows_full;
  logic                    end_rows_cap;  // too long: rows beyond the maximum not written

  assign end_rows_full = (cur_len + (TXOFF_LEN_W + 1)'(RowBytes - 1)) >> RowByteW;
  assign end_rows_cap  = (end_rows_full > (TXOFF_LEN_W + 1)'(MaxRows));
  assign end_rows      = end_rows_cap ? TXOFF_NROW_W'(MaxRows) : TXOFF_NROW_W'(end_rows_full);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames    <= '0;
      alloc_ptr <= '0;
    end else begin
      frames <= frames + 4'(route_fire && fb_first) - 4'(frame_done);
      if (route_fire && fb_last) alloc_ptr <= cur_start + (RowAddrW + 1)'(end_rows);
    end
  end

  // Body rows: beats 0..2 of a row wait in body_stage; the last beat completes the row.
  always_ff @(posedge clk) begin
    if (route_fire && !cur_win && (cur_beat[1:0] != 2'(RowBeats - 1))) begin
      body_stage[cur_beat[1:0]] <= fb_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_pend <= 1'b0;
    end else if (route_fire && cur_row_end) begin
      body_pend <= 1'b1;
    end else if (body_wr_done) begin
      body_pend <= 1'b0;
    end
  end

  // A row completed in cycle t is written in t + 1 or t + 2 (the next write slot). The next
  // row's beat b routes in t + 1 + b at the earliest and overwrites body_stage[b] at the end
  // of that cycle, so beats 1 and 2 are read from body_stage; beat 0 is kept apart with the
  // completing beat. Lanes after a partial row's last beat are not frame bytes (the reader
  // sends zeros there).
  if (RowBeats != 4) begin : g_bad_row_beats
    $error("ebt_txoff: body rows are staged for four beats");
  end

  always_ff @(posedge clk) begin
    if (route_fire && cur_row_end) begin
      body_addr  <= RowAddrW'(cur_start) + RowAddrW'(cur_row);
      body_first <= (cur_beat[1:0] == 2'd0) ? fb_data : body_stage[0];
      body_end   <= fb_data;
    end
  end

  assign body_row = {body_end, body_stage[2], body_stage[1], body_first};

  // Body checksum: every beat after the window; a frame without body sends one empty beat
  // (its last, a window beat) so that every frame has one body sum, in order.
  logic             body_cs_valid;
  logic             body_cs_start;
  logic [KeepW-1:0] body_cs_mask;
  logic             body_out_valid;
  logic [     15:0] body_out_sum;

  assign body_cs_valid = route_fire && (!cur_win || fb_last);
  assign body_cs_start = cur_win || (cur_beat == TXOFF_LEN_W'(WinBeats));
  always_comb begin
    for (int unsigned j = 0; j < KeepW; j++) body_cs_mask[j] = !cur_win && (NbW'(j) < fb_nb);
  end

  ebt_csum #(
    .Lanes(Lanes)
  ) u_csum_body (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (body_cs_valid),
    .in_start (body_cs_start),
    .in_last  (fb_last),
    .in_swap  (1'b0),
    .in_data  (fb_data),
    .in_mask  (body_cs_mask),
    .out_valid(body_out_valid),
    .out_sum  (body_out_sum)
  );

  logic                                    bsum_valid;
  logic                                    bsum_ready;
  logic [                            15:0] bsum;
  logic                                    bsum_in_ready;

  logic [$clog2(TXOFF_MAX_FRAMES + 1)-1:0] bsum_fifo_count;  // fill level, not needed
  ebt_fifo #(
    .Width(16),
    .Depth(TXOFF_MAX_FRAMES)
  ) u_bsum_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (body_out_valid),
    .in_ready  (bsum_in_ready),
    .in_data   (body_out_sum),
    .out_valid (bsum_valid),
    .out_ready (bsum_ready),
    .out_data  (bsum),
    .fifo_count(bsum_fifo_count)
  );

  // Window beats as routed, with the window record so far, to the parser.
  logic       wb_wlast;
  txoff_win_t wb_win;

  assign wb_wlast = fb_last || (cur_beat == TXOFF_LEN_W'(WinBeats - 1));

  always_comb begin
    wb_win           = '0;
    wb_win.base      = TXOFF_RING_W'(cur_base);
    wb_win.nw        = TXOFF_NW_W'(cur_beat + 1'b1);
    wb_win.win_bytes = TXOFF_OFS_W'(cur_len);
    wb_win.req_ip    = cur_job.ip_csum;
    wb_win.req_l4    = cur_job.l4_csum;
    wb_win.tun       = cur_job.tun;
    wb_win.req_iip   = cur_job.iip_csum;
    wb_win.req_il4   = cur_job.il4_csum;
    wb_win.runt      = cur_job.runt;
    wb_win.seg       = cur_job.seg;
  end

  // Frame end record.
  txoff_end_t end_d;
  logic       end_in_ready;
  logic       end_valid;
  logic       end_ready;
  txoff_end_t end_q;

  always_comb begin
    end_d           = '0;
    end_d.job       = cur_job;
    end_d.len       = cur_len[TXOFF_LEN_W] ? '1 : cur_len[TXOFF_LEN_W-1:0];
    end_d.err       = fb_err;
    end_d.flush     = fb_flush;
    end_d.too_long  = (cur_len > (TXOFF_LEN_W + 1)'(Cfg.max_frame_bytes));
    end_d.start_row = TXOFF_ROW_W'(cur_start);
    end_d.rows      = end_rows;
  end

  // A register-file RAM of TXOFF_REC_DEPTH rows, of which the frames in flight use
  // TXOFF_MAX_FRAMES; an entry is visible two cycles after its push, before the frame's body
  // sum (csum_latency after its last beat).
  logic [$clog2(TXOFF_REC_DEPTH + 1)-1:0] end_fifo_count;  // fill level, not needed
  ebt_fifo_ram #(
    .Width($bits(txoff_end_t)),
    .Depth(TXOFF_REC_DEPTH)
  ) u_end_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (route_fire && fb_last),
    .in_ready  (end_in_ready),
    .in_data   (end_d),
    .out_valid (end_valid),
    .out_ready (end_ready),
    .out_data  (end_q),
    .fifo_count(end_fifo_count)
  );

  // ------------------------------------------------------------------------------------
  // Parse, window scan, finalize, TX buffer
  // ------------------------------------------------------------------------------------
  logic                         dec_valid;
  txoff_dec_t                   dec;
  logic                         sv_valid;
  txoff_sval_t                  sv;
  logic                         sv_in_ready;
  logic                         sv_head_valid;
  logic                         prs_valid;
  txoff_pfix_t                  prs;
  logic                         wres_valid;
  logic                         wres_ready;
  txoff_wres_t                  wres;
  logic                         hold_wr_valid;
  logic                         hold_wr_ready;
  logic          [RowAddrW-1:0] hold_wr_addr;
  logic          [    RowW-1:0] hold_wr_data;
  logic                         rd_valid;
  logic                         rd_ready;
  txoff_rd_t                    rd;
  logic                         fin_cmpl_valid;
  logic                         fin_cmpl_ready;
  ebt_cmpl_req_t                fin_cmpl;
  logic                         sent;
  logic                         dropped;

  logic                         sc_valid;
  logic          [   DataW-1:0] sc_data;
  logic          [     NbW-1:0] sc_nb;
  logic                         sc_wlast;
  txoff_pst_t                   sc_st;
  logic                         res_push;
  logic                         res_in_ready;
  logic                         dec_push;
  logic                         dec_in_ready;
  logic                         ip_out_valid;
  logic                         l4_out_valid;
  logic                         ip_split_bad;
  logic                         ip_part_bad;
  logic                         al_valid;

  logic          [     NwW-1:0] sc_nw;
  logic                         sc_seg;

  ebt_txoff_parse #(
    .Cfg(Cfg)
  ) u_parse (
    .clk      (clk),
    .rst_n    (rst_n),
    .wb_valid (route_fire && cur_win),
    .wb_data  (fb_data),
    .wb_nb    (fb_nb),
    .wb_wlast (wb_wlast),
    .wb_win   (wb_win),
    .sc_valid (sc_valid),
    .sc_data  (sc_data),
    .sc_nb    (sc_nb),
    .sc_wlast (sc_wlast),
    .sc_nw    (sc_nw),
    .sc_seg   (sc_seg),
    .sc_st    (sc_st),
    .dec_valid(dec_valid),
    .dec      (dec),
    .sv_valid (sv_valid),
    .sv       (sv),
    .prs_valid(prs_valid),
    .prs      (prs)
  );

  ebt_txoff_scan #(
    .Cfg(Cfg)
  ) u_scan (
    .clk          (clk),
    .rst_n        (rst_n),
    .sc_valid     (sc_valid),
    .sc_data      (sc_data),
    .sc_nb        (sc_nb),
    .sc_wlast     (sc_wlast),
    .sc_nw        (sc_nw),
    .sc_seg       (sc_seg),
    .sc_st        (sc_st),
    .dec_valid    (dec_valid),
    .dec          (dec),
    .sv_valid     (sv_valid),
    .sv           (sv),
    .prs_valid    (prs_valid),
    .prs          (prs),
    .wres_valid   (wres_valid),
    .wres_ready   (wres_ready),
    .wres         (wres),
    .res_push     (res_push),
    .res_in_ready (res_in_ready),
    .dec_push     (dec_push),
    .dec_in_ready (dec_in_ready),
    .sv_in_ready  (sv_in_ready),
    .sv_head_valid(sv_head_valid),
    .ip_out_valid (ip_out_valid),
    .l4_out_valid (l4_out_valid),
    .ip_split_bad (ip_split_bad),
    .ip_part_bad  (ip_part_bad),
    .al_valid     (al_valid)
  );

  ebt_txoff_fin #(
    .Cfg(Cfg)
  ) u_fin (
    .clk          (clk),
    .rst_n        (rst_n),
    .hdr_wr_en    (route_fire && cur_win),
    .hdr_wr_idx   (ring_wr),
    .hdr_wr_data  (fb_data),
    .wres_valid   (wres_valid),
    .wres_ready   (wres_ready),
    .wres         (wres),
    .end_valid    (end_valid),
    .end_ready    (end_ready),
    .frm_end      (end_q),
    .body_valid   (bsum_valid),
    .body_ready   (bsum_ready),
    .body_sum     (bsum),
    .hold_wr_valid(hold_wr_valid),
    .hold_wr_ready(hold_wr_ready),
    .hold_wr_addr (hold_wr_addr),
    .hold_wr_data (hold_wr_data),
    .rd_valid     (rd_valid),
    .rd_ready     (rd_ready),
    .rd           (rd),
    .cmpl_valid   (fin_cmpl_valid),
    .cmpl_ready   (fin_cmpl_ready),
    .cmpl         (fin_cmpl),
    .frame_done   (frame_done),
    .fail_valid   (txoff_txdma_fail_valid),
    .fail         (txoff_txdma_fail),
    .ring_free_nw (ring_free_nw)
  );

  ebt_txoff_txbuf #(
    .Cfg(Cfg)
  ) u_txbuf (
    .clk          (clk),
    .rst_n        (rst_n),
    .body_wr_valid(body_pend),
    .body_wr_addr (body_addr),
    .body_wr_data (body_row),
    .body_wr_done (body_wr_done),
    .hold_wr_valid(hold_wr_valid),
    .hold_wr_ready(hold_wr_ready),
    .hold_wr_addr (hold_wr_addr),
    .hold_wr_data (hold_wr_data),
    .rd_valid     (rd_valid),
    .rd_ready     (rd_ready),
    .rd           (rd),
    .free_ptr     (free_ptr),
    .port_valid   (txoff_port_valid),
    .port_ready   (txoff_port_ready),
    .port_data    (txoff_port_data),
    .port_keep    (txoff_port_keep),
    .port_last    (txoff_port_last),
    .sent         (sent),
    .dropped      (dropped)
  );

  // ------------------------------------------------------------------------------------
  // Completion requests and credits
  // ------------------------------------------------------------------------------------
  logic [$clog2(4 + 1)-1:0] cmpl_fifo_count;  // fill level, not needed
  ebt_fifo #(
    .Width($bits(ebt_cmpl_req_t)),
    .Depth(4)
  ) u_cmpl_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (fin_cmpl_valid),
    .in_ready  (fin_cmpl_ready),
    .in_data   (fin_cmpl),
    .out_valid (txoff_cmpl_req_valid),
    .out_ready (txoff_cmpl_req_ready),
    .out_data  (txoff_cmpl_req),
    .fifo_count(cmpl_fifo_count)
  );

  // Credits in job order: a flush at its meta, every other job once the TX buffer reader
  // has released its frame (sent or dropped) and cmpl has taken its completion request (if
  // it has one), behind the earlier jobs (txdma's drain record pops one entry per credit).
  // A disable's acknowledgement and a reset's work count follow the credits, so they never
  // run ahead of a completion still waiting here for room in cmpl.
  ebt_txoff_credit #(
    .Cfg(Cfg)
  ) u_credit (
    .clk           (clk),
    .rst_n         (rst_n),
    .meta_fire     (meta_fire),
    .meta_flush    (meta_flush),
    .committed     (frame_done),
    .committed_cmpl(fin_cmpl_valid && fin_cmpl_ready),
    .released      (sent || dropped),
    .cmpl_taken    (txoff_cmpl_req_valid && txoff_cmpl_req_ready),
    .credit        (txoff_txsched_credit)
  );

  // Never low on a push (frames in flight bound them); checked by ebt_txoff_chk.
  logic unused_top;
  assign unused_top = ^{bsum_in_ready, end_in_ready, bsum_fifo_count,
                       end_fifo_count, cmpl_fifo_count};

endmodule
