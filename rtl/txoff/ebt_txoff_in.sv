// ebt_txoff_in: input stage of the transmit offload pipeline of one port.
// Function: takes a job's meta and then its beats from txdma; keeps which segmentation
//           contexts are live and for which queue (a disable or scrub forgets its context,
//           a stop does not); builds a continuation segment from its context's header
//           template (ebt_ram_1r1w, written by the route stage with the first segment's
//           window beats) and its payload beats, which txdma placed behind the template's
//           last byte; inserts the VLAN tag after the source MAC (vlan_ins), with one more
//           beat when the tag makes the last beat overflow; gives a refused send and the end
//           of a failed send (seg_end) one empty beat. Each beat, as it will be sent, goes
//           into the stage register fb_*; a job that txdma flushed after its meta is marked
//           on its last beat (fb_flush).
// Latency:  beat in to the stage register 1 cycle; a continuation's template beats are read
//           one cycle ahead of use, the first one cycle after its meta.
// Handshakes: meta and data valid-ready in (a job's meta before its beats; the next meta is
//           taken with the last beat); the stage register is valid until route_fire;
//           meta_fire, meta_flush and meta_cont describe the meta taken this cycle.
module ebt_txoff_in #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           DataW    = Cfg.data_w,
  localparam int unsigned           KeepW    = DataW / 8,
  localparam int unsigned           NbW      = $clog2(KeepW) + 1,
  localparam int unsigned           RowBytes = ebt_txoff_pkg::TXOFF_ROW_BEATS * KeepW,
  localparam int unsigned           WinBytes = (RowBytes >= 128) ? RowBytes : 128,
  localparam int unsigned           TplBeats = WinBytes / KeepW,
  localparam int unsigned           TplAddrW = ebt_cfg_pkg::idx_w(Cfg.tso_ctx) + $clog2(TplBeats)
) (
  input  logic                                     clk,
  input  logic                                     rst_n,
  // queue configuration push (qm -> all)
  input  logic                                     qm_all_qcfg_valid,
  // Only the fields this unit uses are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input  ebt_pkg::ebt_qcfg_t                       qm_all_qcfg,
  /* verilator lint_on UNUSEDSIGNAL */
  // job meta (txdma -> txoff)
  input  logic                                     txdma_txoff_meta_valid,
  output logic                                     txdma_txoff_meta_ready,
  // Only the fields this unit uses are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input  ebt_pkg::ebt_tx_meta_t                    txdma_txoff_meta,
  /* verilator lint_on UNUSEDSIGNAL */
  // job data (txdma -> txoff), byte 0 in lane 0
  input  logic                                     txdma_txoff_valid,
  output logic                                     txdma_txoff_ready,
  input  logic                      [   DataW-1:0] txdma_txoff_data,
  input  logic                      [   KeepW-1:0] txdma_txoff_keep,
  input  logic                                     txdma_txoff_last,
  input  logic                                     txdma_txoff_err,
  input  logic                                     txdma_txoff_flush,
  // meta taken this cycle (to the source address lookup and the credit counter)
  output logic                                     meta_fire,
  output logic                                     meta_flush,
  output logic                                     meta_cont,
  // header template writes of a first segment (route stage)
  input  logic                                     tpl_wr_en,
  input  logic                      [TplAddrW-1:0] tpl_wr_addr,
  input  logic                      [   DataW-1:0] tpl_wr_data,
  // stage register: one beat of the frame as sent (to the route stage)
  output logic                                     fb_valid,
  output logic                      [   DataW-1:0] fb_data,
  output logic                      [     NbW-1:0] fb_nb,
  output logic                                     fb_first,
  output logic                                     fb_last,
  output logic                                     fb_err,
  output logic                                     fb_flush,
  output ebt_txoff_pkg::txoff_job_t                fb_job,
  input  logic                                     route_fire
);

  import ebt_pkg::*;
  import ebt_txoff_pkg::*;

  localparam int unsigned BeatBytes = KeepW;
  localparam int unsigned ByteIdxW = $clog2(BeatBytes);
  localparam int unsigned NumCtx = Cfg.tso_ctx;
  localparam int unsigned CtxIdxW = ebt_cfg_pkg::idx_w(NumCtx);
  localparam int unsigned TplBeatW = $clog2(TplBeats);
  localparam int unsigned TplDepth = NumCtx * TplBeats;

  if ((1 << CtxIdxW) != NumCtx) begin : g_bad_ctx
    $error("ebt_txoff_in: segmentation contexts must be a power of two");
  end
  if (TplAddrW != CtxIdxW + TplBeatW) begin : g_bad_tpl
    $error("ebt_txoff_in: template address is context and beat");
  end

  // ------------------------------------------------------------------------------------
  // Segmentation contexts: which are live, and for which queue
  // ------------------------------------------------------------------------------------
  // A context is live from its send's first segment to its last (at the meta). A
  // QOP_DISABLE or QOP_SCRUB push of the send's queue forgets it: txdma frees the context at
  // the same push, and a later segment that still arrives is dropped silently. A QOP_STOP
  // forgets nothing: the send's remaining segments, or the end of a failed send, still
  // come and complete it. txdma decides staleness (flush metas), so txoff keeps no queue
  // epochs.
  logic [NumCtx-1:0] ctx_live;
  logic [ QID_W-1:0] ctx_qid                                                    [NumCtx];
  logic              ctx_set;  // a send's first segment takes its context
  logic              ctx_clr;  // a send's last segment leaves its context
  logic              forget;

  logic [NumCtx-1:0] ctx_live_now;  // live, with a forget of this cycle applied

  assign forget = qm_all_qcfg_valid && !qm_all_qcfg.rx &&
                  ((qm_all_qcfg.op == QOP_DISABLE) || (qm_all_qcfg.op == QOP_SCRUB));

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      ctx_live_now[c] = ctx_live[c] && !(forget && (ctx_qid[c] == qm_all_qcfg.qid));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_live <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (ctx_set && (CtxIdxW'(txdma_txoff_meta.ctx) == CtxIdxW'(c))) begin
          ctx_live[c] <= 1'b1;
        end else if ((ctx_clr && (CtxIdxW'(txdma_txoff_meta.ctx) == CtxIdxW'(c)))
                     || (forget && (ctx_qid[c] == qm_all_qcfg.qid))) begin
          ctx_live[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (ctx_set && (CtxIdxW'(txdma_txoff_meta.ctx) == CtxIdxW'(c))) begin
        ctx_qid[c] <= txdma_txoff_meta.qid;
      end
    end
  end

  // ------------------------------------------------------------------------------------
  // Input: meta, then the job's beats
  // ------------------------------------------------------------------------------------
  logic                         in_busy;  // the accepted meta's beats are still arriving
  logic                         in_first;  // next beat into the VLAN stage is the frame's first
  logic                         in_synth;  // a refused send or a send's end: one empty beat
  logic                         in_inj;  // the job is a continuation built from its template
  txoff_job_t                   in_job;
  logic       [ VLAN_TCI_W-1:0] in_tci;
  logic                         data_fire;
  logic                         vs_adv;  // the VLAN stage register takes a beat this cycle
  logic                         vs_beat;  // a beat is offered to the VLAN stage register
  logic                         vs_fire;
  logic                         ins_extra;  // a carried tail beat of an inserted tag is due
  logic       [        NbW-1:0] ins_extra_nb;
  logic                         ins_extra_err;
  logic                         ins_extra_flush;
  logic       [           31:0] ins_carry;  // last four bytes of the previous beat
  logic                         in_need_extra;
  logic       [        NbW-1:0] in_nb;
  txoff_job_t                   meta_job;
  logic       [TXOFF_OFS_W-1:0] meta_hdr_end;

  always_comb begin
    in_nb = '0;
    for (int unsigned j = 0; j < KeepW; j++) in_nb = in_nb + NbW'(txdma_txoff_keep[j]);
  end

  // The beat overflows into one more output beat when the tag makes it longer than a beat:
  // more than BeatBytes - 4 bytes. Only a packet or a first segment inserts a tag, and its
  // keep is contiguous from lane 0, so keep bit BeatBytes - 4 tells (no byte count here:
  // this decides the meta ready).
  assign in_need_extra = in_job.vlan_ins && txdma_txoff_last && txdma_txoff_keep[BeatBytes-4];

  // Template beats of a continuation: inj_hb whole beats, then (inj_lane != 0) one beat
  // that takes bytes below inj_lane from the template and the rest from the first payload
  // beat, whose first byte txdma placed at that lane.
  logic [TplBeatW:0] inj_cnt;  // template beats sent so far
  logic [TplBeatW:0] inj_hb;
  logic [ByteIdxW-1:0] inj_lane;
  logic inj_alone;  // a whole template beat is due
  logic inj_merge;  // the template's last beat shares this beat with payload
  logic tpl_dv;  // the template read data holds beat inj_cnt
  logic tpl_start;  // the first template read of the job is due
  logic tpl_use;  // the template beat goes into the VLAN stage this cycle
  logic tpl_more;
  logic tpl_rd_en;
  logic [TplAddrW-1:0] tpl_rd_addr;
  logic [DataW-1:0] tpl_rd_data;

  assign inj_alone = in_busy && in_inj && (inj_cnt < inj_hb);
  assign inj_merge = in_busy && in_inj && (inj_cnt == inj_hb) && (inj_lane != '0);

  assign txdma_txoff_ready = in_busy && vs_adv && !ins_extra && !in_synth && !inj_alone
                          && !(inj_merge && !tpl_dv);
  assign data_fire = txdma_txoff_valid && txdma_txoff_ready;
  assign vs_beat = data_fire || ins_extra || (in_busy && in_synth) || (inj_alone && tpl_dv);
  assign vs_fire = vs_adv && vs_beat;
  assign txdma_txoff_meta_ready = !ins_extra
                               && (!in_busy || (data_fire && txdma_txoff_last
                                                && !in_need_extra));
  assign meta_fire = txdma_txoff_meta_valid && txdma_txoff_meta_ready;
  assign meta_flush = txdma_txoff_meta.flush;
  assign meta_cont = txdma_txoff_meta.seg && !txdma_txoff_meta.seg_first;
  assign meta_hdr_end = TXOFF_OFS_W'(txdma_txoff_meta.hdr_len)
                     + (txdma_txoff_meta.vlan_ins ? TXOFF_OFS_W'(32'd4) : '0);

  assign ctx_set = meta_fire && !meta_flush && !txdma_txoff_meta.tso_bad
                && txdma_txoff_meta.seg && txdma_txoff_meta.seg_first
                && !txdma_txoff_meta.seg_last;
  assign ctx_clr = meta_fire && !meta_flush && meta_cont && txdma_txoff_meta.seg_last;

  always_comb begin
    meta_job = '0;
    meta_job.qid = txdma_txoff_meta.qid;
    meta_job.func = txdma_txoff_meta.func;
    meta_job.epoch = txdma_txoff_meta.epoch;
    meta_job.seq = txdma_txoff_meta.seq;
    meta_job.first_idx = txdma_txoff_meta.first_idx;
    meta_job.desc_count = txdma_txoff_meta.desc_count;
    meta_job.ip_csum = txdma_txoff_meta.ip_csum;
    meta_job.l4_csum = txdma_txoff_meta.l4_csum;
    meta_job.tun = txdma_txoff_meta.tun;
    meta_job.iip_csum = txdma_txoff_meta.iip_csum;
    meta_job.il4_csum = txdma_txoff_meta.il4_csum;
    // A continuation's template already carries the inserted tag.
    meta_job.vlan_ins = txdma_txoff_meta.vlan_ins && !meta_cont;
    meta_job.tso_bad = txdma_txoff_meta.tso_bad;
    meta_job.seg_end = txdma_txoff_meta.seg_end;
    meta_job.silent = meta_cont && !ctx_live_now[CtxIdxW'(txdma_txoff_meta.ctx)];
    meta_job.seg.seg = txdma_txoff_meta.seg && !txdma_txoff_meta.tso_bad;
    meta_job.seg.first = txdma_txoff_meta.seg_first;
    meta_job.seg.last = txdma_txoff_meta.seg_last;
    meta_job.seg.ctx = txdma_txoff_meta.ctx;
    meta_job.seg.idx = txdma_txoff_meta.seg_idx;
    meta_job.seg.off = txdma_txoff_meta.seg_off;
    meta_job.seg.hdr_end = meta_hdr_end;
    meta_job.seg.len     = TXOFF_LEN_W'(txdma_txoff_meta.len)
                         + (txdma_txoff_meta.vlan_ins ? TXOFF_LEN_W'(32'd4) : '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_busy  <= 1'b0;
      in_first <= 1'b0;
      in_synth <= 1'b0;
      in_inj   <= 1'b0;
    end else begin
      if (meta_fire) begin
        in_busy <= !meta_flush;
        in_first <= 1'b1;
        in_synth <= !meta_flush && (txdma_txoff_meta.tso_bad || txdma_txoff_meta.seg_end);
        in_inj   <= !meta_flush && !txdma_txoff_meta.tso_bad && !txdma_txoff_meta.seg_end
                 && meta_cont && ctx_live_now[CtxIdxW'(txdma_txoff_meta.ctx)];
      end else if ((data_fire && txdma_txoff_last) || (vs_fire && in_synth)) begin
        in_busy  <= 1'b0;
        in_synth <= 1'b0;
        in_inj   <= 1'b0;
      end
      if (vs_fire && !meta_fire) in_first <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_fire) begin
      in_job   <= meta_job;
      in_tci   <= txdma_txoff_meta.vlan_tci;
      inj_hb   <= (TplBeatW + 1)'(meta_hdr_end >> ByteIdxW);
      inj_lane <= meta_hdr_end[ByteIdxW-1:0];
    end
  end

  // Template reads, one cycle ahead of use. The first read waits one cycle after the meta:
  // the first segment's last header beat may be written in the meta's cycle.
  assign tpl_use = vs_adv && ((inj_alone && tpl_dv) || (inj_merge && data_fire));
  assign tpl_more = (inj_cnt + 1'b1 < inj_hb) || ((inj_cnt + 1'b1 == inj_hb) && (inj_lane != '0));
  assign tpl_rd_en = tpl_start || (tpl_use && tpl_more);
  assign tpl_rd_addr = {
    CtxIdxW'(in_job.seg.ctx), tpl_start ? TplBeatW'(0) : TplBeatW'(inj_cnt + 1'b1)
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpl_start <= 1'b0;
      tpl_dv    <= 1'b0;
      inj_cnt   <= '0;
    end else begin
      tpl_start <= meta_fire && !meta_flush && !txdma_txoff_meta.tso_bad
                && !txdma_txoff_meta.seg_end && meta_cont
                && ctx_live_now[CtxIdxW'(txdma_txoff_meta.ctx)];
      if (tpl_rd_en) tpl_dv <= 1'b1;
      else if (tpl_use) tpl_dv <= 1'b0;
      if (meta_fire) inj_cnt <= '0;
      else if (tpl_use) inj_cnt <= inj_cnt + 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------
  // VLAN insertion: 4-byte 802.1Q tag after byte 11; later bytes move up by four.
  // Template beats of a continuation enter here too.
  // ------------------------------------------------------------------------------------
  logic [DataW-1:0] vs_data;
  logic [  NbW-1:0] vs_nb;
  logic             vs_last;
  logic [    NbW:0] vs_total;
  logic [     31:0] vs_tag;

  assign vs_adv   = !fb_valid || route_fire;
  assign vs_tag   = {in_tci[7:0], in_tci[15:8], ETH_TYPE_VLAN[7:0], ETH_TYPE_VLAN[15:8]};
  assign vs_total = {1'b0, in_nb} + (NbW + 1)'(32'd4);

  always_comb begin
    vs_data = txdma_txoff_data;
    vs_nb   = in_nb;
    vs_last = txdma_txoff_last;
    if (ins_extra) begin
      vs_data       = '0;
      vs_data[31:0] = ins_carry;
      vs_nb         = ins_extra_nb;
      vs_last       = 1'b1;
    end else if (in_synth) begin
      vs_data = '0;
      vs_nb   = '0;
      vs_last = 1'b1;
    end else if (inj_alone) begin
      vs_data = tpl_rd_data;
      vs_nb   = NbW'(BeatBytes);
      vs_last = 1'b0;
    end else if (inj_merge) begin
      for (int unsigned j = 0; j < BeatBytes; j++) begin
        if (ByteIdxW'(j) < inj_lane) vs_data[8*j+:8] = tpl_rd_data[8*j+:8];
      end
      vs_nb = NbW'(inj_lane) + in_nb;
    end else if (in_job.vlan_ins) begin
      for (int unsigned j = 0; j < BeatBytes; j++) begin
        if (in_first && (j < 12)) vs_data[8*j+:8] = txdma_txoff_data[8*j+:8];
        else if (in_first && (j < 16)) vs_data[8*j+:8] = vs_tag[8*(j-12)+:8];
        else if (!in_first && (j < 4)) vs_data[8*j+:8] = ins_carry[8*j+:8];
        else vs_data[8*j+:8] = txdma_txoff_data[8*(j-4)+:8];
      end
      vs_nb   = (vs_total > (NbW + 1)'(BeatBytes)) ? NbW'(BeatBytes) : NbW'(vs_total);
      vs_last = txdma_txoff_last && !in_need_extra;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_valid  <= 1'b0;
      ins_extra <= 1'b0;
    end else begin
      if (vs_adv) fb_valid <= vs_beat;
      if (ins_extra && vs_adv) ins_extra <= 1'b0;
      else if (data_fire && in_need_extra) ins_extra <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (vs_fire) begin
      fb_data <= vs_data;
      fb_nb <= vs_nb;
      fb_first <= !ins_extra && in_first;
      fb_last <= vs_last;
      fb_err <= ins_extra ? ins_extra_err : (txdma_txoff_err && txdma_txoff_last && data_fire);
      fb_flush <= ins_extra ? ins_extra_flush
                            : (txdma_txoff_flush && txdma_txoff_last && data_fire);
      fb_job <= in_job;
      if (!ins_extra && in_first) begin
        fb_job.runt <= in_job.vlan_ins && txdma_txoff_last && (in_nb < NbW'(32'd14));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_fire) begin
      ins_carry       <= txdma_txoff_data[DataW-32+:32];
      ins_extra_nb    <= NbW'(vs_total - (NbW + 1)'(BeatBytes));
      ins_extra_err   <= txdma_txoff_err && txdma_txoff_last;
      ins_extra_flush <= txdma_txoff_flush && txdma_txoff_last;
    end
  end

  // Header template of each context: written by the route stage, read here.
  ebt_ram_1r1w #(
    .Width(DataW),
    .Depth(TplDepth)
  ) u_tpl (
    .clk    (clk),
    .wr_en  (tpl_wr_en),
    .wr_addr(tpl_wr_addr),
    .wr_data(tpl_wr_data),
    .rd_en  (tpl_rd_en),
    .rd_addr(tpl_rd_addr),
    .rd_data(tpl_rd_data)
  );

endmodule
