// ebt_txdma_drain: in-order drain of one port's reorder ring in txdma.
// Function: takes the port's jobs in order; decides flush (stale job, epoch changed, or an
//           earlier payload error of the queue in this epoch), rebuilds the meta's segment
//           position (k and payload offset from per-context counters, lane from the header
//           length), sends the meta, then walks the job's reads through the ring one beat per
//           cycle as the beats arrive (valid bit per ring position), frees each position,
//           and hands the beats to the byte packer (ebt_txdma_pack) with their lane rotation;
//           a continuation segment starts at its lane. A flushed or refused job's beats are
//           released without output before its meta is sent. A payload error on any beat of
//           a packet is reported once per queue (QERR_PAY_RD, first descriptor) with the last
//           beat; in a segment that does not end its send it marks the send failed (fail_*)
//           and is reported with the send's last job, or at the queue's disable or scrub if
//           that comes first. A job whose queue is disabled or scrubbed later ends in flush.
//           A record without ring beats (no_beats: a buffer of a function whose reset walk
//           has ended) is consumed without reading the ring and ends its job with flush; a
//           job sent to txoff whose last record it is gets a one-byte last beat with flush.
// Latency:  job to meta 1 cycle (a discarded job's: after its reads); arrived beat to ring
//           read 1 cycle; ring read to output 5 cycles (RAM, two rotations, packer, slice).
// Handshakes: job, seg, meta and the data output are valid/ready; err is a push (room);
//           rob_wr_* has no ready (reserved at issue); rob_free_beat pulses per beat.
module ebt_txdma_drain
  import ebt_pkg::*;
  import ebt_txdma_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           DataW    = Cfg.data_w,
  localparam int unsigned           KeepW    = DataW / 8,
  localparam int unsigned           RobBeats = Cfg.txrob_bytes / KeepW,
  localparam int unsigned           RobAddrW = ebt_cfg_pkg::idx_w(RobBeats)
) (
  input  logic                            core_clk,
  input  logic                            core_rst_n,
  // Next job of the port, in job order
  input  logic                            job_valid,
  output logic                            job_ready,
  input  txd_job_t                        job,
  // Queue state lookup (combinational in the caller)
  output logic             [   QID_W-1:0] lk_qid,
  input  logic             [ EPOCH_W-1:0] lk_epoch,
  input  logic                            lk_hold,
  // Epoch-changing queue operation (not a stop) at the caller's registered push stage
  input  logic                            qop_valid,
  input  logic                            qop_end,        // a disable or scrub (not an enable)
  input  logic             [   QID_W-1:0] qop_qid,
  // Payload error report of a queue: a push into a FIFO (err_room: the FIFO is not full)
  output logic                            err_push,
  input  logic                            err_room,
  output ebt_qerr_t                       err_data,
  // Reads of the port in issue order
  input  logic                            seg_valid,
  output logic                            seg_ready,
  input  txd_seg_t                        seg,
  // Reorder-buffer writes from the read path (no ready)
  input  logic                            rob_wr_en,
  input  logic             [RobAddrW-1:0] rob_wr_addr,
  input  logic             [   DataW-1:0] rob_wr_data,
  input  logic                            rob_wr_err,
  output logic                            rob_free_beat,
  // Meta to txoff
  output logic                            meta_valid,
  input  logic                            meta_ready,
  output ebt_tx_meta_t                    meta,
  // Packet beats to txoff
  output logic                            out_valid,
  input  logic                            out_ready,
  output logic             [   DataW-1:0] out_data,
  output logic             [   KeepW-1:0] out_keep,
  output logic                            out_last,
  output logic                            out_err,
  output logic                            out_flush,
  // A large send failed at a payload read error (context, its first job number)
  output logic                            fail_valid,
  output ebt_tx_seg_fail_t                fail,
  // Job taken, for the per-function work count: sent (not flushed), and its function
  output logic                            sent_valid,
  output logic                            sent_busy,
  output logic             [  FUNC_W-1:0] sent_func
);

  localparam int unsigned LaneW = $clog2(KeepW);
  localparam int unsigned NumCtx = Cfg.tso_ctx;
  localparam int unsigned CtxW = ebt_cfg_pkg::idx_w(NumCtx);
  localparam int unsigned VlanB = 4;  // bytes of an inserted VLAN tag

  typedef enum logic [1:0] {
    DR_JOB  = 2'd0,  // waiting for the next job
    DR_META = 2'd1,  // meta offered to txoff
    DR_DATA = 2'd2,  // walking the job's reads
    DR_SKIP = 2'd3   // walking a discarded job's reads, before its meta
  } dr_state_e;

  dr_state_e dr_state;
  dr_state_e dr_state_next;
  logic cur_has_data;
  logic cur_discard;
  logic [DESC_CNT_W-1:0] cur_bufs;  // buffers of the packet not yet finished
  logic [QID_W-1:0] cur_qid;
  logic [RING_IDX_W-1:0] cur_first_idx;
  logic cur_err;  // error seen on an earlier beat of the packet
  logic cur_first;  // no beat of the job walked yet
  logic cur_stale;  // the job's queue was disabled or scrubbed after its meta was decided
  logic cur_drop;  // a buffer of the job was dropped (its function's reset walk has ended)
  logic [LaneW-1:0] cur_fill;  // packet bytes of the current output beat so far
  logic [TXD_BEATS_W-1:0] beat_k;  // beat of the current read
  logic [RobAddrW-1:0] rd_ptr;

  logic job_flush;
  logic job_take;
  logic job_end;  // the end of a failed large send: no data
  logic job_skip;  // a discarded job with reads: they are walked before its meta
  logic job_rep;  // the job ends a send whose earlier segment had a payload error
  logic cur_rep;  // the job being walked reports its send's earlier payload error
  logic cur_rep_due;  // the report of a send's end without data, due after its meta
  logic rep_due_set;
  // Per context: the job number of the send's first segment, and a payload error of the
  // send not yet reported (a segment that does not end the send defers its report), with
  // the failed send's queue and first descriptor; a pending report due at once (its queue
  // was disabled or scrubbed before the send's end).
  logic [JOB_SEQ_W-1:0] dr_seq[NumCtx];
  logic [NumCtx-1:0] dr_fail;
  logic [QID_W-1:0] dr_qid[NumCtx];
  logic [RING_IDX_W-1:0] dr_idx[NumCtx];
  logic [NumCtx-1:0] dr_due;
  logic [NumCtx-1:0] dr_clr;  // the job taken starts or ends the context's send
  logic [NumCtx-1:0] dr_qop;  // an operation of the queue of the context's pending report
  logic [NumCtx-1:0] dr_due_set;
  logic dr_due_any;
  logic [CtxW-1:0] dr_due_ctx;
  logic qrep_push;  // a pending report made due by its queue's operation
  logic fail_qop;  // a failure seen in the cycle of its queue's operation

  // Ring state in flops: arrived beats and the error of each beat.
  logic [RobBeats-1:0] rob_vld;
  logic [RobBeats-1:0] rob_err;

  // ---------------------------------------------------------------------------- job and meta
  // A refused large send (tso_bad) has no data: reads made before the refusal are dropped.
  // A packet without bytes is sent as a flush.
  logic job_cont;
  logic [LaneW-1:0] job_lane;
  logic [TSO_CTX_W-1:0] job_ctx;
  logic [SEG_IDX_W-1:0] job_k;
  logic [PKT_LEN_W-1:0] job_off;
  ebt_tx_meta_t job_meta;
  // Segment number and payload offset of the next segment of each context: every segment
  // but the last carries mss payload bytes, so the offset advances by mss.
  logic [SEG_IDX_W-1:0] ctx_k[NumCtx];
  logic [PKT_LEN_W-1:0] ctx_off[NumCtx];

  assign lk_qid = job.meta.qid;
  assign job_end = txd_job_end(job);
  assign job_flush = job.meta.flush || (!job.has_data && !job.meta.tso_bad && !job_end) ||
                     (lk_epoch != job.meta.epoch) || lk_hold;
  assign job_skip = (job_flush || job.meta.tso_bad) && job.has_data;
  assign job_rep = !job_flush && job.meta.seg && !job.meta.seg_first && job.meta.seg_last &&
                   dr_fail[job.meta.ctx[CtxW-1:0]];
  assign job_ready = (dr_state == DR_JOB) && !cur_rep_due && !dr_due_any;
  assign job_take = job_valid && job_ready;
  // A job that is not flushed goes to txoff and is its function's work until txoff returns
  // its credit; a flushed one (a job of a scrubbed queue, whatever it waited behind) sends
  // nothing and is released here.
  assign sent_valid = job_take;
  assign sent_busy = !job_flush;
  assign sent_func = job.meta.func;
  assign meta_valid = (dr_state == DR_META);
  assign job_cont = job.meta.seg && !job.meta.seg_first;
  assign job_ctx = job.meta.ctx;
  assign job_lane = job_cont ? LaneW'(txd_raw_hdr(
    job.meta.off_raw
  ) + (job.meta.vlan_ins ? TUN_HDR_LEN_W'(VlanB) : '0)) : '0;
  assign job_k = job_cont ? ctx_k[job_ctx[CtxW-1:0]] : '0;
  assign job_off = job_cont ? ctx_off[job_ctx[CtxW-1:0]] : '0;

  // Fewer contexts leave the upper bits of the context number zero.
  if (CtxW < TSO_CTX_W) begin : g_ctx_hi
    logic unused_ctx_hi;
    assign unused_ctx_hi = ^job_ctx[TSO_CTX_W-1:CtxW];
  end

  always_comb begin
    job_meta.qid        = job.meta.qid;
    job_meta.func       = job.meta.func;
    job_meta.epoch      = job.meta.epoch;
    job_meta.seq        = job.meta.seq;
    job_meta.first_idx  = job.meta.first_idx;
    job_meta.desc_count = job.meta.desc_count;
    job_meta.len        = job.meta.len;
    job_meta.ip_csum    = job.meta.ip_csum;
    job_meta.l4_csum    = job.meta.l4_csum;
    job_meta.tso        = job.meta.tso;
    job_meta.vlan_ins   = job.meta.vlan_ins;
    job_meta.vlan_tci   = job.meta.vlan_tci;
    job_meta.mss        = txd_raw_mss(job.meta.off_raw);
    job_meta.hdr_len    = txd_raw_hdr(job.meta.off_raw);
    job_meta.tun        = job.meta.off_raw.tun;
    job_meta.iip_csum   = txd_raw_iip(job.meta.off_raw);
    job_meta.il4_csum   = txd_raw_il4(job.meta.off_raw);
    job_meta.flush      = job_flush;
    job_meta.seg        = job.meta.seg;
    job_meta.seg_first  = job.meta.seg_first;
    job_meta.seg_last   = job.meta.seg_last;
    job_meta.ctx        = job.meta.ctx;
    job_meta.seg_idx    = job_k;
    job_meta.seg_off    = job_off;
    job_meta.lane       = TXD_LANE_W'(job_lane);
    job_meta.tso_bad    = job.meta.tso_bad && !job_flush;
    job_meta.seg_end    = job_end && !job_flush;
  end

  always_ff @(posedge core_clk) begin
    if (job_take) begin
      meta          <= job_meta;
      cur_has_data  <= job.has_data;
      cur_discard   <= job_flush || job.meta.tso_bad;
      cur_rep       <= job_rep;
      cur_qid       <= job.meta.qid;
      cur_first_idx <= job.meta.first_idx;
    end
  end

  // The epoch table changes the cycle after the push stage, so a push in the cycle the job
  // is taken (decided with the old epoch) counts as well.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cur_stale <= 1'b0;
    end else if (job_take) begin
      cur_stale <= qop_valid && (qop_qid == job.meta.qid);
    end else if (qop_valid && (qop_qid == cur_qid)) begin
      cur_stale <= 1'b1;
    end
  end

  // The counters follow the segments in job order, flushed ones included (a send's later
  // segments are all flushed once one is). They are updated from the meta register the
  // cycle after the job is taken, before the next job can be taken (two cycles later at
  // the earliest), so the adds stay off the job queue's output path.
  logic ctr_upd;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ctr_upd <= 1'b0;
    end else begin
      ctr_upd <= job_take && job.meta.seg;
    end
  end

  always_ff @(posedge core_clk) begin
    for (int c = 0; c < NumCtx; c++) begin
      if (ctr_upd && (meta.ctx == TSO_CTX_W'(c))) begin
        ctx_k[c]   <= meta.seg_idx + 1'b1;
        ctx_off[c] <= meta.seg_off + PKT_LEN_W'(meta.mss);
      end
    end
  end

  // First job number of each context's send (the send's name in a failure report), and its
  // payload error waiting for the send's last job. A first segment starts a send's state, a
  // last segment ends it. A disable or scrub of the send's queue before its end (it flushes
  // the send's later jobs) makes the pending report due at once: qm records it on a draining
  // queue and ignores it on a scrubbed one. A queue's drain ends only after cmpl's
  // acknowledgement, which follows the acknowledgements of txsched and dfetch, so the
  // report, made within a few cycles, reaches qm first. An enable (possible straight from
  // an error stop, which left the report pending) drops it: the queue's new epoch starts.
  always_ff @(posedge core_clk) begin
    for (int c = 0; c < NumCtx; c++) begin
      if (job_take && job.meta.seg && job.meta.seg_first && (job.meta.ctx == TSO_CTX_W'(c))) begin
        dr_seq[c] <= job.meta.seq;
      end
      if (fail_valid && (meta.ctx == TSO_CTX_W'(c))) begin
        dr_qid[c] <= cur_qid;
        dr_idx[c] <= cur_first_idx;
      end
    end
  end

  assign fail_qop = qop_valid && (qop_qid == cur_qid);

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      dr_clr[c] = job_take && job.meta.seg && (job.meta.seg_first || job.meta.seg_last) &&
                  (job.meta.ctx == TSO_CTX_W'(c));
      dr_qop[c] = qop_valid && dr_fail[c] && (dr_qid[c] == qop_qid) && !dr_clr[c];
      dr_due_set[c] = qop_end && (dr_qop[c] ||
                                  (fail_valid && fail_qop && (meta.ctx == TSO_CTX_W'(c))));
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      dr_fail <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (dr_clr[c] || dr_qop[c]) begin
          dr_fail[c] <= 1'b0;
        end else if (fail_valid && !fail_qop && (meta.ctx == TSO_CTX_W'(c))) begin
          dr_fail[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      dr_due <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (dr_due_set[c]) begin
          dr_due[c] <= 1'b1;
        end else if (qrep_push && (dr_due_ctx == CtxW'(c))) begin
          dr_due[c] <= 1'b0;
        end
      end
    end
  end

  assign dr_due_any = |dr_due;

  always_comb begin
    dr_due_ctx = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (dr_due[c]) dr_due_ctx = CtxW'(c);
    end
  end

  // ---------------------------------------------------------------------------- beat walk
  logic                     seg_last_beat;
  logic                     ring_beat;  // the record's beat is in the ring
  logic                     beat_out;  // the beat goes to the byte packer
  logic                     pkt_last;
  logic      [TXD_NB_W-1:0] beat_n;
  logic      [   LaneW-1:0] beat_lo;
  logic                     beat_err;
  logic                     beat_report;
  logic                     beat_flush;  // the job ends without completion
  logic                     beat_defer;  // a payload error here is reported with the send's end
  logic                     beat_end;  // the job's last beat, sent
  logic                     beat_ok;  // the job's last beat, sent and reportable
  logic                     beat_go;
  logic                     pipe_ready;
  logic                     pk_valid;
  txd_beat_t                pk_beat;
  logic      [   DataW-1:0] rob_rd_data;

  assign ring_beat = !seg.no_beats;
  assign seg_last_beat = seg.no_beats || (beat_k == (seg.beats - 1'b1));
  assign pkt_last = seg_last_beat && seg.buf_end && (cur_bufs == DESC_CNT_W'(1));
  // A record without beats has nothing to send but, as the last of a job sent to txoff, the
  // job's end: one byte (its content unused, the frame is dropped for err).
  assign beat_out = !cur_discard && (ring_beat || pkt_last);
  assign beat_n = seg.no_beats ? TXD_NB_W'(1) :
                  (beat_k == '0) ? seg.first_n : (seg_last_beat ? seg.last_n : TXD_NB_W'(KeepW));
  assign beat_lo = ((beat_k == '0) && ring_beat) ? seg.lane[LaneW-1:0] : '0;
  assign beat_err = cur_err || seg.no_beats || rob_err[rd_ptr];
  // A job whose queue's epoch changed after its meta left (its reads were late, for example
  // held past its function's reset time-out) ends with flush, so txoff drops it whole
  // without a completion, as a job flushed by the disable or reset; the queue is not
  // reported (it is disabled or scrubbed already), nor is a job whose buffer was dropped
  // for its function's reset. A segment that does not end its send defers its report to
  // the send's last job (meta seg_last), which comes after every read of the send, and
  // which makes it even when caught by a disable or scrub (the error was seen before).
  assign beat_flush = cur_stale || cur_drop || seg.no_beats;
  assign beat_defer = meta.seg && !meta.seg_last;
  assign beat_end = pkt_last && !cur_discard && !cur_drop && ring_beat;
  assign beat_ok = beat_end && !cur_stale;
  assign beat_report = (beat_ok && beat_err && !beat_defer) || (beat_end && cur_rep);
  assign fail_valid = beat_go && beat_ok && beat_err && beat_defer;
  assign fail.ctx = meta.ctx;
  assign fail.seq = dr_seq[meta.ctx[CtxW-1:0]];
  assign beat_go       = ((dr_state == DR_DATA) || (dr_state == DR_SKIP)) && seg_valid &&
                         (!ring_beat || rob_vld[rd_ptr]) &&
                         (!beat_out || pipe_ready) &&
                         (!beat_report || (err_room && !dr_due_any));
  assign seg_ready = beat_go && seg_last_beat;
  assign rob_free_beat = beat_go && ring_beat;
  assign pk_valid = beat_go && beat_out;

  assign pk_beat.rot = TXD_LANE_W'(cur_fill - beat_lo);
  assign pk_beat.fill = TXD_LANE_W'(cur_fill);
  assign pk_beat.n = beat_n;
  assign pk_beat.last = pkt_last;
  assign pk_beat.err = beat_err && !beat_flush;
  assign pk_beat.flush = beat_flush;
  assign pk_beat.first = cur_first;

  // The end of a failed send without data reports the send's error once txoff has taken
  // its meta, so the report, and qm's QOP_STOP after it, follow the send's end into txoff
  // (a stop forgets no send in txoff, so the end completes the send in either order).
  // Reports made due by a queue operation go before the beat walk's.
  assign qrep_push = dr_due_any && err_room && !cur_rep_due;
  assign err_push = (cur_rep_due && err_room) || qrep_push || (beat_go && beat_report);
  assign err_data.rx = 1'b0;
  assign err_data.qid = qrep_push ? dr_qid[dr_due_ctx] : cur_qid;
  assign err_data.cause = QERR_PAY_RD;
  assign err_data.idx = qrep_push ? dr_idx[dr_due_ctx] : cur_first_idx;

  assign rep_due_set = (dr_state == DR_META) && meta_ready && cur_rep && !cur_has_data;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cur_rep_due <= 1'b0;
    end else if (rep_due_set) begin
      cur_rep_due <= 1'b1;
    end else if (err_room) begin
      cur_rep_due <= 1'b0;
    end
  end

  always_comb begin
    dr_state_next = dr_state;
    case (dr_state)
      DR_JOB:  if (job_take) dr_state_next = job_skip ? DR_SKIP : DR_META;
      DR_META: if (meta_ready) dr_state_next = (cur_has_data && !cur_discard) ? DR_DATA : DR_JOB;
      DR_DATA: if (beat_go && pkt_last) dr_state_next = DR_JOB;
      DR_SKIP: if (beat_go && pkt_last) dr_state_next = DR_META;
      default: dr_state_next = DR_JOB;
    endcase
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      dr_state  <= DR_JOB;
      rd_ptr    <= '0;
      beat_k    <= '0;
      cur_bufs  <= '0;
      cur_err   <= 1'b0;
      cur_fill  <= '0;
      cur_first <= 1'b0;
      cur_drop  <= 1'b0;
    end else begin
      dr_state <= dr_state_next;
      // The walk starts at the job's take: a discarded job's reads are walked before its
      // meta, every other job's after it.
      if (job_take) begin
        cur_bufs  <= job.nbufs;
        cur_err   <= 1'b0;
        cur_fill  <= job_lane;
        cur_first <= 1'b1;
        cur_drop  <= 1'b0;
      end else if (beat_go && !ring_beat) begin
        // A dropped buffer: no ring position, no output (but a job's last beat).
        cur_err  <= 1'b1;
        cur_drop <= 1'b1;
        beat_k   <= '0;
        cur_bufs <= cur_bufs - 1'b1;
      end else if (beat_go) begin
        rd_ptr    <= rd_ptr + 1'b1;
        cur_err   <= beat_err;
        cur_first <= 1'b0;
        if (seg_last_beat) begin
          beat_k <= '0;
          if (seg.buf_end) begin
            cur_bufs <= cur_bufs - 1'b1;
          end
        end else begin
          beat_k <= beat_k + 1'b1;
        end
        cur_fill <= cur_fill + LaneW'(beat_n);
      end
    end
  end

  // ---------------------------------------------------------------------------- ring
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rob_vld <= '0;
    end else begin
      for (int i = 0; i < RobBeats; i++) begin
        if (rob_wr_en && (rob_wr_addr == RobAddrW'(i))) begin
          rob_vld[i] <= 1'b1;
        end else if (rob_free_beat && (rd_ptr == RobAddrW'(i))) begin
          rob_vld[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (rob_wr_en) begin
      rob_err[rob_wr_addr] <= rob_wr_err;
    end
  end

  ebt_ram_1r1w #(
    .Width(DataW),
    .Depth(RobBeats)
  ) u_rob (
    .clk    (core_clk),
    .wr_en  (rob_wr_en),
    .wr_addr(rob_wr_addr),
    .wr_data(rob_wr_data),
    .rd_en  (pk_valid),
    .rd_addr(rd_ptr),
    .rd_data(rob_rd_data)
  );

  ebt_txdma_pack #(
    .Cfg(Cfg)
  ) u_pack (
    .core_clk  (core_clk),
    .core_rst_n(core_rst_n),
    .in_valid  (pk_valid),
    .in_ready  (pipe_ready),
    .in_beat   (pk_beat),
    .in_data   (rob_rd_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .out_keep  (out_keep),
    .out_last  (out_last),
    .out_err   (out_err),
    .out_flush (out_flush)
  );

endmodule
