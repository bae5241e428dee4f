// ebt_dfetch_engine: per-queue state of the descriptor fetcher, one event per cycle.
// Function: every change of a queue's state is an event through one read-modify-write
//           pipeline on the state RAM (ebt_ram_1r1w, one word per TX and RX queue) and the
//           enable and work-list pending flops. s0 arbitrates (configuration, retire by
//           fixed priority; txdma request, rxdma request, work-list issue and doorbell by
//           round robin) and reads the RAM; s1 takes the word, forwarding the write of the
//           cycle before, and sizes issues and TX packets (these two events never directly
//           follow an event of their queue); s2 forwards the write of the previous event,
//           computes the next state, writes it back and emits the event's outputs; s3 keeps
//           the work list (pending bits). A queue needs a fetch when it is enabled, not in
//           error, has descriptors (prod != fetch) and half of its 16 slots are free (TX: or
//           any slot is free and no whole packet is cached). An issue reads min(8, ring
//           descriptors, free slots, to ring end, to 4 KB) descriptors; slots a stream has
//           still to read (query) are not free. A read error is reported only once the good
//           work before it is taken (TX whole packets, RX descriptors; request events).
//           A TX availability carries each packet's large-send flag (first descriptor's tso).
// Latency:  event accepted to its outputs: 2 cycles, to its work-list push: 3 cycles.
// Handshakes: sources valid/ready (ready = selected; configuration is always selected);
//           outputs are pushes into FIFOs whose room the caller reports (room means room for
//           the three events in flight).
module ebt_dfetch_engine
  import ebt_pkg::*;
  import ebt_dfetch_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg  = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           QW   = ebt_cfg_pkg::idx_w(Cfg.num_txq),
  localparam int unsigned           NumQ = 2 * Cfg.num_txq,
  localparam int unsigned           QaW  = QW + 1
) (
  input  logic                              core_clk,
  input  logic                              core_rst_n,
  // Configuration push (registered, never refused)
  input  logic                              qcfg_valid,
  /* verilator lint_off UNUSEDSIGNAL */  // completion-ring fields are not dfetch's
  input  ebt_qcfg_t                         qcfg,
  /* verilator lint_on UNUSEDSIGNAL */
  // Doorbells
  input  logic                              db_valid,
  output logic                              db_ready,
  input  ebt_fetch_req_t                    db,
  // Work list
  input  logic                              work_valid,
  output logic                              work_ready,
  input  logic             [   DF_QX_W-1:0] work_qx,
  output logic                              work_push,
  output logic             [   DF_QX_W-1:0] work_push_qx,
  // Descriptor requests
  input  logic                              txreq_valid,
  output logic                              txreq_ready,
  input  ebt_tx_desc_req_t                  txreq,
  input  logic                              rxreq_valid,
  output logic                              rxreq_ready,
  input  ebt_rx_desc_req_t                  rxreq,
  // Retired reads
  input  logic                              ret_valid,
  output logic                              ret_ready,
  input  df_ev_t                            ret_ev,
  // Slots still to be read out by the streams, for the queue at s1
  output logic             [   DF_QX_W-1:0] qry_qx,
  input  logic                              qry_hit,
  input  logic             [RING_IDX_W-1:0] qry_start,
  // Tag table
  input  logic                              alloc_ok,
  input  logic             [  DF_TAG_W-1:0] alloc_tag,
  output logic                              alloc_take,
  output logic                              rel_valid,
  output logic             [  DF_TAG_W-1:0] rel_tag,
  output logic                              act_valid,
  output df_act_t                           act,
  output logic                              stale_valid,
  output logic             [   DF_QX_W-1:0] stale_qx,
  // Room of the output FIFOs
  input  logic                              rd_room,
  input  logic                              txjob_room,
  input  logic                              rxjob_room,
  input  logic                              ret_room,
  input  logic                              qerr_room,
  // Outputs
  output logic                              rd_valid,
  output df_rd_t                            rd,
  output logic                              txjob_push,
  output df_job_t                           txjob,
  output logic                              rxjob_push,
  output df_job_t                           rxjob,
  output logic                              txavail_push,
  output logic             [    PORT_W-1:0] txavail_port,
  output df_txavail_t                       txavail,
  output logic                              rxavail_push,
  output df_avail_t                         rxavail,
  output logic                              qerr_push,
  output ebt_qerr_t                         qerr,
  output logic                              ack_arm,
  output logic             [   DF_QX_W-1:0] ack_qx
);

  if (Cfg.num_txq != Cfg.num_rxq) begin : g_bad_queues
    $error("ebt_dfetch_engine: TX and RX queue counts must be equal");
  end
  if ((Cfg.num_txq & (Cfg.num_txq - 1)) != 0) begin : g_bad_pow2
    $error("ebt_dfetch_engine: queue count must be a power of two");
  end
  if (Cfg.dcache_depth != DF_SLOTS) begin : g_bad_depth
    $error("ebt_dfetch_engine: dcache_depth must be 16");
  end

  localparam logic [DF_CNT_W-1:0] HalfSlots = DF_CNT_W'(DF_SLOTS / 2);

  function automatic logic [QaW-1:0] qaddr(logic [DF_QX_W-1:0] qx);
    return {qx[DF_QX_W-1], qx[QW-1:0]};
  endfunction

  logic   ev_valid_s1;
  df_ev_t ev_s1;
  logic   ev_valid_s2;
  /* verilator lint_off UNUSEDSIGNAL */  // the retire's tso slot mask is used at s1 only
  df_ev_t ev_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------------ s0: arbitration
  localparam int unsigned RrN = 4;
  localparam int unsigned RrTx = 0;
  localparam int unsigned RrRx = 1;
  localparam int unsigned RrIssue = 2;
  localparam int unsigned RrDb = 3;

  logic   [RrN-1:0] rr_req;
  logic   [RrN-1:0] rr_grant;
  /* verilator lint_off UNUSEDSIGNAL */  // the one-hot grant is used instead
  logic   [    1:0] rr_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             rr_valid;
  logic             hi_sel;
  logic             ev_valid_s0;
  df_ev_t           ev_s0;

  // An issue and a txdma request compute at s1, so they never directly follow an event of
  // the same queue (that event's result is only forwarded into s2).
  logic             tx_near;
  logic             work_near;

  assign tx_near         = ev_valid_s1 && (qaddr({1'b0, txreq.qid}) == qaddr(ev_s1.qx));
  assign work_near       = ev_valid_s1 && (qaddr(work_qx) == qaddr(ev_s1.qx));
  // A request may release a held error report, so it also needs room in the qerr FIFO.
  assign rr_req[RrTx]    = txreq_valid && txjob_room && qerr_room && !tx_near;
  assign rr_req[RrRx]    = rxreq_valid && rxjob_room && qerr_room;
  assign rr_req[RrIssue] = work_valid && alloc_ok && rd_room && !work_near;
  assign rr_req[RrDb]    = db_valid;

  assign hi_sel          = qcfg_valid || (ret_valid && ret_room);

  ebt_rr_arb #(
    .N(RrN)
  ) u_rr (
    .clk         (core_clk),
    .rst_n       (core_rst_n),
    .req         (rr_req),
    .grant_accept(!hi_sel),
    .grant       (rr_grant),
    .grant_idx   (rr_idx),
    .grant_valid (rr_valid)
  );

  assign ret_ready   = !qcfg_valid && ret_room;
  assign txreq_ready = !hi_sel && rr_grant[RrTx];
  assign rxreq_ready = !hi_sel && rr_grant[RrRx];
  assign work_ready  = !hi_sel && rr_grant[RrIssue];
  assign db_ready    = !hi_sel && rr_grant[RrDb];
  assign alloc_take  = work_ready;
  assign ev_valid_s0 = hi_sel || rr_valid;

  always_comb begin
    ev_s0 = '0;
    if (qcfg_valid) begin
      ev_s0.op        = DF_EV_QCFG;
      ev_s0.qx        = {qcfg.rx, qcfg.qid};
      ev_s0.qop       = qcfg.op;
      ev_s0.epoch     = qcfg.epoch;
      ev_s0.base      = qcfg.ring_base[ADDR_W-1:6];
      ev_s0.ring_log2 = qcfg.ring_log2;
      ev_s0.func      = qcfg.func;
      ev_s0.port      = qcfg.port;
    end else if (ret_valid && ret_room) begin
      ev_s0 = ret_ev;
    end else if (rr_grant[RrTx]) begin
      ev_s0.op    = DF_EV_TXREQ;
      ev_s0.qx    = {1'b0, txreq.qid};
      ev_s0.epoch = txreq.epoch;
    end else if (rr_grant[RrRx]) begin
      ev_s0.op  = DF_EV_RXREQ;
      ev_s0.qx  = {1'b1, rxreq.qid};
      ev_s0.cnt = rxreq.count;
    end else if (rr_grant[RrIssue]) begin
      ev_s0.op  = DF_EV_ISSUE;
      ev_s0.qx  = work_qx;
      ev_s0.tag = alloc_tag;
    end else begin
      ev_s0.op  = DF_EV_DB;
      ev_s0.qx  = {db.rx, db.qid};
      ev_s0.idx = db.prod_idx;
    end
  end

  // ------------------------------------------------------------------ state storage
  logic       [NumQ-1:0] q_enabled;
  logic       [NumQ-1:0] q_pending;
  df_qstate_t            ram_rdata;
  logic                  wr_en_s2;
  df_qstate_t            nxt_st;
  logic                  nxt_en;

  ebt_ram_1r1w #(
    .Width($bits(df_qstate_t)),
    .Depth(NumQ)
  ) u_state (
    .clk    (core_clk),
    .wr_en  (wr_en_s2),
    .wr_addr(qaddr(ev_s2.qx)),
    .wr_data(nxt_st),
    .rd_en  (ev_valid_s0),
    .rd_addr(qaddr(ev_s0.qx)),
    .rd_data(ram_rdata)
  );

  // Result of the event that left s2 in the previous cycle.
  logic                 fwd_valid;
  logic       [QaW-1:0] fwd_qa;
  df_qstate_t           fwd_st;
  logic                 fwd_en;

  // ------------------------------------------------------------------ s1
  df_qstate_t           st_s1;
  logic                 en_s1;
  logic                 hit_s1;
  logic                 rx_s1;

  assign hit_s1 = fwd_valid && (fwd_qa == qaddr(ev_s1.qx));
  assign st_s1  = hit_s1 ? fwd_st : ram_rdata;
  assign en_s1  = hit_s1 ? fwd_en : q_enabled[qaddr(ev_s1.qx)];
  assign rx_s1  = ev_s1.qx[DF_QX_W-1];
  assign qry_qx = ev_s1.qx;

  // ------------------------------------------------------------------ s1: issue size
  // Valid for issue events only: the event ahead of an issue is never of its queue, so the
  // word at s1 is the word the issue sees at s2.
  logic [RING_IDX_W-1:0] is_avail;
  logic [RING_IDX_W-1:0] is_used;
  logic [  RING_IDX_W:0] is_size;
  logic [RING_IDX_W-1:0] is_off;
  logic [  RING_IDX_W:0] is_to_end;
  logic [          11:0] is_low12;
  logic [          12:0] is_to_4k;
  logic [DF_BATCH_W-1:0] is_n;

  function automatic logic [DF_BATCH_W-1:0] clip8(logic [16:0] v);
    return (v >= 17'd8) ? DF_BATCH_W'(8) : DF_BATCH_W'(v);
  endfunction

  function automatic logic [DF_BATCH_W-1:0] min4(logic [DF_BATCH_W-1:0] a,
                                                 logic [DF_BATCH_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  always_comb begin
    is_avail  = st_s1.prod - st_s1.fetch;
    // Slots are in use from the first one a stream has still to read (else from cons).
    is_used   = st_s1.fetch - (qry_hit ? qry_start : st_s1.cons);
    is_size   = (RING_IDX_W + 1)'(1) << st_s1.ring_log2;
    is_off    = st_s1.fetch & RING_IDX_W'(is_size - 1'b1);
    is_to_end = is_size - {1'b0, is_off};
    if (rx_s1) begin
      is_low12 = {st_s1.base[5:0], 6'b0} + {is_off[8:0], 3'b0};
      is_to_4k = (13'd4096 - {1'b0, is_low12}) >> 3;
    end else begin
      is_low12 = {st_s1.base[5:0], 6'b0} + {is_off[7:0], 4'b0};
      is_to_4k = (13'd4096 - {1'b0, is_low12}) >> 4;
    end
    is_n = min4(
      min4(
        clip8({1'b0, is_avail}), clip8(17'(DF_SLOTS) - {1'b0, is_used})
      ),
      min4(
        clip8(is_to_end), clip8(17'(is_to_4k)))
    );
    if (!en_s1 || st_s1.err) begin
      is_n = '0;
    end
  end

  // ------------------------------------------------------------------ s1: TX packet size
  // Valid for txdma requests only (same spacing rule as an issue).
  logic [ DF_SLOTS-1:0] tx_rot;
  logic                 tx_found;
  logic [DF_SLOT_W-1:0] tx_pos;
  logic [ DF_SLOTS-1:0] tx_therm;
  logic [ DF_SLOTS-1:0] tx_clear;

  always_comb begin
    tx_rot = DF_SLOTS'({st_s1.eopmap, st_s1.eopmap} >> st_s1.cons[DF_SLOT_W-1:0]);
  end

  ebt_prio_enc #(
    .N(DF_SLOTS)
  ) u_eop_enc (
    .req  (tx_rot),
    .found(tx_found),
    .idx  (tx_pos)
  );

  always_comb begin
    for (int k = 0; k < DF_SLOTS; k++) begin
      tx_therm[k] = (k <= int'(tx_pos));
    end
    tx_clear = DF_SLOTS'(({tx_therm, tx_therm} << st_s1.cons[DF_SLOT_W-1:0]) >> DF_SLOTS);
  end

  // ------------------------------------------------------------------ s1: TX packet flags
  // Valid for retire events only. The large-send flag of a packet is its first descriptor's
  // tso. In read order (slot of the first index on), each packet the read completes gets
  // the tso of the descriptor after the previous eop, the first as if the read started a
  // packet; s2 replaces the first one by the queue's open_tso when the read continues a
  // packet begun by an earlier read. rt_tail is the tso of the packet left open.
  logic [    DF_SLOTS-1:0] rt_eop_rot;
  logic [    DF_SLOTS-1:0] rt_tso_rot;
  logic [DF_BATCH_MAX-1:0] rt_tsom;
  logic                    rt_tail;

  always_comb begin
    logic                  at_start;
    logic [DF_BATCH_W-1:0] pkt;
    rt_eop_rot = DF_SLOTS'({ev_s1.eop, ev_s1.eop} >> ev_s1.idx[DF_SLOT_W-1:0]);
    rt_tso_rot = DF_SLOTS'({ev_s1.tso, ev_s1.tso} >> ev_s1.idx[DF_SLOT_W-1:0]);
    at_start   = 1'b1;
    pkt        = '0;
    rt_tsom    = '0;
    rt_tail    = 1'b0;
    for (int k = 0; k < DF_BATCH_MAX; k++) begin
      if (DF_CNT_W'(k) < ev_s1.cnt) begin
        if (at_start) rt_tail = rt_tso_rot[k];
        if (rt_eop_rot[k]) begin
          rt_tsom[pkt[2:0]] = rt_tail;
          pkt               = pkt + 1'b1;
        end
        at_start = rt_eop_rot[k];
      end
    end
  end

  // ------------------------------------------------------------------ s1 -> s2 registers
  df_qstate_t                    st_s2r;
  logic                          en_s2r;
  logic       [  DF_BATCH_W-1:0] is_n_s2;
  logic       [  RING_IDX_W-1:0] is_off_s2;
  logic                          tx_found_s2;
  logic       [   DF_SLOT_W-1:0] tx_pos_s2;
  logic       [    DF_SLOTS-1:0] tx_clear_s2;
  logic       [DF_BATCH_MAX-1:0] rt_tsom_s2;
  logic                          rt_tail_s2;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ev_valid_s1 <= 1'b0;
      ev_valid_s2 <= 1'b0;
    end else begin
      ev_valid_s1 <= ev_valid_s0;
      ev_valid_s2 <= ev_valid_s1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (ev_valid_s0) begin
      ev_s1 <= ev_s0;
    end
    if (ev_valid_s1) begin
      ev_s2       <= ev_s1;
      st_s2r      <= st_s1;
      en_s2r      <= en_s1;
      is_n_s2     <= is_n;
      is_off_s2   <= is_off;
      tx_found_s2 <= tx_found;
      tx_pos_s2   <= tx_pos;
      tx_clear_s2 <= tx_clear;
      rt_tsom_s2  <= rt_tsom;
      rt_tail_s2  <= rt_tail;
    end
  end

  // ------------------------------------------------------------------ s2: current state
  df_qstate_t             c_st;
  logic                   c_en;
  logic                   hit_s2;
  logic                   rx_s2;
  logic       [QID_W-1:0] qid_s2;

  assign hit_s2 = fwd_valid && (fwd_qa == qaddr(ev_s2.qx));
  assign c_st   = hit_s2 ? fwd_st : st_s2r;
  assign c_en   = hit_s2 ? fwd_en : en_s2r;
  assign rx_s2  = ev_s2.qx[DF_QX_W-1];
  assign qid_s2 = ev_s2.qx[QID_W-1:0];

  // ------------------------------------------------------------------ s2: next state
  logic                  ok_work;  // event belongs to the queue's current enable
  logic [RING_IDX_W-1:0] rt_valid;
  logic [  DF_SLOTS-1:0] rt_eopmap;
  logic                  rt_used;  // every good descriptor of the retire already consumed
  logic [  DF_SLOTS-1:0] tx_eopmap;
  logic [RING_IDX_W-1:0] rx_cons;
  logic                  rt_starts;  // the read's first descriptor starts a packet
  logic [ DF_SLOT_W-1:0] rt_prev;  // slot of the descriptor before the read

  assign ok_work   = c_en && !c_st.err && (c_st.epoch == ev_s2.epoch);
  assign rt_valid  = c_st.valid + RING_IDX_W'(ev_s2.cnt);
  assign rt_eopmap = c_st.eopmap | ev_s2.eop;
  // Good work before a failing index: TX whole packets not yet asked for by txdma (a partial
  // packet before the error can never be sent); RX descriptors not yet read by rxdma.
  assign rt_used   = rx_s2 ? (rt_valid == c_st.cons) : (rt_eopmap == '0);
  assign tx_eopmap = c_st.eopmap & ~tx_clear_s2;
  assign rx_cons   = c_st.cons + RING_IDX_W'(ev_s2.cnt);
  // cons is always a packet start; a descriptor after cons starts one after a cached eop.
  assign rt_prev   = c_st.valid[DF_SLOT_W-1:0] - 1'b1;
  assign rt_starts = (c_st.valid == c_st.cons) || c_st.eopmap[rt_prev];

  always_comb begin
    nxt_st       = c_st;
    nxt_en       = c_en;
    stale_valid  = 1'b0;
    ack_arm      = 1'b0;
    rel_valid    = 1'b0;
    act_valid    = 1'b0;
    rd_valid     = 1'b0;
    txjob_push   = 1'b0;
    rxjob_push   = 1'b0;
    txavail_push = 1'b0;
    rxavail_push = 1'b0;
    qerr_push    = 1'b0;
    qerr         = '0;
    qerr.rx      = rx_s2;
    qerr.qid     = qid_s2;
    txjob        = '0;
    txjob.qx     = ev_s2.qx;
    txjob.start  = c_st.cons;
    txjob.epoch  = c_st.epoch;
    rxjob        = txjob;
    if (ev_valid_s2) begin
      unique case (ev_s2.op)
        DF_EV_QCFG: begin
          if (ev_s2.qop == QOP_ENABLE) begin
            nxt_st           = '0;
            nxt_st.epoch     = ev_s2.epoch;
            nxt_st.ring_log2 = ev_s2.ring_log2;
            nxt_st.base      = ev_s2.base;
            nxt_st.func      = ev_s2.func;
            nxt_st.port      = ev_s2.port;
            nxt_en           = 1'b1;
          end else begin
            // Disable, stop or scrub: a held error report is dropped with the queue's work.
            nxt_st.epoch = ev_s2.epoch;
            nxt_st.held  = 1'b0;
            nxt_en       = 1'b0;
            stale_valid  = 1'b1;
            ack_arm      = (ev_s2.qop == QOP_DISABLE);
          end
        end
        DF_EV_DB: begin
          if (c_en) begin
            nxt_st.prod = ev_s2.idx;
          end
        end
        DF_EV_ISSUE: begin
          if (is_n_s2 != '0) begin
            nxt_st.fetch = c_st.fetch + RING_IDX_W'(is_n_s2);
            act_valid    = 1'b1;
            rd_valid     = 1'b1;
          end else begin
            rel_valid = 1'b1;
          end
        end
        DF_EV_RETIRE: begin
          if (ok_work) begin
            nxt_st.valid  = rt_valid;
            nxt_st.eopmap = rt_eopmap;
            if (rt_starts || (ev_s2.eop != '0)) begin
              nxt_st.open_tso = rt_tail_s2;
            end
            txavail_push = !rx_s2 && (ev_s2.pkts != '0);
            // RX: a failing read always announces itself (last, possibly with no
            // descriptor) so that rxdma knows no more descriptors will come.
            rxavail_push = rx_s2 && ((ev_s2.cnt != '0) || ev_s2.bad);
            if (ev_s2.bad) begin
              // No fetch from here on. The report waits until the consumer has used the good
              // descriptors before the failing index (valid), so that qm's stop cannot
              // discard them; it is sent at once when there are none.
              nxt_st.err    = 1'b1;
              nxt_st.held   = !rt_used;
              nxt_st.hcause = ev_s2.cause;
              qerr_push     = rt_used;
              qerr.cause    = ev_s2.cause;
              qerr.idx      = rt_valid;
            end else if (!rx_s2 && (rt_valid - c_st.cons == RING_IDX_W'(DF_SLOTS)) &&
                         (nxt_st.eopmap == '0)) begin
              // Sixteen descriptors cached without an end of packet: packet too long.
              nxt_st.err = 1'b1;
              qerr_push  = 1'b1;
              qerr.cause = QERR_BAD_DESC;
              qerr.idx   = c_st.cons;
            end
          end
        end
        DF_EV_TXREQ: begin
          txjob_push = 1'b1;
          if (!c_en || c_st.epoch != ev_s2.epoch || !tx_found_s2) begin
            txjob.stale = 1'b1;
            txjob.cnt   = DF_CNT_W'(1);
          end else begin
            txjob.cnt     = DF_CNT_W'(tx_pos_s2) + 1'b1;
            nxt_st.cons   = c_st.cons + RING_IDX_W'(tx_pos_s2) + 1'b1;
            nxt_st.eopmap = tx_eopmap;
            // The last whole packet before a failing index is taken: release the report.
            if (c_st.held && (tx_eopmap == '0)) begin
              nxt_st.held = 1'b0;
              qerr_push   = 1'b1;
              qerr.cause  = c_st.hcause;
              qerr.idx    = c_st.valid;
            end
          end
        end
        DF_EV_RXREQ: begin
          rxjob_push  = 1'b1;
          rxjob.cnt   = ev_s2.cnt;
          nxt_st.cons = rx_cons;
          // The last descriptor before a failing index is taken: release the report.
          if (c_st.held && (rx_cons == c_st.valid)) begin
            nxt_st.held = 1'b0;
            qerr_push   = 1'b1;
            qerr.cause  = c_st.hcause;
            qerr.idx    = c_st.valid;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign wr_en_s2     = ev_valid_s2;
  assign rel_tag      = ev_s2.tag;
  assign stale_qx     = ev_s2.qx;
  assign ack_qx       = ev_s2.qx;

  assign act.tag      = ev_s2.tag;
  assign act.qx       = ev_s2.qx;
  assign act.start    = c_st.fetch;
  assign act.n        = is_n_s2;
  assign act.epoch    = c_st.epoch;

  assign rd.tag       = ev_s2.tag;
  assign rd.rx        = rx_s2;
  assign rd.base      = c_st.base;
  assign rd.off       = is_off_s2;
  assign rd.n         = is_n_s2;
  assign rd.func      = c_st.func;

  assign txavail_port = c_st.port;
  assign txavail.qid  = qid_s2;
  assign txavail.cnt  = ev_s2.pkts;
  assign txavail.tso  = {rt_tsom_s2[DF_BATCH_MAX-1:1], rt_starts ? rt_tsom_s2[0] : c_st.open_tso};
  assign rxavail.qid  = qid_s2;
  assign rxavail.cnt  = ev_s2.cnt;
  assign rxavail.last = ev_s2.bad;

  // ------------------------------------------------------------------ write back
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      q_enabled <= '0;
      fwd_valid <= 1'b0;
    end else begin
      fwd_valid <= ev_valid_s2;
      if (ev_valid_s2) begin
        q_enabled[qaddr(ev_s2.qx)] <= nxt_en;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (ev_valid_s2) begin
      fwd_qa <= qaddr(ev_s2.qx);
      fwd_st <= nxt_st;
      fwd_en <= nxt_en;
    end
  end

  // ------------------------------------------------------------------ s3: work list
  // Refetch when half the cache is free; a TX cache that holds no whole packet (the head
  // packet is longer than the cached part) fetches into any free slot, else it would wait
  // for slots that only its own packet's consumption can free. A queue that needs a fetch is
  // listed once (pending bit); the pending bits are read and written here only, in event
  // order, so they need no forwarding.
  logic                  ev_valid_s3;
  logic [       QaW-1:0] qa_s3;
  logic [   DF_QX_W-1:0] qx_s3;
  logic                  issue_s3;
  logic                  en_s3;
  logic [RING_IDX_W-1:0] prod_s3;
  logic [RING_IDX_W-1:0] fetch_s3;
  logic [RING_IDX_W-1:0] cons_s3;
  logic [  DF_SLOTS-1:0] eopmap_s3;
  logic                  err_s3;
  logic [RING_IDX_W-1:0] used_s3;
  logic                  needs_s3;
  logic                  pend_s3;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ev_valid_s3 <= 1'b0;
    end else begin
      ev_valid_s3 <= ev_valid_s2;
    end
  end

  always_ff @(posedge core_clk) begin
    if (ev_valid_s2) begin
      qa_s3     <= qaddr(ev_s2.qx);
      qx_s3     <= ev_s2.qx;
      issue_s3  <= (ev_s2.op == DF_EV_ISSUE);
      en_s3     <= nxt_en;
      prod_s3   <= nxt_st.prod;
      fetch_s3  <= nxt_st.fetch;
      cons_s3   <= nxt_st.cons;
      eopmap_s3 <= nxt_st.eopmap;
      err_s3    <= nxt_st.err;
    end
  end

  assign used_s3 = fetch_s3 - cons_s3;
  assign needs_s3 = en_s3 && !err_s3 && (prod_s3 != fetch_s3) &&
                    ((used_s3 <= RING_IDX_W'(HalfSlots)) ||
                     (!qx_s3[DF_QX_W-1] && (eopmap_s3 == '0) &&
                      (used_s3 < RING_IDX_W'(DF_SLOTS))));
  // The issue event took the queue off the list.
  assign pend_s3 = q_pending[qa_s3] && !issue_s3;

  assign work_push = ev_valid_s3 && needs_s3 && !pend_s3;
  assign work_push_qx = qx_s3;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      q_pending <= '0;
    end else if (ev_valid_s3) begin
      q_pending[qa_s3] <= pend_s3 || work_push;
    end
  end

endmodule
