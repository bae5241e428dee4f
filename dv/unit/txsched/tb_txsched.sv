// tb_txsched: unit test of the transmit scheduler of one port, written from the interface
// and register specifications.
// Function: a dfetch model announces cached packets (some large sends), a txdma model
//           charges each job as the large-send rules say (probes, segments, refusals, stale
//           jobs, context-free pulses on disables), a txoff model serves charged jobs in seq
//           order at line rate and returns one credit per job. Checks: registers; jobs carry
//           the queue's function, epoch and consecutive seq; no queue gets more packets than
//           announced; job and context credits are never exceeded; continuations only inside
//           a send, before the queue's next packet; large sends only as probes, probes only
//           for large sends; small packets beside a queue's sends as closely spaced as on a
//           queue without sends; DWRR byte shares with and without segments; a rate-limited
//           function's rate; plain packets while every context is held; round robin at one
//           grant per cycle; drain, scrub, function disable and function-level reset
//           during a send; error stops during a send (its continuations to its end, no
//           packet or probe of the stopped queue, one credit per context, the disable that
//           follows); announcements in their queue's grant cycles (no grant by the
//           searches behind a grant) and right after its enable (counted for its function).
// Latency:  n/a (testbench). Handshakes: drives and checks the DUT's channels.
module tb_txsched;
  import ebt_pkg::*;

  parameter int unsigned CfgSel = 0;
  localparam ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(CfgSel));
  localparam int unsigned Port = Cfg.num_ports - 1;
  localparam int unsigned NumFunc = Cfg.num_func;
  localparam int unsigned NumQ = Cfg.num_txq;
  localparam int unsigned Jobs = Cfg.tx_jobs_port;
  localparam int unsigned LineB = (Cfg.data_w == 512) ? 25 : 6;  // bytes per core cycle
  localparam int unsigned NF = 4;  // functions in the tests
  localparam int unsigned QPF = (NumQ >= 64) ? 8 : 2;  // queues per function
  localparam logic [11:0] Win = 12'h880 + 12'(Port * 32);

  logic core_clk = 1'b0;
  logic core_rst_n = 1'b0;
  always #1 core_clk = !core_clk;

  logic           qm_all_qcfg_valid;
  ebt_qcfg_t      qm_all_qcfg;
  ebt_func_cfg_t  fm_all_func_cfg            [NumFunc];
  logic           dfetch_txsched_avail_valid;
  logic           dfetch_txsched_avail_ready;
  ebt_tx_avail_t  dfetch_txsched_avail;
  logic           txdma_txsched_charge_valid;
  ebt_tx_charge_t txdma_txsched_charge;
  logic           txdma_txsched_ctx_free;
  logic           txoff_txsched_credit;
  logic           regs_txsched_req_valid;
  logic           regs_txsched_req_ready;
  ebt_reg_req_t   regs_txsched_req;
  logic           txsched_regs_rsp_valid;
  ebt_reg_rsp_t   txsched_regs_rsp;
  logic           txsched_txdma_job_valid;
  logic           txsched_txdma_job_ready;
  ebt_tx_job_t    txsched_txdma_job;
  logic           txsched_qm_qack_valid;
  ebt_qack_t      txsched_qm_qack;

  ebt_txsched #(
    .Cfg (Cfg),
    .Port(Port)
  ) u_dut (
    .core_clk                  (core_clk),
    .core_rst_n                (core_rst_n),
    .qm_all_qcfg_valid         (qm_all_qcfg_valid),
    .qm_all_qcfg               (qm_all_qcfg),
    .fm_all_func_cfg           (fm_all_func_cfg),
    .dfetch_txsched_avail_valid(dfetch_txsched_avail_valid),
    .dfetch_txsched_avail_ready(dfetch_txsched_avail_ready),
    .dfetch_txsched_avail      (dfetch_txsched_avail),
    .txdma_txsched_charge_valid(txdma_txsched_charge_valid),
    .txdma_txsched_charge      (txdma_txsched_charge),
    .txdma_txsched_ctx_free    (txdma_txsched_ctx_free),
    .txoff_txsched_credit      (txoff_txsched_credit),
    .regs_txsched_req_valid    (regs_txsched_req_valid),
    .regs_txsched_req_ready    (regs_txsched_req_ready),
    .regs_txsched_req          (regs_txsched_req),
    .txsched_regs_rsp_valid    (txsched_regs_rsp_valid),
    .txsched_regs_rsp          (txsched_regs_rsp),
    .txsched_txdma_job_valid   (txsched_txdma_job_valid),
    .txsched_txdma_job_ready   (txsched_txdma_job_ready),
    .txsched_txdma_job         (txsched_txdma_job),
    .txsched_qm_qack_valid     (txsched_qm_qack_valid),
    .txsched_qm_qack           (txsched_qm_qack)
  );

  // ---------------------------------------------------------------- model state
  int unsigned seed;
  longint unsigned cycle;
  bit q_en[NumQ];
  bit q_here[NumQ];  // enabled on this port
  int unsigned q_epoch[NumQ];  // epoch of the queue's last configuration push
  int unsigned q_job_epoch[NumQ];  // epoch of its last enable: its jobs carry it
  int unsigned q_func[NumQ];
  int q_cached[NumQ];  // announced minus granted
  int unsigned q_grants[NumQ];
  bit q_keep[NumQ];  // keep the queue backlogged
  int unsigned f_min[NumFunc];
  int unsigned f_max[NumFunc];
  longint unsigned f_bytes[NumFunc];
  int last_q[NumFunc];
  bit rr_check;
  int unsigned rr_errors;
  int unsigned n_jobs;
  int unsigned n_credits;
  int unsigned line_mode;  // 0: line rate, 1: credit back at once
  int unsigned charge_lat;
  int drain_q;  // queue being drained, -1 none
  bit drain_after;

  always @(posedge core_clk) cycle <= cycle + 1;

  function automatic int unsigned range_func(int unsigned q);
    for (int f = 0; f < NumFunc; f++) begin
      if (fm_all_func_cfg[f].enable && q >= fm_all_func_cfg[f].txq_base &&
          q < 32'(fm_all_func_cfg[f].txq_base) + 32'(fm_all_func_cfg[f].txq_count))
        return f;
    end
    return 999;
  endfunction

  // ---------------------------------------------------------------- qm model
  ebt_qcfg_t qcfg_q[$];
  int unsigned qcfg_gap;

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      qm_all_qcfg_valid <= 1'b0;
      qcfg_gap          <= 0;
    end else begin
      qm_all_qcfg_valid <= 1'b0;
      if (qcfg_gap != 0) begin
        qcfg_gap <= qcfg_gap - 1;
      end else if (qcfg_q.size() != 0) begin
        qm_all_qcfg_valid <= 1'b1;
        qm_all_qcfg       <= qcfg_q.pop_front();
        qcfg_gap          <= 7;
      end
    end
  end

  task automatic qcfg(int unsigned q, ebt_qop_e op, int unsigned port);
    ebt_qcfg_t c;
    c           = '0;
    c.op        = op;
    c.qid       = QID_W'(q);
    c.func      = FUNC_W'(q_func[q]);
    c.epoch     = EPOCH_W'(q_epoch[q]);
    c.port      = PORT_W'(port);
    c.ring_log2 = 4'd8;
    qcfg_q.push_back(c);
  endtask

  task automatic wait_qcfg();
    while (qcfg_q.size() != 0) @(posedge core_clk);
    repeat (12) @(posedge core_clk);
  endtask

  // ---------------------------------------------------------------- packets
  // A packet as the models see it: its first descriptor's tso flag (a large send), whether
  // txdma refuses the send (tso_bad), and its segment count.
  typedef struct {
    bit          tso;
    bit          bad;
    int unsigned segs;
  } pkt_t;

  typedef struct {
    int unsigned q;
    pkt_t        pkt;
  } av_t;

  pkt_t q_pkts[NumQ][$];  // announced and not yet granted, in ring order
  int unsigned q_tso_pct[NumQ];  // share of the queue's packets that are large sends
  int unsigned seg_min;  // segments of a large send
  int unsigned seg_max;
  int unsigned bad_pct;  // share of large sends txdma refuses

  function automatic pkt_t new_pkt(int unsigned q);
    pkt_t p;
    p.tso  = ($urandom % 100) < q_tso_pct[q];
    p.bad  = p.tso && (($urandom % 100) < bad_pct);
    p.segs = seg_min + $urandom % (seg_max - seg_min + 1);
    return p;
  endfunction

  // ---------------------------------------------------------------- dfetch model
  av_t             av_q        [   $];
  av_t             av_head;
  // A timed announcement (race scenarios): presented from cycle av_due, before av_q.
  bit              av_timed_on;
  av_t             av_timed;
  longint unsigned av_due;
  int unsigned     av_late;
  longint unsigned ne_since    [NumQ];  // cycle since which the model counts a packet of it
  longint unsigned last_av     [NumQ];  // cycle of the queue's last counted announcement

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      dfetch_txsched_avail_valid <= 1'b0;
    end else begin
      if (dfetch_txsched_avail_valid && dfetch_txsched_avail_ready) begin
        av_t a;
        a = av_head;
        if (q_here[a.q]) begin
          if (q_cached[a.q] == 0) ne_since[a.q] = cycle;
          last_av[a.q] = cycle;
          q_cached[a.q]++;
          // dfetch's cache holds 16 descriptors: never more packets announced and not granted.
          if (q_cached[a.q] > 16) $fatal(1, "testbench: queue %0d announced a 17th packet", a.q);
          q_pkts[a.q].push_back(a.pkt);
        end
        dfetch_txsched_avail_valid <= 1'b0;
      end
      if ((!dfetch_txsched_avail_valid || dfetch_txsched_avail_ready) && av_timed_on &&
          av_due != 0 && cycle >= av_due) begin
        av_head     = av_timed;
        av_timed_on = 0;
        dfetch_txsched_avail_valid <= 1'b1;
        dfetch_txsched_avail.qid   <= QID_W'(av_head.q);
        dfetch_txsched_avail.tso   <= av_head.pkt.tso;
      end else if ((!dfetch_txsched_avail_valid || dfetch_txsched_avail_ready) &&
                   av_q.size() != 0) begin
        av_head = av_q.pop_front();
        dfetch_txsched_avail_valid <= 1'b1;
        dfetch_txsched_avail.qid   <= QID_W'(av_head.q);
        dfetch_txsched_avail.tso   <= av_head.pkt.tso;
      end
    end
  end

  // ---------------------------------------------------------------- txdma model
  // Written from the transmit-path and large-send rules: one charge per job in job order,
  // a probe of a packet that is not a large send (or is refused, or stale) charged with hold
  // and ctx_rel, a large send's segments charged with hold and seg_more until the last (hold
  // and ctx_rel), a stale job charged zero bytes; a disable or scrub of a queue with a send
  // in progress frees its context with a ctx_free pulse, and a continuation that finds no
  // context is stale. An error stop frees nothing and keeps the queue's epoch: jobs granted
  // before it, and the send in progress to its last segment, are charged as without it.
  typedef struct {
    longint unsigned due;
    int unsigned     q;
    int unsigned     f;
    int unsigned     epoch;
    bit              probe;
    bit              cont;
    pkt_t            pkt;
  } job_t;

  job_t job_q[$];
  int unsigned line_q[$];  // bytes of charged jobs in txoff, seq order
  int unsigned line_qid[$];
  longint unsigned line_free;  // cycle the line finishes the job at its head
  longint unsigned free_q[$];  // due cycles of ctx_free pulses
  int unsigned seq_exp;
  bit seq_seen;
  int unsigned job_ready_pct;
  int unsigned tx_ep[NumQ];  // txdma's view of each queue's epoch
  bit seg_on[NumQ];  // a send of the queue holds a context
  int unsigned seg_left[NumQ];  // its segments still to be granted
  int unsigned ctx_busy;  // contexts holding a send
  int unsigned ctx_busy_max;
  int ctx_out;  // probes accepted minus credits returned
  int unsigned n_probe;
  int unsigned n_cont;
  int unsigned n_plain;
  int unsigned n_stale;
  int unsigned n_sends;  // large sends segmented to their last segment
  int unsigned n_free;  // ctx_free pulses
  int unsigned n_flr;  // function-level resets with a send in progress
  int unsigned plain_grants[NumFunc];  // plain jobs accepted, per function

  function automatic int unsigned pick_bytes(int unsigned f);
    return f_min[f] + $urandom % (f_max[f] - f_min[f] + 1);
  endfunction

  // Error stops. A push is stored within QCFG_GAP cycles, and grants made before that leave
  // the job FIFO in grant order. The first cycle without a job offered, StopLat or more
  // cycles after the stop's push, therefore follows every job granted before the stop
  // (stop_push keeps the job port ready meanwhile); from then on (q_stop_armed) the queue
  // gets no packet or probe grant, only the continuations of its send in progress, to the
  // send's end.
  localparam int unsigned StopLat = 16;
  bit q_stop[NumQ];  // stopped, no disable, scrub or enable since
  bit q_stop_armed[NumQ];  // every job granted before the stop has left
  int stop_arm_q;  // stopped queue not yet armed, -1 none
  longint unsigned q_stop_at[NumQ];  // cycle of the stop's push
  bit q_stop_send[NumQ];  // a send was in progress at the stop
  int unsigned n_stops;
  int unsigned n_stop_sends;  // stops with a send in progress (segments or a held job)
  int unsigned n_stop_cont;  // continuations granted after a stop
  int unsigned n_stop_more;  // probes granted before a stop, charged with seg_more after it
  int unsigned n_stop_end;  // sends of stopped queues ended by their last segment
  int unsigned n_stop_scrubs;  // scrubs of a stopped queue before its acknowledgement

  // A probe or continuation of the queue waits for its charge (the queue is held).
  function automatic bit job_held(int unsigned q);
    foreach (job_q[i]) if (job_q[i].q == q && (job_q[i].probe || job_q[i].cont)) return 1'b1;
    return 1'b0;
  endfunction

  // txdma sees each configuration push of this port's queues as it is sent.
  always @(posedge core_clk) begin
    if (core_rst_n && qm_all_qcfg_valid && !qm_all_qcfg.rx && 32'(qm_all_qcfg.port) == Port) begin
      int unsigned q;
      q = qm_all_qcfg.qid;
      if (qm_all_qcfg.op == QOP_STOP) begin
        q_stop[q]       = 1;
        q_stop_armed[q] = 0;
        q_stop_at[q]    = cycle;
        q_stop_send[q]  = seg_on[q] || job_held(q);
        n_stops++;
        if (q_stop_send[q]) n_stop_sends++;
        $display("[%0d] stop of queue %0d: send in progress %0d, %0d segments to grant", cycle, q,
                 q_stop_send[q], seg_on[q] ? seg_left[q] : 0);
      end else begin
        q_stop[q]       = 0;
        q_stop_armed[q] = 0;
        tx_ep[q]        = qm_all_qcfg.epoch;
        if (qm_all_qcfg.op != QOP_ENABLE && seg_on[q]) begin
          seg_on[q] = 0;
          ctx_busy--;
          free_q.push_back(cycle + 1 + $urandom % 8);
        end
      end
    end
  end

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      txsched_txdma_job_ready    <= 1'b0;
      txdma_txsched_charge_valid <= 1'b0;
      txdma_txsched_ctx_free     <= 1'b0;
      txoff_txsched_credit       <= 1'b0;
    end else begin
      txsched_txdma_job_ready <= ($urandom % 100) < job_ready_pct;
      if (stop_arm_q >= 0 && q_stop[stop_arm_q] && cycle >= q_stop_at[stop_arm_q] + StopLat &&
          !txsched_txdma_job_valid) begin
        q_stop_armed[stop_arm_q] = 1;
        stop_arm_q               = -1;
      end
      if (txsched_txdma_job_valid && txsched_txdma_job_ready) begin
        int unsigned q;
        int unsigned f;
        job_t        j;
        bit          fresh;
        q = txsched_txdma_job.qid;
        f = txsched_txdma_job.func;
        if (!q_here[q]) $fatal(1, "job for queue %0d not enabled on this port", q);
        // (A job granted just before its function was disabled may still arrive.)
        if (f != q_func[q] || (fm_all_func_cfg[f].enable && f != range_func(q)))
          $fatal(1, "job func %0d for queue %0d", f, q);
        if (32'(txsched_txdma_job.epoch) != q_job_epoch[q]) $fatal(1, "job epoch");
        if (seq_seen && 32'(txsched_txdma_job.seq) != seq_exp)
          $fatal(1, "job seq %0d, expected %0d", txsched_txdma_job.seq, seq_exp);
        if (drain_after && int'(q) == drain_q) $fatal(1, "job for drained queue %0d", q);
        if (int'(q) == forbid_q) $fatal(1, "job for stopped queue %0d", q);
        if (q_stop_armed[q] && !txsched_txdma_job.cont)
          $fatal(
            1,
            "%s of queue %0d granted after its stop (pushed %0d cycles before)",
            txsched_txdma_job.probe ? "probe" : "packet",
            q,
            cycle - q_stop_at[q]
          );
        if (q_stop_armed[q]) n_stop_cont++;
        if (int'(f) == forbid_f) $fatal(1, "job for disabled function %0d", f);
        if (txsched_txdma_job.probe && txsched_txdma_job.cont) $fatal(1, "probe and cont");
        if (f == 3) f_grants3++;
        seq_seen = 1;
        seq_exp  = (txsched_txdma_job.seq + 1) % 256;
        j.due    = cycle + charge_lat + $urandom % 8;
        j.q      = q;
        j.f      = f;
        j.epoch  = txsched_txdma_job.epoch;
        j.probe  = txsched_txdma_job.probe;
        j.cont   = txsched_txdma_job.cont;
        j.pkt    = '{tso: 0, bad: 0, segs: 1};
        // Jobs granted before a disable of their queue may still arrive: not checked for
        // the queue's send state, which the disable ended.
        fresh    = (32'(txsched_txdma_job.epoch) == tx_ep[q]);
        if (j.cont) begin
          // Every continuation is for a queue with a send in progress; the previous job of
          // the queue has been charged (hold), so the model's state is current.
          if (fresh && !(seg_on[q] && seg_left[q] != 0))
            $fatal(1, "continuation for queue %0d without a send in progress", q);
          n_cont++;
        end else begin
          // A packet of the queue only once its send is over.
          if (fresh && seg_on[q]) $fatal(1, "packet of queue %0d granted inside its send", q);
          if (q_pkts[q].size() == 0) $fatal(1, "queue %0d granted more packets than cached", q);
          j.pkt = q_pkts[q].pop_front();
          q_cached[q]--;
          q_grants[q]++;
          if (q_cached[q] < 0) $fatal(1, "queue %0d granted more packets than cached", q);
          // A large send is only granted as a probe, and a probe is only for a large send
          // (the large-send kind is the packet's own, not its queue's).
          if (!j.probe && j.pkt.tso) $fatal(1, "large send of queue %0d granted without probe", q);
          if (fresh && j.probe && !j.pkt.tso)
            $fatal(1, "packet of queue %0d that is not a large send granted as a probe", q);
          if (j.probe) begin
            ctx_out++;
            n_probe++;
            if (ctx_out > int'(Cfg.tso_ctx))
              $fatal(1, "probe of queue %0d without a context credit (%0d out)", q, ctx_out);
          end else begin
            n_plain++;
            plain_grants[f]++;
          end
          if (q_keep[q]) av_q.push_back('{q: q, pkt: new_pkt(q)});
        end
        n_jobs++;
        if (n_jobs - n_credits > Jobs) $fatal(1, "credits exceeded");
        // Round robin: all queues of the function are backlogged, so the next is q + 1.
        if (rr_check && last_q[f] >= 0) begin
          int unsigned nq;
          nq = last_q[f] + 1;
          if (nq >= 32'(fm_all_func_cfg[f].txq_base) + 32'(fm_all_func_cfg[f].txq_count))
            nq = fm_all_func_cfg[f].txq_base;
          if (q != nq) rr_errors++;
        end
        last_q[f] = q;
        job_q.push_back(j);
        // Credits back at once (grant rate): the job reaches txoff without waiting for its
        // charge.
        if (line_mode == 1) begin
          line_q.push_back(0);
          line_qid.push_back(q);
        end
      end
      // Charges, in job order, once due.
      txdma_txsched_charge_valid <= 1'b0;
      if (job_q.size() != 0 && job_q[0].due <= cycle) begin
        job_t           j;
        ebt_tx_charge_t c;
        bit             stale;
        j      = job_q.pop_front();
        stale  = (j.epoch != tx_ep[j.q]) || (j.cont && !seg_on[j.q]);
        c      = '0;
        c.qid  = QID_W'(j.q);
        c.func = FUNC_W'(j.f);
        c.hold = j.probe || j.cont;
        if (stale) begin
          c.ctx_rel = j.probe;
          n_stale++;
        end else if (j.cont) begin
          c.bytes = PKT_LEN_W'(pick_bytes(j.f));
          seg_left[j.q]--;
          if (seg_left[j.q] == 0) begin
            c.ctx_rel   = 1'b1;
            seg_on[j.q] = 0;
            ctx_busy--;
            n_sends++;
            if (q_stop[j.q]) begin
              n_stop_end++;
              q_stop_end_at[j.q] = cycle;
            end
          end else begin
            c.seg_more = 1'b1;
          end
        end else if (j.probe && j.pkt.tso && !j.pkt.bad && j.pkt.segs > 1) begin
          // First segment of a large send: a context holds the send.
          c.bytes       = PKT_LEN_W'(pick_bytes(j.f));
          c.seg_more    = 1'b1;
          seg_on[j.q]   = 1;
          seg_left[j.q] = j.pkt.segs - 1;
          if (q_stop[j.q]) n_stop_more++;
          ctx_busy++;
          if (ctx_busy > Cfg.tso_ctx) $fatal(1, "more sends than contexts");
          if (ctx_busy > ctx_busy_max) ctx_busy_max = ctx_busy;
        end else begin
          // A packet, a one-segment send, a refused send: the probe's credit returns.
          c.bytes   = j.pkt.bad ? '0 : PKT_LEN_W'(pick_bytes(j.f));
          c.ctx_rel = j.probe;
          if (j.probe && j.pkt.tso && !j.pkt.bad) n_sends++;
        end
        if (c.ctx_rel) ctx_out--;
        if (ctx_out < 0) $fatal(1, "context credit of queue %0d returned twice", j.q);
        txdma_txsched_charge_valid <= 1'b1;
        txdma_txsched_charge       <= c;
        f_bytes[j.f] += c.bytes;
        if (line_mode == 0) begin
          line_q.push_back(c.bytes);
          line_qid.push_back(j.q);
        end
      end
      // Context-free pulses, one per cycle at most.
      txdma_txsched_ctx_free <= 1'b0;
      if (free_q.size() != 0 && free_q[0] <= cycle) begin
        void'(free_q.pop_front());
        txdma_txsched_ctx_free <= 1'b1;
        ctx_out--;
        n_free++;
        if (ctx_out < 0) $fatal(1, "context credit freed twice");
      end
      // txoff: jobs leave in seq order at line rate (or at once), one credit each.
      txoff_txsched_credit <= 1'b0;
      if (line_q.size() != 0) begin
        if (line_free == 0) begin
          line_free = (line_mode == 1) ? cycle : cycle + (line_q[0] + 20) / LineB;
        end
        if (cycle >= line_free) begin
          q_last_credit[line_qid[0]] = cycle;
          void'(line_q.pop_front());
          void'(line_qid.pop_front());
          txoff_txsched_credit <= 1'b1;
          n_credits++;
          line_free = 0;
        end
      end
    end
  end

  // Spacing of back-to-back small packets of one queue (gap_q): the cycles between two
  // accepted jobs that are both plain packets.
  int              gap_q;  // queue watched, -1 none
  longint unsigned gap_sum;
  int unsigned     gap_n;
  bit              gap_prev_plain;
  longint unsigned gap_prev_cycle;

  always @(posedge core_clk) begin
    if (core_rst_n && gap_q >= 0 && txsched_txdma_job_valid && txsched_txdma_job_ready &&
        32'(txsched_txdma_job.qid) == gap_q) begin
      bit plain;
      plain = !txsched_txdma_job.probe && !txsched_txdma_job.cont;
      if (plain && gap_prev_plain) begin
        gap_sum += cycle - gap_prev_cycle;
        gap_n++;
      end
      gap_prev_plain = plain;
      gap_prev_cycle = cycle;
    end
  end

  function automatic bit job_waits(int unsigned q);
    foreach (job_q[i]) if (job_q[i].q == q && job_q[i].due > cycle + 2) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit in_flight(int unsigned q);
    foreach (line_qid[i]) if (line_qid[i] == q) return 1'b1;
    foreach (job_q[i]) if (job_q[i].q == q) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------- drain acks
  // qm's side, from "Queue configuration push" and "Drain acknowledgement": each QOP_DISABLE
  // and QOP_STOP of a TX queue of this port is acknowledged once, only when no job of the
  // queue is in flight (granted and its credit not returned: the txdma model's jobs and
  // txoff's) and, for a stop, when the queue's large send has ended as well (no send
  // holding a context, no probe or continuation waiting for its charge). qm handles one
  // disable or stop at a time; the bulk disables of the phase changes (ack_any) do not, so
  // there an acknowledgement is checked but may be missing (a newer push replaces it). Out
  // of them it must come within AckLag cycles once its queue is idle, the push applied and
  // the job FIFO empty (every job granted before the push taken by the txdma model). A scrub
  // of the queue ends qm's wait: the acknowledgement may still come, until two cycles after
  // the next disable or stop, which replaces it (ack_opt_list).
  localparam int unsigned AckLag = 8;
  localparam int unsigned AckApply = 4;  // cycles from the push to its application
  int unsigned n_acks;  // acknowledgements of drain_q
  int unsigned n_acks_any;
  int unsigned n_stop_acks;
  int unsigned n_ack_dropped;  // acknowledgements of scrubbed queues replaced
  int forbid_q;  // queue that must get no job, -1 none
  int forbid_f;  // function that must get no job, -1 none
  int unsigned f_grants3;
  bit ack_any;  // bulk disables: acknowledgements checked, not required
  bit ack_any_r;
  bit ack_wait[NumQ];  // a disable or stop of the queue waits for its ack
  bit ack_wait_stop[NumQ];
  bit ack_wait_bulk[NumQ];  // ... pushed among bulk disables
  longint unsigned ack_wait_at[NumQ];  // cycle its push was seen
  longint unsigned ack_idle_at[NumQ];  // first cycle of the queue's idle run, 0 none
  longint unsigned q_ack_at[NumQ];  // cycle of the queue's last acknowledgement
  longint unsigned q_last_credit[NumQ];  // cycle of the last credit of a job of the queue
  longint unsigned q_stop_end_at[NumQ];  // cycle of the last charge of a stopped queue's send
  int unsigned ack_wait_list[$];  // queues waiting outside the bulk disables
  int unsigned ack_opt_list[$];  // queues scrubbed while waiting: acknowledgement optional
  longint unsigned ack_opt_until[NumQ];  // last cycle it may come, 0 no newer push yet

  function automatic bit send_live(int unsigned q);
    return seg_on[q] || job_held(q);
  endfunction

  function automatic bit ack_idle(int unsigned q);
    return !in_flight(q) && !(ack_wait_stop[q] && send_live(q));
  endfunction

  always @(posedge core_clk) begin
    if (core_rst_n && qm_all_qcfg_valid && !qm_all_qcfg.rx && 32'(qm_all_qcfg.port) == Port &&
        (qm_all_qcfg.op == QOP_DISABLE || qm_all_qcfg.op == QOP_STOP)) begin
      int unsigned q;
      q = qm_all_qcfg.qid;
      if (!ack_any) begin
        if (ack_wait_list.size() != 0)
          $fatal(1, "testbench: queue %0d armed while %0d waits", q, ack_wait_list[0]);
        ack_wait_list.push_back(q);
        foreach (ack_opt_list[i]) ack_opt_until[ack_opt_list[i]] = cycle + 2;
      end
      ack_wait[q]      = 1;
      ack_wait_stop[q] = (qm_all_qcfg.op == QOP_STOP);
      ack_wait_bulk[q] = ack_any;
      ack_wait_at[q]   = cycle;
      ack_idle_at[q]   = 0;
    end
    if (core_rst_n && qm_all_qcfg_valid && !qm_all_qcfg.rx && 32'(qm_all_qcfg.port) == Port &&
        qm_all_qcfg.op == QOP_SCRUB && !ack_any && ack_wait_list.size() != 0 &&
        32'(qm_all_qcfg.qid) == ack_wait_list[0]) begin
      ack_opt_list.push_back(ack_wait_list.pop_front());
      ack_opt_until[ack_opt_list[$]] = 0;
    end
    if (core_rst_n && txsched_qm_qack_valid) begin
      int unsigned q;
      q = txsched_qm_qack.qid;
      if (txsched_qm_qack.rx) $fatal(1, "RX acknowledgement from txsched");
      if (!ack_wait[q])
        $fatal(1, "acknowledgement of queue %0d without a disable or stop waiting for it", q);
      // Every job of the queue has left txoff: its credit has been returned.
      if (in_flight(q)) $fatal(1, "qack with jobs of queue %0d in flight", q);
      if (ack_wait_stop[q] && send_live(q))
        $fatal(1, "stop of queue %0d acknowledged with its send in progress", q);
      if (!ack_wait_bulk[q]) begin
        string after_credit;
        after_credit = "";
        if (q_last_credit[q] > ack_wait_at[q])
          after_credit = $sformatf(", %0d after its last credit", cycle - q_last_credit[q]);
        $display("[%0d] %s of queue %0d acknowledged %0d cycles after its push%s", cycle,
                 ack_wait_stop[q] ? "stop" : "disable", q, cycle - ack_wait_at[q], after_credit);
        foreach (ack_wait_list[i]) if (ack_wait_list[i] == q) ack_wait_list.delete(i);
        foreach (ack_opt_list[i]) if (ack_opt_list[i] == q) ack_opt_list.delete(i);
      end
      if (ack_wait_stop[q]) n_stop_acks++;
      ack_wait[q] = 0;
      q_ack_at[q] = cycle;
      n_acks_any++;
      if (!ack_any && int'(q) == drain_q) begin
        n_acks++;
        drain_after = 1;
      end
    end
    // The end of a bulk: the acknowledgements still missing are not expected.
    if (ack_any_r && !ack_any) begin
      for (int q = 0; q < NumQ; q++) if (ack_wait_bulk[q]) ack_wait[q] = 0;
    end
    ack_any_r <= ack_any;
    // A scrubbed queue's acknowledgement replaced by a newer push.
    foreach (ack_opt_list[i]) begin
      int unsigned q;
      q = ack_opt_list[i];
      if (ack_opt_until[q] != 0 && cycle > ack_opt_until[q]) begin
        ack_wait[q] = 0;
        n_ack_dropped++;
        ack_opt_list.delete(i);
        break;
      end
    end
    // An acknowledgement withheld: the waiting queue idle and the job FIFO empty for AckLag
    // cycles in a row after the push's application.
    foreach (ack_wait_list[i]) begin
      int unsigned q;
      q = ack_wait_list[i];
      if (cycle >= ack_wait_at[q] + AckApply && ack_idle(q) && !txsched_txdma_job_valid) begin
        if (ack_idle_at[q] == 0) ack_idle_at[q] = cycle;
        if (cycle - ack_idle_at[q] >= AckLag)
          $fatal(1, "queue %0d not acknowledged, idle since cycle %0d", q, ack_idle_at[q]);
      end else begin
        ack_idle_at[q] = 0;
      end
    end
  end

  // qm's drain engine waits for the acknowledgement of the disable or stop of a queue.
  task automatic ack_wait_for(int unsigned q);
    for (int n = 0; n < 200000 && ack_wait[q]; n++) @(posedge core_clk);
    if (ack_wait[q]) $fatal(1, "no acknowledgement of queue %0d", q);
  endtask

  // ---------------------------------------------------------------- register driver
  logic [31:0] rd_val;

  task automatic reg_access(bit wr, bit pf, int unsigned func, logic [11:0] addr,
                            logic [31:0] wdata);
    @(posedge core_clk);
    regs_txsched_req_valid <= 1'b1;
    regs_txsched_req.wr    <= wr;
    regs_txsched_req.pf    <= pf;
    regs_txsched_req.func  <= FUNC_W'(func);
    regs_txsched_req.addr  <= addr;
    regs_txsched_req.wdata <= wdata;
    regs_txsched_req.wstrb <= 4'hF;
    do @(posedge core_clk); while (!regs_txsched_req_ready);
    regs_txsched_req_valid <= 1'b0;
    while (!txsched_regs_rsp_valid) @(posedge core_clk);
    rd_val = txsched_regs_rsp.rdata;
    if (txsched_regs_rsp.err) $fatal(1, "register error response");
  endtask

  task automatic reg_wr(int unsigned func, logic [11:0] addr, logic [31:0] v);
    reg_access(1'b1, 1'b1, func, addr, v);
  endtask

  task automatic reg_check(int unsigned func, logic [11:0] addr, logic [31:0] exp);
    reg_access(1'b0, 1'b1, func, addr, '0);
    if (rd_val != exp) $fatal(1, "register %h func %0d: %h, expected %h", addr, func, rd_val, exp);
  endtask

  // ---------------------------------------------------------------- tasks
  task automatic setup_func(int unsigned f, int unsigned base, int unsigned cnt);
    fm_all_func_cfg[f].enable    = 1'b1;
    fm_all_func_cfg[f].txq_base  = QID_W'(base);
    fm_all_func_cfg[f].txq_count = (QID_W + 1)'(cnt);
  endtask

  task automatic enable_q(int unsigned q, int unsigned f, int unsigned port);
    q_func[q]      = f;
    q_epoch[q]     = (q_epoch[q] + 1) % 16;
    q_job_epoch[q] = q_epoch[q];
    q_en[q]        = 1;
    q_here[q]      = (port == Port);
    q_cached[q]    = 0;
    q_pkts[q].delete();
    qcfg(q, QOP_ENABLE, port);
  endtask

  // Disable a queue of this port with a new epoch, as qm does, and wait for the drain
  // acknowledgement; its cache is then empty.
  task automatic disable_wait(int unsigned q);
    q_keep[q]  = 0;
    q_epoch[q] = (q_epoch[q] + 1) % 16;
    qcfg(q, QOP_DISABLE, Port);
    while (qcfg_q.size() != 0 || !ack_wait[q]) @(posedge core_clk);
    ack_wait_for(q);
    q_here[q]   = 0;
    q_en[q]     = 0;
    q_cached[q] = 0;
    q_pkts[q].delete();
  endtask

  // Error stop of a queue (new epoch), with the job port kept ready from the push until
  // StopLat cycles after it (see the stop monitor); its acknowledgement is not waited for.
  task automatic stop_push(int unsigned q);
    int unsigned pct;
    pct           = job_ready_pct;
    job_ready_pct = 100;
    q_keep[q]     = 0;
    q_epoch[q]    = (q_epoch[q] + 1) % 16;
    stop_arm_q    = q;
    qcfg(q, QOP_STOP, Port);
    for (int n = 0; n < 2000 && stop_arm_q >= 0; n++) @(posedge core_clk);
    if (stop_arm_q >= 0) $fatal(1, "stop of queue %0d: the job FIFO never ran empty", q);
    job_ready_pct = pct;
  endtask

  // The stopped queue's send in progress runs to its last segment: no job of the queue
  // left waiting for its charge and no send holding a context.
  task automatic stop_send_end(int unsigned q);
    longint unsigned t0;
    t0 = cycle;
    while ((seg_on[q] || job_held(q)) && cycle < t0 + 40000) @(posedge core_clk);
    if (seg_on[q] || job_held(q))
      $fatal(
        1,
        "queue %0d stopped at cycle %0d: its send was not continued to its end (%0d %s",
        q,
        q_stop_at[q],
        seg_left[q],
        "segments left)"
      );
  endtask

  // Stop and scrub carry a new epoch too; a disable follows before the next enable. After a
  // stop the queue's send in progress goes on to its end, then the stop is acknowledged and
  // qm's disable follows at a random time; or a scrub (a function-level reset) comes at a
  // random time after the stop (scrub_after), its acknowledgement still to come or not,
  // and ends the send: the stop is acknowledged once the send's jobs have returned.
  task automatic stop_q(int unsigned q, ebt_qop_e op, bit scrub_after = 0);
    if (op == QOP_STOP) begin
      stop_push(q);
      if (scrub_after) begin
        repeat ($urandom % 200) @(posedge core_clk);
        if (ack_wait[q]) n_stop_scrubs++;
        scrub_push(q);
      end
      ack_wait_for(q);
    end else begin
      scrub_push(q);
    end
    repeat ($urandom % 200) @(posedge core_clk);
    disable_wait(q);
  endtask

  task automatic scrub_push(int unsigned q);
    q_keep[q]  = 0;
    q_epoch[q] = (q_epoch[q] + 1) % 16;
    qcfg(q, QOP_SCRUB, Port);
    wait_qcfg();
  endtask

  task automatic fill(int unsigned q, int unsigned n);
    for (int i = 0; i < n; i++) av_q.push_back('{q: q, pkt: new_pkt(q)});
  endtask

  int unsigned idle_cycles;
  int unsigned fair_cycles;

  always @(posedge core_clk) if (line_q.size() == 0) idle_cycles <= idle_cycles + 1;

  task automatic clear_stats();
    idle_cycles = 0;
    for (int f = 0; f < NumFunc; f++) begin
      f_bytes[f] = 0;
      last_q[f]  = -1;
    end
  endtask

  // Stop traffic: no refills, wait until every cached packet has been sent.
  task automatic drain_all();
    for (int q = 0; q < NumQ; q++) q_keep[q] = 0;
    for (int n = 0; n < 400000; n++) begin
      bit busy;
      @(posedge core_clk);
      busy = (av_q.size() != 0) || (line_q.size() != 0) || (job_q.size() != 0) ||
             (ctx_busy != 0) || (free_q.size() != 0);
      for (int q = 0; q < NumQ; q++) if (q_here[q] && q_cached[q] != 0) busy = 1;
      if (!busy) return;
    end
    $fatal(1, "traffic did not drain");
  endtask

  initial begin
    #(2 * 4_000_000);
    $fatal(1, "watchdog: test did not finish");
  end

  `include "tb_txsched_races.svh"
  `include "tb_txsched_stop.svh"

  // ---------------------------------------------------------------- test sequence
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle                  = 0;
    n_jobs                 = 0;
    n_credits              = 0;
    n_acks                 = 0;
    rr_check               = 0;
    rr_errors              = 0;
    line_mode              = 0;
    line_free              = 0;
    charge_lat             = 12;
    job_ready_pct          = 90;
    drain_q                = -1;
    drain_after            = 0;
    ack_any                = 0;
    forbid_q               = -1;
    gap_q                  = -1;
    forbid_f               = -1;
    f_grants3              = 0;
    n_acks_any             = 0;
    n_stop_acks            = 0;
    n_ack_dropped          = 0;
    n_stop_scrubs          = 0;
    ack_any_r              = 0;
    seg_min                = 2;
    seg_max                = 6;
    bad_pct                = 10;
    ctx_busy               = 0;
    ctx_busy_max           = 0;
    ctx_out                = 0;
    n_probe                = 0;
    n_cont                 = 0;
    n_plain                = 0;
    n_stale                = 0;
    n_sends                = 0;
    n_free                 = 0;
    n_flr                  = 0;
    n_stops                = 0;
    n_stop_sends           = 0;
    n_stop_cont            = 0;
    n_stop_more            = 0;
    n_stop_end             = 0;
    stop_arm_q             = -1;
    gap_watch_q            = -1;
    seq_seen               = 0;
    seq_exp                = 0;
    regs_txsched_req_valid = 1'b0;
    regs_txsched_req       = '0;
    qm_all_qcfg            = '0;
    dfetch_txsched_avail   = '0;
    txdma_txsched_charge   = '0;
    txdma_txsched_ctx_free = 1'b0;
    for (int f = 0; f < NumFunc; f++) begin
      fm_all_func_cfg[f] = '0;
      f_min[f]           = 64;
      f_max[f]           = 1518;
    end
    for (int q = 0; q < NumQ; q++) begin
      q_en[q]          = 0;
      q_here[q]        = 0;
      q_epoch[q]       = $urandom % 16;
      q_func[q]        = 0;
      q_cached[q]      = 0;
      q_grants[q]      = 0;
      q_keep[q]        = 0;
      q_tso_pct[q]     = 0;
      tx_ep[q]         = 0;
      seg_on[q]        = 0;
      seg_left[q]      = 0;
      q_stop[q]        = 0;
      q_stop_armed[q]  = 0;
      q_stop_send[q]   = 0;
      q_job_epoch[q]   = q_epoch[q];
      ack_wait[q]      = 0;
      ack_wait_stop[q] = 0;
      ack_wait_bulk[q] = 0;
      ack_wait_at[q]   = 0;
      ack_idle_at[q]   = 0;
      q_ack_at[q]      = 0;
      q_last_credit[q] = 0;
      q_stop_end_at[q] = 0;
      ack_opt_until[q] = 0;
    end
    for (int f = 0; f < NumFunc; f++) plain_grants[f] = 0;
    clear_stats();
    repeat (5) @(posedge core_clk);
    core_rst_n = 1'b1;
    repeat (5) @(posedge core_clk);

    // Registers: reset values, write and read back, another port's window reads zero.
    reg_check(1, Win + 12'h0, 32'h8000_0000);
    reg_check(1, Win + 12'h8, 32'd2048);
    reg_check(0, Win + 12'h10, 32'd1024);
    reg_wr(2, Win + 12'h0, 32'h0001_2345);
    reg_wr(2, Win + 12'h4, 32'h00AB_CDEF);
    reg_wr(2, Win + 12'h8, 32'h0000_1234);
    reg_check(2, Win + 12'h0, 32'h0001_2345);
    reg_check(2, Win + 12'h4, 32'h00AB_CDEF);
    reg_check(2, Win + 12'h8, 32'h0000_1234);
    reg_check(1, Win + 12'h0, 32'h8000_0000);
    reg_check(2, Win + 12'hC, 32'h0);
    if (Cfg.num_ports > 1) reg_check(2, 12'h880, 32'h0);
    reg_wr(2, Win + 12'h0, 32'h8000_0000);

    // ------------------------------------------------------------ DWRR fairness by bytes
    // NF functions, weights 1:2:3:4 quanta of 1024 bytes, different packet sizes.
    for (int f = 0; f < NF; f++) begin
      setup_func(f, f * QPF, QPF);
      reg_wr(f, Win + 12'h8, 32'(1024 * (f + 1)));
      for (int j = 0; j < QPF; j++) begin
        int unsigned q;
        q = f * QPF + j;
        // One queue of each function sits on the other port (Dual): never granted here.
        enable_q(q, f, (Cfg.num_ports > 1 && j == QPF - 1) ? 1 - Port : Port);
      end
    end
    f_min[0] = 1000;
    f_max[0] = 1518;
    f_min[1] = 64;
    f_max[1] = 256;
    f_min[2] = 64;
    f_max[2] = 1518;
    f_min[3] = 512;
    f_max[3] = 1024;
    wait_qcfg();
    for (int q = 0; q < NF * QPF; q++) begin
      q_keep[q] = 1;
      fill(q, 16);
    end
    repeat (5000) @(posedge core_clk);
    clear_stats();
    // Enough packets of every function that one packet is well inside the tolerance.
    fair_cycles = (LineB > 10) ? 60000 : 240000;
    repeat (fair_cycles) @(posedge core_clk);
    begin
      longint unsigned tot;
      tot = 0;
      for (int f = 0; f < NF; f++) tot += f_bytes[f];
      for (int f = 0; f < NF; f++) begin
        real share;
        real want;
        share = real'(f_bytes[f]) / real'(tot);
        want  = real'(f + 1) / 10.0;
        $display("DWRR: function %0d weight %0d: %0d bytes, share %f (weight share %f)", f,
                 1024 * (f + 1), f_bytes[f], share, want);
        if (share < want * 0.93 || share > want * 1.07)
          $fatal(1, "DWRR share of function %0d off", f);
      end
      $display("line idle %0d of %0d cycles", idle_cycles, fair_cycles);
      if (idle_cycles > fair_cycles / 100)
        $fatal(1, "line not kept busy: idle %0d cycles", idle_cycles);
    end
    drain_all();

    // ------------------------------------------------------------ rate limiting
    // Function 0 limited to a fifth of the line; function 1 unlimited with the same weight.
    begin
      int unsigned period;
      int unsigned rate;
      longint unsigned meas;
      real got;
      real want;
      period = 256;
      rate   = period * LineB / 5;
      reg_wr(0, Win + 12'h10, period);
      reg_wr(0, Win + 12'h4, 32'd16000);
      reg_wr(0, Win + 12'h0, rate);
      reg_wr(0, Win + 12'h8, 32'd2048);
      reg_wr(1, Win + 12'h8, 32'd2048);
      for (int q = 0; q < 2 * QPF; q++) begin
        if (q_here[q]) begin
          q_keep[q] = 1;
          fill(q, 16);
        end
      end
      repeat (3000) @(posedge core_clk);
      clear_stats();
      // A window of many packets at this rate (the bucket's level at its ends is noise).
      if (!$value$plusargs("rate_cycles=%d", meas)) meas = (LineB > 10) ? 40000 : 200000;
      repeat (meas) @(posedge core_clk);
      got  = real'(f_bytes[0]) / real'(meas);
      want = real'(rate) / real'(period);
      $display("rate limit: function 0 %f bytes/cycle (configured %f), function 1 %f", got, want,
               real'(f_bytes[1]) / real'(meas));
      if (got < want * 0.9 || got > want * 1.1) $fatal(1, "rate of function 0 off");
      if (real'(f_bytes[1]) / real'(meas) < 0.6 * LineB) $fatal(1, "unlimited function starved");
      drain_all();
      reg_wr(0, Win + 12'h0, 32'h8000_0000);
    end

    // ------------------------------------------------------------ drain on disable
    begin
      int unsigned q;
      q        = QPF + 1;
      f_min[1] = 1400;
      f_max[1] = 1518;
      for (int j = 0; j < QPF; j++)
      if (q_here[QPF+j]) begin
        q_keep[QPF+j] = 1;
        fill(QPF + j, 16);
      end
      while (!in_flight(q)) @(posedge core_clk);
      repeat (3) @(posedge core_clk);
      drain_q   = q;
      q_keep[q] = 0;
      // Jobs granted before the disable keep the old epoch; the scheduler keeps no epoch
      // from a disable, the next enable brings the new one.
      qcfg(q, QOP_DISABLE, Port);
      while (n_acks != 1) @(posedge core_clk);
      q_here[q]   = 0;
      q_cached[q] = 0;
      q_pkts[q].delete();
      repeat (2000) @(posedge core_clk);
      drain_all();
      drain_after = 0;
      drain_q     = -1;
      enable_q(q, 1, Port);
      wait_qcfg();
    end

    // ------------------------------------------------------------ stop and function off
    // A stopped queue (plain packets only, no send in progress, jobs in flight at the stop)
    // gets no further job, is acknowledged once the jobs granted before the stop have
    // returned their credits, and is disabled before it is enabled again; a disabled
    // function is not scheduled until it is enabled again.
    begin
      int unsigned q;
      q = 2 * QPF;  // first queue of function 2
      for (int j = 0; j < NF * QPF; j++) begin
        if (q_here[j]) begin
          q_keep[j] = 1;
          fill(j, 8);
        end
      end
      repeat (500) @(posedge core_clk);
      while (!in_flight(q)) @(posedge core_clk);
      stop_push(q);
      repeat (40) @(posedge core_clk);
      forbid_q    = q;
      q_here[q]   = 0;  // its cache is gone: announcements are dropped
      q_cached[q] = 0;
      q_pkts[q].delete();
      fm_all_func_cfg[3].enable = 1'b0;
      repeat (40) @(posedge core_clk);
      forbid_f = 3;
      repeat (20000) @(posedge core_clk);
      if (ack_wait[q]) $fatal(1, "stop of queue %0d not acknowledged", q);
      if (q_last_credit[q] <= ack_wait_at[q])
        $fatal(1, "stop of queue %0d: no job of it in flight at the stop", q);
      forbid_f                  = -1;
      fm_all_func_cfg[3].enable = 1'b1;
      f_grants3                 = 0;
      repeat (20000) @(posedge core_clk);
      if (f_grants3 == 0) $fatal(1, "function not scheduled after it was enabled again");
      drain_all();
      forbid_q = -1;
      disable_wait(q);
    end

    // ------------------------------------------------------------ large sends: DWRR shares
    // The DWRR functions again, every second queue sending large sends for half its packets
    // (2 to 6 segments, one send in ten refused by txdma) beside plain packets: byte shares
    // still follow the weights within the same tolerance and the line stays busy.
    begin
      int unsigned sends0;
      enable_q(2 * QPF, 2, Port);
      for (int f = 0; f < NF; f++) reg_wr(f, Win + 12'h8, 32'(1024 * (f + 1)));
      f_min[0] = 1000;
      f_max[0] = 1518;
      f_min[1] = 64;
      f_max[1] = 256;
      f_min[2] = 64;
      f_max[2] = 1518;
      f_min[3] = 512;
      f_max[3] = 1024;
      wait_qcfg();
      for (int q = 0; q < NF * QPF; q++) begin
        q_tso_pct[q] = (q % 2 == 1) ? 50 : 0;
        if (q_here[q]) begin
          q_keep[q] = 1;
          fill(q, 16);
        end
      end
      repeat (5000) @(posedge core_clk);
      clear_stats();
      sends0 = n_sends;
      repeat (fair_cycles) @(posedge core_clk);
      begin
        longint unsigned tot;
        tot = 0;
        for (int f = 0; f < NF; f++) tot += f_bytes[f];
        for (int f = 0; f < NF; f++) begin
          real share;
          real want;
          share = real'(f_bytes[f]) / real'(tot);
          want  = real'(f + 1) / 10.0;
          $display("DWRR with large sends: function %0d: %0d bytes, share %f (weight share %f)", f,
                   f_bytes[f], share, want);
          if (share < want * 0.93 || share > want * 1.07)
            $fatal(1, "DWRR share of function %0d off with large sends", f);
        end
        $display("large sends segmented: %0d; line idle %0d of %0d cycles", n_sends - sends0,
                 idle_cycles, fair_cycles);
        if (n_sends - sends0 < 20) $fatal(1, "too few large sends in the DWRR run");
        if (idle_cycles > fair_cycles / 100)
          $fatal(1, "line not kept busy with large sends: idle %0d cycles", idle_cycles);
      end
    end

    // ------------------------------------------------------------ large sends: random mix
    // Random packets and large sends on every queue, random charge latency and txdma
    // readiness; queues are disabled, stopped or scrubbed (often with a send in progress or
    // a job waiting for its charge) and enabled again. A disable or scrub ends the send
    // (txdma frees the context with a ctx_free pulse and later jobs are stale); a stop lets
    // it run on to its last segment, is acknowledged after that segment's credit, and the
    // disable follows at a random time; or a scrub comes at a random time after the stop,
    // before or after its acknowledgement, and ends the send. The txdma model checks every
    // job: no probe without a credit, continuations only inside a send and before the
    // queue's next packet, no packet or probe of a stopped queue.
    begin
      int unsigned rounds;
      rounds        = 16;
      job_ready_pct = 70;
      for (int r = 0; r < int'(rounds); r++) begin
        int unsigned q;
        int unsigned f;
        int unsigned k;
        charge_lat = 4 + $urandom % 16;
        bad_pct    = $urandom % 30;
        seg_max    = 2 + $urandom % 12;
        repeat (200 + $urandom % 1500) @(posedge core_clk);
        // A queue with a send in progress when there is one.
        q = NumQ;
        k = $urandom % (NF * QPF);
        for (int i = 0; i < int'(NF * QPF); i++) begin
          int unsigned c;
          c = (k + i) % (NF * QPF);
          if (q == NumQ && q_here[c] && seg_on[c]) q = c;
        end
        for (int i = 0; i < int'(NF * QPF) && q == NumQ; i++) begin
          if (q_here[(k+i)%(NF*QPF)]) q = (k + i) % (NF * QPF);
        end
        if (q == NumQ) $fatal(1, "no queue to disable");
        f = q_func[q];
        // Mostly while a job of the queue waits for its charge: that job becomes stale.
        if (($urandom % 4) != 0) begin
          for (int n = 0; n < 4000 && !job_waits(q); n++) @(posedge core_clk);
        end
        // Each kind of operation in a quarter of the rounds.
        case (r % 4)
          0: disable_wait(q);
          1: stop_q(q, QOP_STOP);
          2: stop_q(q, QOP_STOP, 1'b1);
          default: stop_q(q, QOP_SCRUB);
        endcase
        repeat ($urandom % 100) @(posedge core_clk);
        enable_q(q, f, Port);
        wait_qcfg();
        q_keep[q] = 1;
        fill(q, 1 + $urandom % 16);
      end
      // Function-level reset of a function with a send in progress: from flr_active none of
      // its queues is scheduled (the send stops at a segment boundary), its queues are
      // scrubbed (txdma frees the context), and once the reset is over they run again.
      for (int r = 0; r < 2; r++) begin
        int unsigned f;
        f = NF;
        for (int n = 0; n < 20000 && f == NF; n++) begin
          @(posedge core_clk);
          for (int q = 0; q < int'(NF * QPF); q++) begin
            if (f == NF && q_here[q] && seg_on[q]) f = q_func[q];
          end
        end
        if (f == NF) $fatal(1, "no send in progress for the function-level reset");
        fm_all_func_cfg[f].flr_active = 1'b1;
        repeat (40) @(posedge core_clk);
        forbid_f = f;
        repeat (2000) @(posedge core_clk);
        for (int q = 0; q < int'(NF * QPF); q++) begin
          if (q_here[q] && q_func[q] == f) begin
            q_keep[q]  = 0;
            q_epoch[q] = (q_epoch[q] + 1) % 16;
            qcfg(q, QOP_SCRUB, Port);
          end
        end
        wait_qcfg();
        for (int q = 0; q < int'(NF * QPF); q++) begin
          if (q_here[q] && q_func[q] == f) begin
            while (in_flight(q)) @(posedge core_clk);
            q_here[q]   = 0;
            q_en[q]     = 0;
            q_cached[q] = 0;
            q_pkts[q].delete();
          end
        end
        forbid_f                      = -1;
        fm_all_func_cfg[f].flr_active = 1'b0;
        for (int q = 0; q < int'(NF * QPF); q++) begin
          if (!q_en[q] && range_func(q) == f) begin
            enable_q(q, f, (Cfg.num_ports > 1 && q % QPF == QPF - 1) ? 1 - Port : Port);
            q_keep[q] = q_here[q];
          end
        end
        wait_qcfg();
        for (int q = 0; q < int'(NF * QPF); q++) if (q_keep[q] && q_func[q] == f) fill(q, 8);
        n_flr++;
      end
      $display("random mix: probes %0d, continuations %0d, plain %0d, stale %0d, ctx_free %0d",
               n_probe, n_cont, n_plain, n_stale, n_free);
      $display("  stops %0d (%0d with a send in progress): %0d continuations after them, %0d %s",
               n_stops, n_stop_sends, n_stop_cont, n_stop_end, "sends ended by their last segment");
      $display("  stops acknowledged %0d, scrubbed before their acknowledgement %0d", n_stop_acks,
               n_stop_scrubs);
      if (n_stop_acks != n_stops) $fatal(1, "%0d stops, %0d acknowledged", n_stops, n_stop_acks);
      if (n_free == 0) $fatal(1, "no context freed by a disable");
      if (n_stop_sends == 0 || n_stop_cont == 0 || n_stop_end == 0)
        $fatal(1, "no stop with a send in progress continued to its end");
      if (n_stale == 0) $fatal(1, "no stale job");
      if (n_flr != 2) $fatal(1, "function-level resets not run");
      drain_all();
      job_ready_pct = 90;
      charge_lat    = 12;
      bad_pct       = 10;
      seg_max       = 6;
      if (ctx_out != 0 || ctx_busy != 0)
        $fatal(1, "context credits not all returned: %0d out, %0d busy", ctx_out, ctx_busy);
    end

    // ------------------------------------------------------------ stops during a send
    stop_during_send();

    // ------------------------------------------------------------ stop acknowledgements
    stop_acks();

    // ------------------------------------------------------------ every context in use
    // More queues with long large sends than contexts, beside plain queues of the same and
    // of another function: every context is taken (none was lost before), no probe goes
    // out without a credit, plain packets keep flowing while all contexts are held, and
    // every send completes once contexts free up.
    begin
      int unsigned nt;
      int unsigned ft;
      int unsigned fp;
      int unsigned sends0;
      int unsigned full_plain[NumFunc];
      longint unsigned t0;
      nt      = Cfg.tso_ctx + 2;
      ft      = 0;
      fp      = 1;
      ack_any = 1;
      for (int q = 0; q < NumQ; q++) begin
        if (q_en[q]) begin
          q_en[q]   = 0;
          q_keep[q] = 0;
          qcfg(q, QOP_DISABLE, q_here[q] ? Port : 1 - Port);
        end
      end
      while (qcfg_q.size() != 0) @(posedge core_clk);
      repeat (2000) @(posedge core_clk);
      for (int q = 0; q < NumQ; q++) begin
        q_here[q]    = 0;
        q_tso_pct[q] = 0;
        q_cached[q]  = 0;
        q_pkts[q].delete();
      end
      for (int g = 0; g < NumFunc; g++) fm_all_func_cfg[g].enable = 1'b0;
      setup_func(ft, 0, nt + 1);
      setup_func(fp, nt + 1, 2);
      reg_wr(ft, Win + 12'h8, 32'd2048);
      reg_wr(fp, Win + 12'h8, 32'd2048);
      for (int q = 0; q < int'(nt + 3); q++) enable_q(q, (q <= int'(nt)) ? ft : fp, Port);
      wait_qcfg();
      ack_any   = 0;
      f_min[ft] = (LineB > 10) ? 1000 : 400;
      f_max[ft] = (LineB > 10) ? 1518 : 600;
      f_min[fp] = f_min[ft];
      f_max[fp] = f_max[ft];
      seg_min   = (LineB > 10) ? 60 : 24;
      seg_max   = seg_min;
      bad_pct   = 0;
      for (int f = 0; f < NumFunc; f++) full_plain[f] = plain_grants[f];
      sends0       = n_sends;
      ctx_busy_max = 0;
      for (int q = 0; q < int'(nt); q++) begin
        q_tso_pct[q] = 100;
        fill(q, 2);
      end
      for (int q = int'(nt); q < int'(nt + 3); q++) begin
        q_keep[q] = 1;
        fill(q, 8);
      end
      t0 = cycle;
      while (ctx_busy != Cfg.tso_ctx && cycle < t0 + 20000) @(posedge core_clk);
      if (ctx_busy != Cfg.tso_ctx)
        $fatal(1, "only %0d of %0d contexts ever in use", ctx_busy_max, Cfg.tso_ctx);
      // Plain grants while every context stays held.
      for (int f = 0; f < NumFunc; f++) full_plain[f] = plain_grants[f];
      t0 = cycle;
      while (ctx_busy == Cfg.tso_ctx && cycle < t0 + 20000) @(posedge core_clk);
      $display("all %0d contexts held for %0d cycles: plain jobs %0d (function %0d), %0d (%0d)",
               Cfg.tso_ctx, cycle - t0, plain_grants[ft] - full_plain[ft], ft,
               plain_grants[fp] - full_plain[fp], fp);
      if (plain_grants[ft] == full_plain[ft] || plain_grants[fp] == full_plain[fp])
        $fatal(1, "plain packets not granted while every context is held");
      if ((plain_grants[ft] - full_plain[ft]) + (plain_grants[fp] - full_plain[fp]) < 10)
        $fatal(1, "plain packets nearly stopped while every context is held");
      drain_all();
      if (n_sends - sends0 != 2 * nt)
        $fatal(1, "%0d of %0d large sends completed", n_sends - sends0, 2 * nt);
      if (ctx_busy_max != Cfg.tso_ctx) $fatal(1, "contexts in use peaked at %0d", ctx_busy_max);
      if (ctx_out != 0) $fatal(1, "context credits not all returned: %0d out", ctx_out);
      $display("large sends: %0d probes, %0d continuations, %0d sends, contexts peak %0d", n_probe,
               n_cont, n_sends, ctx_busy_max);
      seg_min = 2;
      seg_max = 6;
      bad_pct = 10;
      for (int q = 0; q < NumQ; q++) q_tso_pct[q] = 0;
    end

    // ------------------------------------------------------------ announcement meets grant
    // One function with two queues, each kept at one or two cached packets by announcements
    // at random moments, credits back at once: announcements often arrive in the cycle in
    // which their queue's grant (with one packet cached before it) takes its count.
    begin
      int unsigned f;
      int unsigned qb;
      int unsigned g0;
      f  = 1;
      qb = NumQ - 2;
      for (int g = 0; g < NumFunc; g++) fm_all_func_cfg[g].enable = 1'b0;
      ack_any = 1;
      for (int q = 0; q < NumQ; q++) begin
        if (q_en[q]) begin
          q_en[q] = 0;
          qcfg(q, QOP_DISABLE, q_here[q] ? Port : 1 - Port);
        end
      end
      while (qcfg_q.size() != 0) @(posedge core_clk);
      repeat (2000) @(posedge core_clk);
      ack_any = 0;
      for (int q = 0; q < NumQ; q++) q_here[q] = 0;
      setup_func(f, qb, 2);
      for (int j = 0; j < 2; j++) begin
        q_tso_pct[qb+j] = 0;
        enable_q(qb + j, f, Port);
      end
      wait_qcfg();
      f_min[f]      = 64;
      f_max[f]      = 64;
      line_mode     = 1;
      charge_lat    = 4;
      job_ready_pct = 100;
      g0            = n_jobs;
      for (int c = 0; c < 20000; c++) begin
        @(posedge core_clk);
        if (av_q.size() == 0 && ($urandom % 3) == 0) begin
          int unsigned q;
          q = qb + $urandom % 2;
          if (q_cached[q] < 2) av_q.push_back('{q: q, pkt: new_pkt(q)});
        end
      end
      $display("announcements meeting grants: %0d jobs in 20000 cycles", n_jobs - g0);
      if (n_jobs - g0 < 2000) $fatal(1, "too few grants with two queues");
      drain_all();
    end

    // ------------------------------------------------------------ small packets beside sends
    // One queue, kept backlogged, first with small packets only, then with one packet in
    // eight a large send (4 segments) and the rest small: the small packets between two
    // sends are plain grants and follow each other as closely as on the queue without
    // sends, not one per charge latency (the large-send kind is per packet).
    begin
      int unsigned f;
      int unsigned qb;
      int unsigned s0;
      real         g_plain;
      real         g_mixed;
      f  = 1;
      qb = NumQ - 1;
      for (int g = 0; g < NumFunc; g++) fm_all_func_cfg[g].enable = 1'b0;
      ack_any = 1;
      for (int q = 0; q < NumQ; q++) begin
        if (q_en[q]) begin
          q_en[q] = 0;
          qcfg(q, QOP_DISABLE, q_here[q] ? Port : 1 - Port);
        end
      end
      while (qcfg_q.size() != 0) @(posedge core_clk);
      repeat (2000) @(posedge core_clk);
      ack_any = 0;
      for (int q = 0; q < NumQ; q++) q_here[q] = 0;
      setup_func(f, qb, 1);
      q_tso_pct[qb] = 0;
      enable_q(qb, f, Port);
      wait_qcfg();
      f_min[f]      = 64;
      f_max[f]      = 64;
      line_mode     = 1;
      charge_lat    = 40;
      job_ready_pct = 100;
      seg_min       = 4;
      seg_max       = 4;
      bad_pct       = 0;
      for (int i = 0; i < 16; i++) av_q.push_back('{q: qb, pkt: new_pkt(qb)});
      q_keep[qb] = 1;
      repeat (200) @(posedge core_clk);
      gap_sum        = 0;
      gap_n          = 0;
      gap_prev_plain = 0;
      gap_q          = qb;
      repeat (4000) @(posedge core_clk);
      g_plain       = real'(gap_sum) / real'(gap_n);
      q_tso_pct[qb] = 12;
      s0            = n_sends;
      repeat (1000) @(posedge core_clk);
      gap_sum        = 0;
      gap_n          = 0;
      gap_prev_plain = 0;
      repeat (20000) @(posedge core_clk);
      gap_q   = -1;
      g_mixed = real'(gap_sum) / real'(gap_n);
      $display("small packets beside sends: %0d sends; back-to-back small packets %f cycles apart",
               n_sends - s0, g_mixed);
      $display("  (%0d gaps), %f cycles on the queue without sends", gap_n, g_plain);
      if (n_sends - s0 < 20) $fatal(1, "too few large sends beside the small packets");
      if (gap_n < 300) $fatal(1, "too few back-to-back small packets");
      if (g_mixed > 1.05 * g_plain + 0.5)
        $fatal(1, "small packets beside sends spaced %f cycles, %f without", g_mixed, g_plain);
      q_keep[qb]    = 0;
      q_tso_pct[qb] = 0;
      seg_min       = 2;
      seg_max       = 6;
      bad_pct       = 10;
      drain_all();
    end

    // ------------------------------------------------------------ round robin and rate
    // One function with many queues, charges of 64 bytes, credits back at once.
    begin
      int unsigned f;
      int unsigned nq;
      int unsigned base;
      int unsigned g0;
      int unsigned meas;
      f    = NF;
      nq   = (NumQ >= 512) ? 256 : NumQ;
      base = (NumQ >= 512) ? 512 : 0;
      for (int g = 0; g < NumFunc; g++) fm_all_func_cfg[g].enable = 1'b0;
      ack_any = 1;
      for (int q = 0; q < NumQ; q++) begin
        if (q_en[q]) begin
          q_en[q] = 0;
          qcfg(q, QOP_DISABLE, q_here[q] ? Port : 1 - Port);
        end
      end
      while (qcfg_q.size() != 0) @(posedge core_clk);
      repeat (2000) @(posedge core_clk);
      ack_any = 0;
      if (NumFunc <= f) f = NumFunc - 1;
      for (int q = 0; q < NumQ; q++) q_here[q] = 0;
      setup_func(f, base, nq);
      for (int j = 0; j < nq; j++) enable_q(base + j, f, Port);
      wait_qcfg();
      f_min[f]      = 64;
      f_max[f]      = 64;
      line_mode     = 1;
      charge_lat    = 4;
      // Cache 16 packets on every queue with txdma stalled, then let it run with refills.
      job_ready_pct = 0;
      for (int i = 0; i < 16; i++) begin
        for (int j = 0; j < nq; j++) av_q.push_back('{q: base + j, pkt: new_pkt(base + j)});
      end
      while (av_q.size() != 0) @(posedge core_clk);
      repeat (20) @(posedge core_clk);
      for (int j = 0; j < nq; j++) q_keep[base+j] = 1;
      job_ready_pct = 100;
      repeat (200) @(posedge core_clk);
      clear_stats();
      rr_check = 1;
      g0       = n_jobs;
      meas     = 4000;
      repeat (meas) @(posedge core_clk);
      rr_check = 0;
      $display("grants per cycle with %0d eligible queues: %f", nq,
               real'(n_jobs - g0) / real'(meas));
      if (real'(n_jobs - g0) / real'(meas) < 0.9) $fatal(1, "grant rate below one per cycle");
      if (rr_errors != 0) $fatal(1, "%0d grants out of round-robin order", rr_errors);
      drain_all();
    end

    // ------------------------------------------------------------ races (included file)
    race_grant_announce();
    race_enable_announce();
    race_end_word();

    if (n_acks != 1) $fatal(1, "drain acknowledgement missing");
    $display("jobs %0d, credits %0d", n_jobs, n_credits);
    $display("TEST PASSED");
    $finish;
  end

endmodule
