// ebt_txdma_tb: unit test of the transmit DMA reader.
// Function: a scheduler model grants random jobs on every port: plain packets (1..16 buffers
//           of random unaligned address and length, 1 KB / 4 KB crossings), probes, large
//           sends (1 byte to 64 KB of payload, odd MSS, 1..16 buffers, VLAN insertion,
//           refused sends) and their continuations after each charge, with context credits,
//           queue holds and stray continuations. A descriptor fetcher model (some responses
//           stale), an AXI memory model with random latency, out-of-order tags and beat
//           interleaving, SLVERR on buffers in an error region, disables and scrubs under
//           traffic (some aimed at a send's last segment), and error stops (after error
//           reports, at random, aimed at live sends and collecting probes) that end no work
//           already taken. Meta, bytes, lanes, charges, error reports, ctx_free pulses and
//           context credits are compared with what the specification predicts. A txoff model
//           reports failed first segments (and stray reports of no live send): the send must
//           end at its next cut, and no read of a send may be outstanding or follow once its
//           last job is out; a job flushed after its meta ends with flush, never with err.
//           +perf: 1518-byte frames at 500-cycle memory without back-pressure against the
//           line rate, then one 64 KB send at MSS 1460. +seed=N seeds one random stream per
//           process (independent of process order); +trace prints the handshakes.
// Latency:  testbench.
// Handshakes: drives and checks every txdma channel.
module ebt_txdma_tb
  import ebt_pkg::*;
  import ebt_txdma_tb_pkg::*;
  import ebt_txdma_tb_rng_pkg::*;
#(
  parameter int unsigned CfgSel = 0,
  parameter bit          Perf   = 1'b0
);

  localparam ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(CfgSel));
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned DataW = Cfg.data_w;
  localparam int unsigned KeepW = DataW / 8;
  localparam int unsigned NumQ = (Cfg.num_txq < 16) ? Cfg.num_txq : 16;
  localparam int unsigned QPerPort = NumQ / NumPorts;
  localparam logic [63:0] ErrBase = 64'h0000_8000_0000_0000;
  // Line rate of a port and the core cycles (2 ns) one 1518-byte frame takes on the line
  // (preamble and inter-frame gap included: 1538 bytes).
  localparam real LineGbps = (CfgSel == 1) ? 25.0 : 100.0;
  localparam real PktCyc = 1538.0 * 8.0 / LineGbps / 2.0;
  // The large send of the throughput phase: 64 KB of payload at MSS 1460 behind a 54-byte
  // header; a full segment is a 1514-byte frame, 1538 bytes on the line with FCS,
  // preamble and gap.
  localparam int unsigned PerfMss = 1460;
  localparam int unsigned PerfHdr = 54;
  localparam int unsigned PerfPayload = 65536;
  localparam real SegCyc = real'(PerfHdr + PerfMss + 24) * 8.0 / LineGbps / 2.0;

  logic core_clk = 1'b0;
  logic core_rst_n = 1'b0;
  always #1 core_clk = !core_clk;

  // DUT signals
  logic                         job_valid  [NumPorts];
  logic                         job_ready  [NumPorts];
  ebt_tx_job_t                  job        [NumPorts];
  logic                         qcfg_valid;
  ebt_qcfg_t                    qcfg;
  logic                         dreq_valid;
  logic                         dreq_ready;
  ebt_tx_desc_req_t             dreq;
  logic                         drsp_valid;
  ebt_tx_desc_rsp_t             drsp;
  logic                         ar_valid;
  logic                         ar_ready;
  ebt_axi_req_t                 ar;
  logic                         r_valid;
  logic             [DataW-1:0] r_data;
  ebt_axi_rinfo_t               r_info;
  logic                         meta_valid [NumPorts];
  logic                         meta_ready [NumPorts];
  ebt_tx_meta_t                 meta       [NumPorts];
  logic                         d_valid    [NumPorts];
  logic                         d_ready    [NumPorts];
  logic             [DataW-1:0] d_data     [NumPorts];
  logic             [KeepW-1:0] d_keep     [NumPorts];
  logic                         d_last     [NumPorts];
  logic                         d_err      [NumPorts];
  logic                         d_flush    [NumPorts];
  logic                         fail_valid [NumPorts];
  ebt_tx_seg_fail_t             fail_d     [NumPorts];
  logic                         chg_valid  [NumPorts];
  ebt_tx_charge_t               chg        [NumPorts];
  logic                         ctx_free   [NumPorts];
  logic                         qerr_valid;
  logic                         qerr_ready;
  ebt_qerr_t                    qerr;

  ebt_txdma #(
    .Cfg(Cfg)
  ) u_dut (
    .core_clk                   (core_clk),
    .core_rst_n                 (core_rst_n),
    .txsched_txdma_job_valid    (job_valid),
    .txsched_txdma_job_ready    (job_ready),
    .txsched_txdma_job          (job),
    .qm_all_qcfg_valid          (qcfg_valid),
    .qm_all_qcfg                (qcfg),
    .txdma_dfetch_desc_req_valid(dreq_valid),
    .txdma_dfetch_desc_req_ready(dreq_ready),
    .txdma_dfetch_desc_req      (dreq),
    .dfetch_txdma_desc_rsp_valid(drsp_valid),
    .dfetch_txdma_desc_rsp      (drsp),
    .txdma_axi_ar_valid         (ar_valid),
    .txdma_axi_ar_ready         (ar_ready),
    .txdma_axi_ar               (ar),
    .axi_txdma_r_valid          (r_valid),
    .axi_txdma_r_data           (r_data),
    .axi_txdma_r                (r_info),
    .txdma_txoff_meta_valid     (meta_valid),
    .txdma_txoff_meta_ready     (meta_ready),
    .txdma_txoff_meta           (meta),
    .txdma_txoff_valid          (d_valid),
    .txdma_txoff_ready          (d_ready),
    .txdma_txoff_data           (d_data),
    .txdma_txoff_keep           (d_keep),
    .txdma_txoff_last           (d_last),
    .txdma_txoff_err            (d_err),
    .txdma_txoff_flush          (d_flush),
    .txoff_txdma_fail_valid     (fail_valid),
    .txoff_txdma_fail           (fail_d),
    .txdma_txsched_charge_valid (chg_valid),
    .txdma_txsched_charge       (chg),
    .txdma_txsched_ctx_free     (ctx_free),
    .txdma_qm_qerr_valid        (qerr_valid),
    .txdma_qm_qerr_ready        (qerr_ready),
    .txdma_qm_qerr              (qerr),
    .txoff_txdma_credit         (credit),
    .fm_txdma_flr_walked        ('0),
    .txdma_fm_tx_busy           (fm_busy)
  );

  // ---------------------------------------------------------------------------- settings
  int unsigned seed;
  bit perf;
  int unsigned jobs_per_port;
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned bp_pct;  // percent of cycles a ready is held low
  longint unsigned cyc = 0;

  // Random streams, one per process that draws (see the random stream package): the
  // scheduler model of each port (with the packet generator it calls), the qm model, the
  // dfetch model, the memory model, each port's txoff model and credit return, the error
  // report acceptor.
  txdma_rng rng_job[NumPorts];
  txdma_rng rng_qcfg;
  txdma_rng rng_dfetch;
  txdma_rng rng_mem;
  txdma_rng rng_sb[NumPorts];
  txdma_rng rng_fail[NumPorts];
  txdma_rng rng_cred[NumPorts];
  txdma_rng rng_qerr;

  // ---------------------------------------------------------------------------- state
  int unsigned q_epoch[NumPorts][QPerPort];
  // Error stop: no new packet until the disable that follows it and the next enable; the
  // send in progress gets its continuations to its end. txdma keeps the queue's epoch, so
  // q_epoch (the jobs' epoch and txdma's) stays; the stop's push carries the next one, and
  // the disable that follows the one after it (stop_bump).
  bit q_stopped[NumPorts][QPerPort];
  bit q_stop_bump[NumPorts][QPerPort];
  // The disable after the stop waits for the end of the queue's send in progress.
  bit q_stop_wait[NumPorts][QPerPort];
  bit q_disabled[NumPorts][QPerPort];  // disabled or scrubbed: no grants until enabled
  longint q_chg_time[NumPorts][QPerPort];  // cycle of the last epoch or hold change
  // Cycle of the last epoch-changing operation (enable, disable, scrub) sent for the queue.
  longint q_ep_time[NumPorts][QPerPort];
  int unsigned q_prev_epoch[NumPorts][QPerPort];
  bit q_held[NumPorts][QPerPort];  // an error packet of this epoch was sent
  bit q_prev_held[NumPorts][QPerPort];
  int unsigned q_idx[NumPorts][QPerPort];  // next descriptor ring index
  // Scheduler model of each queue: waiting for a probe or continuation charge, large send
  // in progress (next grant is a continuation), and the send.
  bit q_wait_chg[NumPorts][QPerPort];
  bit q_seg_active[NumPorts][QPerPort];
  txdma_pkt q_send[NumPorts][QPerPort];
  longint q_free_time[NumPorts][QPerPort];  // last disable, scrub or stop push
  int credits[NumPorts];  // context credits of the port
  int unsigned gen_count[NumPorts];  // new packets granted
  int unsigned job_count[NumPorts];  // jobs granted, continuations included
  int unsigned done_count[NumPorts];
  int unsigned in_flight[NumPorts];
  // txoff's credits: one per job, at its flush or refused meta or its last beat, returned
  // in job order after a random delay; the scheduler model grants within them.
  int unsigned cred_pend[NumPorts];
  logic credit[NumPorts];
  logic [Cfg.num_func-1:0] fm_busy;
  logic [FUNC_W-1:0] tag_fn[1 << AXI_TAG_W];
  int unsigned next_seq[NumPorts];
  txdma_pkt cur_job[NumPorts];  // job offered, not yet accepted
  longint cont_after[NumPorts];  // perf: a continuation is offered from this cycle
  txdma_pkt accepted[$];  // accepted packet jobs, descriptor request not yet seen
  txdma_pkt fetch_q[$];  // requested, responses not yet sent
  txdma_pkt exp_meta[NumPorts][$];  // jobs in port order, meta not yet seen
  txdma_pkt exp_chg[NumPorts][$];
  // Data expected per port: the job, its byte range and the lane of its first byte
  txdma_pkt exp_data[NumPorts][$];
  int unsigned exp_from[NumPorts][$];
  int unsigned exp_to[NumPorts][$];
  int unsigned exp_lane[NumPorts][$];
  bit exp_err[NumPorts][$];
  // Per expected packet: the drain's decision cycle, and whether an error report is expected.
  longint exp_dec[NumPorts][$];
  bit exp_rep[NumPorts][$];
  // Error reports that may be missing: of packets whose queue was disabled or scrubbed
  // after their meta was decided (they end with err and are not reported).
  ebt_qerr_t opt_qerr[$];
  ebt_qerr_t exp_qerr[$];
  logic [7:0] cur_bytes[NumPorts][$];
  int unsigned cur_pos[NumPorts];
  longint meta_rise[NumPorts];
  bit meta_seen[NumPorts];
  int unsigned n_flush = 0;
  int unsigned n_err = 0;
  int unsigned n_pkts = 0;
  int unsigned n_segs = 0;
  int unsigned n_sends = 0;
  int unsigned n_bad = 0;
  int unsigned n_killed = 0;
  int unsigned n_stale_cont = 0;
  int unsigned n_ctx_free = 0;
  // Disables aimed at the cut of a large send's last segment: issued 0 to 23 cycles after
  // that continuation's grant, so that some meet the cut in the cycle of their queue
  // operation (the cut's free and the operation's free in one cycle).
  longint race_due[NumPorts][QPerPort];
  int unsigned n_race_arm = 0;
  int unsigned n_race_hit = 0;  // queue operation freeing the context cut last in its cycle
  int unsigned n_ambig = 0;
  int unsigned n_late_stale = 0;  // packets ended with flush after a late disable or scrub
  // Error stops: after an error report, at random, and aimed at a live send (between its
  // segments) or at a probe collecting its descriptors; the sends they were aimed at that
  // ended by their last segment, every segment cut and drained.
  int unsigned n_stops = 0;
  int unsigned n_stop_ext = 0;
  int unsigned n_aim_live = 0;
  int unsigned n_aim_probe = 0;
  int unsigned n_live_done = 0;
  int unsigned n_probe_done = 0;
  localparam int unsigned AimMax = 8;  // aimed stops of each kind
  // ctx_free pulses each port may still give: contexts of live sends freed by a disable or
  // scrub (an error stop frees none).
  int free_allow[NumPorts];
  int unsigned n_end_cut = 0;  // failed sends ended at a cut
  int unsigned n_notice = 0;  // txoff model's failure reports (of a live send)
  int unsigned n_stray = 0;  // failure reports naming no live send
  bit exp_send_end[NumPorts][$];  // the expected data job is its send's last
  longint first_done[NumPorts];
  longint last_done[NumPorts];
  // Throughput phase of the large send (perf)
  bit tso_phase = 0;
  // Port 1 (Dual) sends 1518-byte frames during the large send; their rate is measured too.
  localparam int unsigned Phase2Pkts = 40;
  int unsigned gen2 = 0;
  int unsigned p1_done = 0;
  longint p1_first = 0;
  longint p1_last = 0;
  txdma_pkt perf_send;
  longint seg_end[$];
  longint t_send_job = -1;
  longint t_send_ar = -1;

  // descriptor response generator
  txdma_pkt rsp_pkt;
  int unsigned rsp_i;
  int unsigned rsp_wait;

  // memory model
  typedef struct {
    int unsigned tag;
    logic [63:0] addr;
    int unsigned beats;
    int unsigned sent;
    longint      ready_at;
    bit          err;
  } rd_t;
  rd_t rd_q[$];
  bit [127:0] tag_out;
  int unsigned ar_func[logic [63:0]];  // legal read start address -> function
  txdma_pkt ar_pkt[logic [63:0]];  // legal read start address -> packet
  txdma_pkt tag_pkt[1 << AXI_TAG_W];
  int unsigned max_outst = 0;

  function automatic int unsigned urand(txdma_rng r, int unsigned lo, int unsigned hi);
    return r.range(lo, hi);
  endfunction

  task automatic fail(string msg);
    $display("FAIL @%0d: %s", cyc, msg);
    $fatal(1, msg);
  endtask

  // ---------------------------------------------------------------------------- packet gen
  function automatic logic [63:0] rand_addr(txdma_rng r);
    logic [63:0] a;
    // One draw per statement: the order of two calls within one expression is not defined.
    a[63:32] = {17'h0, 15'(r.next())};
    a[31:0]  = r.next();
    if (urand(r, 0, 3) == 0) begin
      a[11:0] = 12'(4096 - urand(r, 1, 64));  // just below a 4 KB boundary
    end else if (urand(r, 0, 3) == 0) begin
      a[9:0] = 10'(1024 - urand(r, 1, 64));  // just below a 1 KB boundary
    end
    return a;
  endfunction

  // Split total bytes into nb buffers (each at most 65535; zero-length ones now and then).
  function automatic void split(txdma_rng r, txdma_pkt k, int unsigned total, int unsigned nb);
    int unsigned left = total;
    for (int i = 0; i < nb; i++) begin
      int unsigned l;
      if (i == nb - 1) begin
        l = left;
      end else if (urand(r, 0, 19) == 0) begin
        l = 0;
      end else begin
        l = urand(r, 0, (left < 3 * total / nb + 1) ? left : 3 * total / nb + 1);
        if (left - l > 65535 * (nb - 1 - i)) l = left - 65535 * (nb - 1 - i);
      end
      if (l > 65535) l = 65535;
      k.addr.push_back(rand_addr(r));
      k.len.push_back(l);
      left -= l;
    end
  endfunction

  // The error region holds one buffer of non-zero length.
  function automatic void pick_err(txdma_rng r, txdma_pkt k);
    int cand[$];
    foreach (k.len[i]) if (k.len[i] != 0) cand.push_back(i);
    if (cand.size() == 0) begin
      k.err = 0;
      return;
    end
    k.err_buf         = cand[urand(r, 0, cand.size()-1)];
    k.addr[k.err_buf] = k.addr[k.err_buf] | ErrBase;
  endfunction

  function automatic txdma_pkt new_job(int unsigned p, int unsigned qi, bit want_tso, bit probe);
    txdma_pkt    k = new();
    int unsigned q = qi * NumPorts + p;
    txdma_rng    r = rng_job[p];
    k.port      = p;
    k.qid       = q;
    k.func      = q % Cfg.num_func;
    k.epoch     = q_epoch[p][qi];
    k.probe     = probe;
    k.cont      = 0;
    k.stale     = !perf && (urand(r, 0, 99) < 4);
    k.err       = !perf && !k.stale && (urand(r, 0, 99) < 5);
    k.flags     = 5'(r.next());
    k.flags[2]  = want_tso;
    k.hdr_len   = 8'(r.next());
    k.mss       = 16'(r.next());
    k.tci       = 16'(r.next());
    k.first_idx = q_idx[p][qi];
    if (perf && want_tso) begin
      k.flags   = 5'b00100;
      k.hdr_len = 8'(PerfHdr);
      k.mss     = 16'(PerfMss);
      k.addr.push_back({24'h0, 8'(p), 32'(r.next())} & ~64'h3f);
      k.len.push_back(PerfHdr);
      k.addr.push_back({24'h0, 8'(p), 32'(r.next())} & ~64'h3f);
      k.len.push_back(PerfPayload / 2);
      k.addr.push_back({24'h0, 8'(p), 32'(r.next())} & ~64'h3f);
      k.len.push_back(PerfPayload / 2);
    end else if (perf) begin
      k.addr.push_back({24'h0, 8'(p), 32'(r.next())} & ~64'h3f);
      k.len.push_back(1518);
    end else if (want_tso) begin
      int unsigned v;
      int unsigned pay;
      int unsigned nb;
      int unsigned bad;
      v         = k.flags[3] ? 4 : 0;
      k.hdr_len = 8'(urand(r, 54, 130));
      case (urand(
        r, 0, 3
      ))
        0: k.mss = 16'(urand(r, 64, 200));
        1: k.mss = 16'(urand(r, 500, 1522 - 130 - 4) | 1);  // odd
        default: k.mss = 16'(urand(r, 64, 1522 - 130 - 4));
      endcase
      case (urand(
        r, 0, 9
      ))
        0, 1, 2: pay = urand(r, 1, k.mss);
        3: pay = urand(r, 1, 16);
        4: pay = urand(r, 20000, 65536);
        default: pay = urand(r, k.mss, 6 * k.mss);
      endcase
      if (pay > 20 * k.mss && k.mss < 1000) k.mss = 16'(urand(r, 1000, 1380));
      bad = (urand(r, 0, 99) < 10) ? urand(r, 1, 5) : 0;
      case (bad)
        1: k.mss = 16'(urand(r, 0, 63));
        2: k.hdr_len = 8'(urand(r, 14, 53));
        3: k.mss = 16'(1522 - v - k.hdr_len + urand(r, 1, 100));
        4: pay = 0;
        5: pay = 262143 - k.hdr_len + urand(r, 1, 40000);
        default: ;
      endcase
      nb = urand(r, 1, 16);
      if (k.hdr_len + pay > 65535 * nb) nb = 16;
      split(r, k, k.hdr_len + pay, nb);
      if (k.err) pick_err(r, k);
    end else begin
      int unsigned nb;
      nb = (urand(r, 0, 3) == 0) ? urand(r, 1, 16) : urand(r, 1, 3);
      for (int i = 0; i < nb; i++) begin
        int unsigned l;
        case (urand(
          r, 0, 5
        ))
          0: l = (urand(r, 0, 9) == 0) ? 0 : 1;  // zero length: no read, no bytes
          1: l = urand(r, 1, 8);
          2: l = urand(r, 900, 2100);
          default: l = urand(r, 1, 400);
        endcase
        k.addr.push_back(rand_addr(r));
        k.len.push_back(l);
      end
      if (k.err) pick_err(r, k);
    end
    if (!k.stale) begin
      q_idx[p][qi] = (q_idx[p][qi] + k.addr.size()) % 65536;
    end
    return k;
  endfunction

  function automatic txdma_pkt new_cont(int unsigned p, int unsigned qi, txdma_pkt s);
    txdma_pkt k = new();
    int unsigned q = qi * NumPorts + p;
    k.port  = p;
    k.qid   = q;
    k.func  = q % Cfg.num_func;
    k.epoch = q_epoch[p][qi];
    k.cont  = 1;
    k.send  = s;
    return k;
  endfunction

  // Legal start addresses of the reads of a packet: each buffer's address, each 1 KB
  // boundary inside it and, for a large send, each segment's first payload byte.
  function automatic void add_starts(txdma_pkt k);
    int unsigned pos = 0;
    foreach (k.addr[i]) begin
      for (
        logic [63:0] ra = k.addr[i]; ra < k.addr[i] + 64'(k.len[i]); ra = (ra | 64'h3ff) + 1
      ) begin
        ar_func[ra] = k.func;
        ar_pkt[ra]  = k;
      end
    end
    if (k.is_tso() && k.probe && k.tso_ok(Cfg.max_frame_bytes)) begin
      for (int unsigned kk = 1; kk < k.nsegs(); kk++) begin
        int unsigned at = k.hdr_len + kk * k.mss;
        pos = 0;
        foreach (k.addr[i]) begin
          if (at >= pos && at < pos + k.len[i]) begin
            ar_func[k.addr[i]+64'(at-pos)] = k.func;
            ar_pkt[k.addr[i]+64'(at-pos)]  = k;
          end
          pos += k.len[i];
        end
      end
    end
  endfunction

  // Port 0's txoff stops taking data for a while; the other port must keep running.
  localparam longint StallFrom = 3000;
  localparam longint StallTo = 9000;
  int unsigned other_at_from = 0;
  int unsigned other_at_to = 0;
  function automatic bit port_stalled(int unsigned p);
    return !perf && (NumPorts > 1) && (p == 0) && (cyc >= StallFrom) && (cyc < StallTo);
  endfunction
  always @(posedge core_clk) begin
    if (NumPorts > 1 && cyc == StallFrom) other_at_from = done_count[NumPorts-1];
    if (NumPorts > 1 && cyc == StallTo) other_at_to = done_count[NumPorts-1];
  end

  // Epoch the DUT applied at cycle t (pushes take effect two cycles after they are sent).
  function automatic bit epoch_ambiguous(int unsigned p, int unsigned qi, longint t);
    return (t >= q_chg_time[p][qi] + 1) && (t <= q_chg_time[p][qi] + 3);
  endfunction

  // Queues a job may be granted on: a stopped queue only for its send in progress.
  function automatic bit q_grantable(int unsigned p, int unsigned qi);
    return (!q_stopped[p][qi] || q_seg_active[p][qi]) && !q_disabled[p][qi] && !q_wait_chg[p][qi];
  endfunction

  // No job of the queue is offered or in txdma (every meta and beat of it has come out).
  function automatic bit q_drained(int unsigned p, int unsigned qi);
    if (cur_job[p] != null && cur_job[p].qid == qi * NumPorts + p) return 0;
    foreach (exp_meta[p][i]) if (exp_meta[p][i].qid == qi * NumPorts + p) return 0;
    foreach (exp_data[p][i]) if (exp_data[p][i].qid == qi * NumPorts + p) return 0;
    return 1;
  endfunction

  // A stopped queue may now get the disable that follows its stop: at once, or once its
  // send in progress has ended and every job of the queue has come out of txdma.
  function automatic bit stop_may_end(int unsigned p, int unsigned qi);
    return !q_stop_wait[p][qi] || (!q_seg_active[p][qi] && !q_wait_chg[p][qi] && q_drained(p, qi));
  endfunction

  // Every generated job has left, and no large send waits for more grants.
  function automatic bit port_finished(int unsigned p);
    if (cur_job[p] != null || in_flight[p] != 0) return 0;
    for (int i = 0; i < QPerPort; i++) begin
      if (q_seg_active[p][i] || q_wait_chg[p][i]) return 0;
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------------------- main loop
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    perf = Perf || $test$plusargs("perf");
    for (int p = 0; p < NumPorts; p++) begin
      rng_job[p]  = new(seed, 2 * p);
      rng_sb[p]   = new(seed, 2 * p + 1);
      rng_cred[p] = new(seed, 16 + p);
    end
    rng_qcfg   = new(seed, 32);
    rng_dfetch = new(seed, 33);
    rng_mem    = new(seed, 34);
    rng_qerr   = new(seed, 35);
    for (int p = 0; p < NumPorts; p++) rng_fail[p] = new(seed, 40 + p);
    jobs_per_port = perf ? 400 : 600;
    if ($value$plusargs("jobs=%d", jobs_per_port)) begin
    end
    lat_min = perf ? 500 : 4;
    lat_max = perf ? 500 : 80;
    bp_pct  = perf ? 0 : 25;
    tag_out = '0;
    for (int p = 0; p < NumPorts; p++) begin
      gen_count[p]  = 0;
      job_count[p]  = 0;
      done_count[p] = 0;
      in_flight[p]  = 0;
      cred_pend[p]  = 0;
      next_seq[p]   = 0;
      cur_job[p]    = null;
      cur_pos[p]    = 0;
      meta_seen[p]  = 0;
      first_done[p] = 0;
      last_done[p]  = 0;
      credits[p]    = Cfg.tso_ctx;
      cont_after[p] = 0;
      free_allow[p] = 0;
      for (int q = 0; q < QPerPort; q++) begin
        q_epoch[p][q]      = 0;
        q_prev_epoch[p][q] = 0;
        q_stopped[p][q]    = 0;
        q_stop_bump[p][q]  = 0;
        q_stop_wait[p][q]  = 0;
        q_disabled[p][q]   = 0;
        q_chg_time[p][q]   = -100;
        q_ep_time[p][q]    = -100;
        q_held[p][q]       = 0;
        q_prev_held[p][q]  = 0;
        q_idx[p][q]        = 0;
        q_wait_chg[p][q]   = 0;
        q_seg_active[p][q] = 0;
        q_send[p][q]       = null;
        q_free_time[p][q]  = -100;
      end
    end
    rsp_pkt = null;
    $display("txdma test: CfgSel=%0d seed=%0d perf=%0d jobs/port=%0d", CfgSel, seed, perf,
             jobs_per_port);
    repeat (5) @(posedge core_clk);
    core_rst_n <= 1'b1;
  end

  initial begin
    for (int p = 0; p < NumPorts; p++) begin
      job_valid[p]  = 1'b0;
      meta_ready[p] = 1'b0;
      d_ready[p]    = 1'b0;
    end
    qcfg_valid = 1'b0;
    dreq_ready = 1'b0;
    drsp_valid = 1'b0;
    ar_ready   = 1'b0;
    r_valid    = 1'b0;
    qerr_ready = 1'b0;
  end

  // Grant to first payload AR of the first job, from idle; the same for the large send of
  // the throughput phase (the port is idle when it is granted).
  longint t_job = -1;
  longint t_req = -1;
  longint t_rsp = -1;
  longint t_ar = -1;
  always @(posedge core_clk) begin
    if (core_rst_n) begin
      if (t_job < 0 && job_valid[0] && job_ready[0]) t_job = longint'(cyc);
      if (t_req < 0 && dreq_valid && dreq_ready) t_req = longint'(cyc);
      if (t_rsp < 0 && drsp_valid) t_rsp = longint'(cyc);
      if (t_ar < 0 && ar_valid) t_ar = longint'(cyc);
      if (tso_phase && t_send_job >= 0 && t_send_ar < 0 && ar_valid &&
          ar.addr == perf_send.addr[0]) begin
        t_send_ar = longint'(cyc);
      end
    end
  end

  // +trace: the handshakes of every cycle, sampled at the falling edge (between the rising
  // edges, so the trace takes no part in their order), to compare two builds cycle by cycle.
  bit trace_on;
  initial trace_on = $test$plusargs("trace");
  always @(negedge core_clk) begin
    if (trace_on && core_rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (job_valid[p]) begin
          $display("T %0d job p%0d q%0d seq%0d probe%0d cont%0d rdy%0d ph%0d", cyc, p, job[p].qid,
                   job[p].seq, job[p].probe, job[p].cont, job_ready[p], tso_phase);
        end
      end
      if (dreq_valid) $display("T %0d dreq q%0d rdy%0d", cyc, dreq.qid, dreq_ready);
      if (qcfg_valid) $display("T %0d qcfg q%0d op%0d ep%0d", cyc, qcfg.qid, qcfg.op, qcfg.epoch);
      for (int p = 0; p < NumPorts; p++) begin
        if (chg_valid[p]) begin
          $display("T %0d chg p%0d q%0d bytes%0d hold%0d more%0d rel%0d", cyc, p, chg[p].qid,
                   chg[p].bytes, chg[p].hold, chg[p].seg_more, chg[p].ctx_rel);
        end
        if (ctx_free[p]) $display("T %0d ctx_free p%0d", cyc, p);
        if (meta_valid[p] && meta_ready[p]) begin
          $display("T %0d meta p%0d q%0d seq%0d ep%0d flush%0d seg%0d", cyc, p, meta[p].qid,
                   meta[p].seq, meta[p].epoch, meta[p].flush, meta[p].seg);
        end
      end
      if (drsp_valid) $display("T %0d drsp idx%0d last%0d", cyc, drsp.idx, drsp.last);
      if (ar_valid) begin
        $display("T %0d ar %h len%0d tag%0d rdy%0d", cyc, ar.addr, ar.len, ar.tag, ar_ready);
      end
    end
  end

  // Watchdog
  always @(posedge core_clk) begin
    cyc <= cyc + 1;
    if (cyc > 600000) begin
      for (int p = 0; p < NumPorts; p++) begin
        $display("port %0d: new %0d jobs %0d done %0d in flight %0d meta %0d data %0d rd %0d", p,
                 gen_count[p], job_count[p], done_count[p], in_flight[p], exp_meta[p].size(),
                 exp_data[p].size(), rd_q.size());
      end
      fail("watchdog: traffic did not complete");
    end
  end

  // ---------------------------------------------------------------------------- scheduler
  // Per port: one job offered at a time, within the port's job credits. A queue waiting for
  // a probe or continuation charge is not granted; a queue with a send in progress gets a
  // continuation; a new packet is a probe when a context credit is free (always for a large
  // send). Now and then a continuation is granted to a queue without a send (stale) or a
  // large send without a probe (refused).
  for (genvar gp = 0; gp < NumPorts; gp++) begin : g_jobs
    always @(posedge core_clk) begin
      if (core_rst_n) begin
        if (job_valid[gp] && job_ready[gp]) begin
          txdma_pkt j;
          j = cur_job[gp];
          if (!j.cont) accepted.push_back(j);
          exp_meta[gp].push_back(j);
          exp_chg[gp].push_back(j);
          in_flight[gp]++;
          job_count[gp]++;
          if (tso_phase && j.probe) t_send_job = longint'(cyc);
          cur_job[gp] = null;
          job_valid[gp] <= 1'b0;
        end
        if ((cur_job[gp] == null) && (in_flight[gp] + cred_pend[gp] + 1 < Cfg.tx_jobs_port) && (perf || urand(
            rng_job[gp], 0, 99
          ) < 60)) begin
          int unsigned cand[$];
          int unsigned qi;
          txdma_pkt    j;
          j = null;
          cand.delete();
          for (int i = 0; i < QPerPort; i++) if (q_grantable(gp, i)) cand.push_back(i);
          if (cand.size() != 0) begin
            qi = cand[urand(rng_job[gp], 0, cand.size()-1)];
            if (q_seg_active[gp][qi]) begin
              if (!perf || longint'(cyc) >= cont_after[gp]) j = new_cont(gp, qi, q_send[gp][qi]);
            end else if (!perf && gen_count[gp] < jobs_per_port && urand(
                rng_job[gp], 0, 99
              ) == 0) begin
              j = new_cont(gp, qi, null);
            end else if (perf && tso_phase && gp == 0 && perf_send == null) begin
              j         = new_job(gp, qi, 1'b1, 1'b1);
              perf_send = j;
              credits[gp]--;
            end else if (perf && tso_phase && gp == 1 && gen2 < Phase2Pkts) begin
              j = new_job(gp, qi, 1'b0, 1'b0);
              gen2++;
            end else if (gen_count[gp] < jobs_per_port && !tso_phase) begin
              bit tso;
              bit probe;
              tso   = !perf && (urand(rng_job[gp], 0, 99) < 30) && (credits[gp] > 0);
              probe = tso || (!perf && urand(rng_job[gp], 0, 99) < 25 && credits[gp] > 0);
              if (!perf && !tso && !probe && urand(rng_job[gp], 0, 99) == 0) tso = 1;
              j = new_job(gp, qi, tso, probe);
              if (probe) credits[gp]--;
              gen_count[gp]++;
            end
          end
          if (j != null) begin
            j.seq        = next_seq[gp];
            next_seq[gp] = (next_seq[gp] + 1) % 256;
            cur_job[gp]  = j;
            j.grant_at   = longint'(cyc);
            if (j.probe || j.cont) q_wait_chg[gp][j.qid/NumPorts] = 1;
            // The continuation of a send's last segment (port 0 only: port 1 must keep
            // running while port 0 is stalled).
            if (!perf && gp == 0 && j.cont && j.send != null &&
                j.send.next_k + 1 == j.send.nsegs() && race_due[gp][j.qid/NumPorts] == 0) begin
              race_due[gp][j.qid/NumPorts] = longint'(cyc) + longint'(n_race_arm % 24);
              n_race_arm++;
            end
            job_valid[gp] <= 1'b1;
            job[gp].qid   <= QID_W'(j.qid);
            job[gp].func  <= FUNC_W'(j.func);
            job[gp].epoch <= EPOCH_W'(j.epoch);
            job[gp].seq   <= JOB_SEQ_W'(j.seq);
            job[gp].probe <= j.probe;
            job[gp].cont  <= j.cont;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------- queue ops
  // qm model: an error report stops the queue; random disables, scrubs and error stops (as
  // qm stops a queue for another unit's error) under traffic, and error stops aimed at a
  // live send between its segments or at a probe collecting its descriptors. A stop ends no
  // work already taken (interface page, "Queue configuration push"): the send in progress
  // keeps its continuations and its context. A disable or scrub ends the queue's large send;
  // a stopped queue is disabled (at random, or once its send has ended) and every disabled
  // queue enabled again later.
  int unsigned qcfg_gap = 0;
  int unsigned stop_q[$];
  // Stopped by the model's qm for another unit's error: txdma's own error reports of the
  // queue may then be absorbed (qm records a queue's first error), until the disable.
  bit q_stop_ext[NumPorts][QPerPort];
  int unsigned aim_p;
  int unsigned aim_qi;

  // A due aimed disable of a queue that is not disabled and may be disabled now (others are
  // dropped).
  function automatic bit race_pick(output int unsigned rp, output int unsigned rqi);
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < QPerPort; i++) begin
        if (race_due[p][i] != 0 && longint'(cyc) >= race_due[p][i]) begin
          if (q_disabled[p][i] || (q_stopped[p][i] && q_stop_wait[p][i])) begin
            race_due[p][i] = 0;
          end else begin
            rp  = p;
            rqi = i;
            return 1;
          end
        end
      end
    end
    return 0;
  endfunction

  function automatic bit race_pending();
    int unsigned p;
    int unsigned qi;
    return race_pick(p, qi);
  endfunction

  always @(posedge core_clk) begin
    if (core_rst_n && u_dut.u_jobs.u_ctx.qcfg_free && u_dut.u_jobs.u_ctx.cut_en &&
        u_dut.u_jobs.u_ctx.cut_last &&
        (u_dut.u_jobs.u_ctx.qcfg_s0_port == PORT_W'(u_dut.u_jobs.u_ctx.rd_port)) &&
        (u_dut.u_jobs.u_ctx.ctx_f[u_dut.u_jobs.u_ctx.rd_port][u_dut.u_jobs.u_ctx.rd_ctx].qid ==
         u_dut.u_jobs.u_ctx.qcfg_s0_qid))
      n_race_hit++;
  end

  // A disable or scrub (end_op) of a queue whose send has a payload error waiting for the
  // send's last job: the error may be reported now (transmit DMA reader page, "Errors": the
  // report is due at the operation once the failing segment was walked; not when the
  // operation caught that segment's walk, where its frame ends with flush). That send may
  // be an earlier one than the queue's current send: its end cut, its end's meta not yet
  // out. The live send's context is freed, with one ctx_free pulse at most.
  txdma_pkt rep_sends[$];  // sends whose payload error report waits for their last job
  task automatic free_push(int unsigned p, int unsigned qi, bit end_op);
    for (int i = rep_sends.size() - 1; i >= 0; i--) begin
      if (!rep_sends[i].rep_pending) begin
        rep_sends.delete(i);
      end else if (end_op && rep_sends[i].qid == qi * NumPorts + p) begin
        ebt_qerr_t e;
        e.rx    = 1'b0;
        e.qid   = QID_W'(qi * NumPorts + p);
        e.cause = QERR_PAY_RD;
        e.idx   = RING_IDX_W'(rep_sends[i].first_idx);
        opt_qerr.push_back(e);
      end
    end
    q_seg_active[p][qi] = 0;
    q_free_time[p][qi]  = longint'(cyc);
    if (q_send[p][qi] != null && q_send[p][qi].alive) begin
      q_send[p][qi].freed    = 1;
      q_send[p][qi].freed_at = longint'(cyc);
      q_send[p][qi].alive    = 0;
      free_allow[p]++;
    end
  endtask

  // An error stop of a queue: its push carries the next epoch; txdma keeps the queue's.
  task automatic push_stop(int unsigned p, int unsigned qi, bit wait_end, bit ext);
    q_stopped[p][qi]   = 1;
    q_stop_bump[p][qi] = 1;
    q_stop_wait[p][qi] = wait_end;
    q_stop_ext[p][qi]  = ext;
    n_stops++;
    qcfg_valid <= 1'b1;
    qcfg       <= '0;
    qcfg.op    <= QOP_STOP;
    qcfg.qid   <= QID_W'(qi * NumPorts + p);
    qcfg.epoch <= EPOCH_W'(q_epoch[p][qi] + 1);
    qcfg.port  <= PORT_W'(p);
    qcfg_gap = 8;
  endtask

  // A disable or scrub; the disable after a stop takes the epoch after the stop's.
  task automatic push_end(int unsigned p, int unsigned qi, ebt_qop_e op);
    q_prev_epoch[p][qi] = q_epoch[p][qi];
    q_prev_held[p][qi]  = q_held[p][qi];
    q_chg_time[p][qi]   = longint'(cyc);
    q_ep_time[p][qi]    = longint'(cyc);
    q_epoch[p][qi]      = (q_epoch[p][qi] + 1 + 32'(q_stop_bump[p][qi])) % 16;
    q_stopped[p][qi]    = 0;
    q_stop_bump[p][qi]  = 0;
    q_stop_wait[p][qi]  = 0;
    q_stop_ext[p][qi]   = 0;
    q_disabled[p][qi]   = 1;
    free_push(p, qi, 1'b1);
    qcfg_valid <= 1'b1;
    qcfg       <= '0;
    qcfg.op    <= op;
    qcfg.qid   <= QID_W'(qi * NumPorts + p);
    qcfg.epoch <= EPOCH_W'(q_epoch[p][qi]);
    qcfg.port  <= PORT_W'(p);
    qcfg_gap = 8;
  endtask

  // A queue running normally: neither stopped, disabled nor held by an error.
  function automatic bit q_running(int unsigned p, int unsigned qi);
    return !q_stopped[p][qi] && !q_disabled[p][qi] && !q_held[p][qi];
  endfunction

  // Aim: a live send with no failure coming, its queue running.
  function automatic bit aim_live(output int unsigned ap, output int unsigned aqi);
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < QPerPort; i++) begin
        txdma_pkt s;
        bit       ok;
        s  = q_send[p][i];
        ok = q_seg_active[p][i] && q_running(p, i) && s != null;
        if (ok && s.alive && !s.err && !s.may_end && !s.stop_probe && s.epoch == q_epoch[p][i]) begin
          ap  = p;
          aqi = i;
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // Aim: a probe of a large send of several segments (no read error in it) whose
  // descriptors are being returned, else one waiting for them, its queue running.
  function automatic txdma_pkt aim_probe();
    txdma_pkt c[$];
    if (rsp_pkt != null) c.push_back(rsp_pkt);
    foreach (fetch_q[i]) c.push_back(fetch_q[i]);
    foreach (accepted[i]) c.push_back(accepted[i]);
    foreach (c[i]) begin
      txdma_pkt    k;
      int unsigned qi;
      bit          send;
      k    = c[i];
      qi   = k.qid / NumPorts;
      send = k.probe && k.is_tso() && k.tso_ok(Cfg.max_frame_bytes) && k.nsegs() > 1;
      if (send && !k.stale && !k.err && q_running(k.port, qi) && k.epoch == q_epoch[k.port][qi])
        return k;
    end
    return null;
  endfunction

  // Aimed stops are due now: each kind AimMax times at most, at random moments, none while
  // port 0 is stalled (port 1's rate is measured then).
  txdma_pkt aim_k;
  function automatic bit aim_window();
    return !perf && !(longint'(cyc) >= StallFrom - 1000 && longint'(cyc) < StallTo);
  endfunction

  function automatic bit aim_live_due();
    if (!aim_window() || n_aim_live >= AimMax || urand(rng_qcfg, 0, 99) >= 2) return 0;
    return aim_live(aim_p, aim_qi);
  endfunction

  function automatic bit aim_probe_due();
    if (!aim_window() || n_aim_probe >= AimMax) return 0;
    aim_k = aim_probe();
    return aim_k != null && urand(rng_qcfg, 0, 3) == 0;
  endfunction

  // A stopped queue whose disable may come now (its send has ended, or the stop does not
  // wait for it) gets it soon, so that it is enabled again about as often as before.
  function automatic bit stop_end_due(output int unsigned ep, output int unsigned eqi);
    if (perf || urand(rng_qcfg, 0, 99) >= 2) return 0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < QPerPort; i++) begin
        if (q_stopped[p][i] && stop_may_end(p, i)) begin
          ep  = p;
          eqi = i;
          return 1;
        end
      end
    end
    return 0;
  endfunction

  always @(posedge core_clk) begin
    qcfg_valid <= 1'b0;
    if (qcfg_gap != 0) qcfg_gap--;
    if (core_rst_n && qcfg_gap == 0 && stop_q.size() != 0) begin
      int unsigned q;
      int unsigned p;
      int unsigned qi;
      q  = stop_q.pop_front();
      p  = q % NumPorts;
      qi = q / NumPorts;
      // qm stops a queue once; a late report of a disabled queue stops nothing.
      if (!q_stopped[p][qi] && !q_disabled[p][qi]) push_stop(p, qi, urand(rng_qcfg, 0, 1), 1'b0);
    end else if (core_rst_n && !perf && qcfg_gap == 0 && race_pending()) begin
      int unsigned p;
      int unsigned qi;
      void'(race_pick(p, qi));
      race_due[p][qi] = 0;
      push_end(p, qi, QOP_DISABLE);
    end else if (core_rst_n && qcfg_gap == 0 && stop_end_due(aim_p, aim_qi)) begin
      push_end(aim_p, aim_qi, QOP_DISABLE);
    end else if (core_rst_n && qcfg_gap == 0 && aim_live_due()) begin
      q_send[aim_p][aim_qi].stop_live = 1;
      n_aim_live++;
      push_stop(aim_p, aim_qi, 1'b1, 1'b1);
    end else if (core_rst_n && qcfg_gap == 0 && aim_probe_due()) begin
      aim_k.stop_probe = 1;
      n_aim_probe++;
      push_stop(aim_k.port, aim_k.qid / NumPorts, 1'b1, 1'b1);
    end else if (core_rst_n && !perf && qcfg_gap == 0 && urand(rng_qcfg, 0, 999) < 3) begin
      int unsigned p;
      int unsigned qi;
      int unsigned r;
      p  = urand(rng_qcfg, 0, NumPorts - 1);
      qi = urand(rng_qcfg, 0, QPerPort - 1);
      for (int i = 0; i < QPerPort; i++) begin
        if ((q_stopped[p][i] && stop_may_end(p, i)) || q_disabled[p][i]) qi = i;
      end
      r = urand(rng_qcfg, 0, 19);
      if (q_stopped[p][qi]) begin
        // The disable that must follow a stop ends what is left; not before the end of the
        // queue's send when the stop waits for it.
        if (stop_may_end(p, qi)) push_end(p, qi, QOP_DISABLE);
      end else if (q_disabled[p][qi]) begin
        q_prev_epoch[p][qi] = q_epoch[p][qi];
        q_prev_held[p][qi]  = q_held[p][qi];
        q_chg_time[p][qi]   = longint'(cyc);
        q_ep_time[p][qi]    = longint'(cyc);
        q_disabled[p][qi]   = 0;
        q_held[p][qi]       = 0;
        qcfg_valid <= 1'b1;
        qcfg       <= '0;
        qcfg.op    <= QOP_ENABLE;
        qcfg.qid   <= QID_W'(qi * NumPorts + p);
        qcfg.epoch <= EPOCH_W'(q_epoch[p][qi]);
        qcfg.port  <= PORT_W'(p);
        qcfg_gap = 8;
      end else if (r < 4) begin
        n_stop_ext++;
        push_stop(p, qi, urand(rng_qcfg, 0, 1), 1'b1);
      end else begin
        push_end(p, qi, (r < 6) ? QOP_SCRUB : QOP_DISABLE);
      end
    end
  end

  // ---------------------------------------------------------------------------- dfetch
  always @(posedge core_clk) begin
    dreq_ready <= perf || (urand(rng_dfetch, 0, 99) >= bp_pct);
    drsp_valid <= 1'b0;
    if (core_rst_n) begin
      if (dreq_valid && dreq_ready) begin
        txdma_pkt k;
        if (accepted.size() == 0) fail("descriptor request without an accepted packet job");
        k = accepted.pop_front();
        if (dreq.qid != QID_W'(k.qid) || dreq.epoch != EPOCH_W'(k.epoch)) begin
          fail($sformatf(
               "descriptor request qid %0d epoch %0d, expected %0d %0d",
               dreq.qid,
               dreq.epoch,
               k.qid,
               k.epoch
               ));
        end
        fetch_q.push_back(k);
      end
      if (rsp_pkt == null && fetch_q.size() != 0) begin
        rsp_pkt  = fetch_q.pop_front();
        rsp_i    = 0;
        rsp_wait = perf ? 2 : urand(rng_dfetch, 1, 6);
        if (!rsp_pkt.stale) add_starts(rsp_pkt);
      end
      if (rsp_pkt != null) begin
        if (rsp_wait != 0) begin
          rsp_wait--;
        end else begin
          ebt_tx_desc_rsp_t r;
          r = '0;
          if (rsp_pkt.stale) begin
            r.stale = 1'b1;
            r.last  = 1'b1;
            r.idx   = 16'(rsp_pkt.first_idx);
            rsp_pkt = null;
          end else begin
            r.desc.addr = rsp_pkt.addr[rsp_i];
            r.desc.len  = 16'(rsp_pkt.len[rsp_i]);
            r.desc.eop  = (rsp_i == rsp_pkt.addr.size() - 1);
            if (rsp_i == 0) begin
              {r.desc.vlan_ins, r.desc.tso, r.desc.l4_csum, r.desc.ip_csum} = rsp_pkt.flags[3:0];
              r.desc.hdr_len                                                = rsp_pkt.hdr_len;
              r.desc.mss                                                    = rsp_pkt.mss;
              r.desc.vlan_tci                                               = rsp_pkt.tci;
            end else begin
              // Offload fields of later descriptors must be ignored.
              {r.desc.vlan_ins, r.desc.tso, r.desc.l4_csum, r.desc.ip_csum} = 4'(rng_dfetch.next());
              r.desc.mss = 16'(rng_dfetch.next());
              r.desc.hdr_len = 8'(rng_dfetch.next());
            end
            r.idx  = 16'((rsp_pkt.first_idx + rsp_i) % 65536);
            r.last = r.desc.eop;
            rsp_i++;
            if (r.last) rsp_pkt = null;
          end
          drsp_valid <= 1'b1;
          drsp       <= r;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------- txoff reports
  // The txoff model reports a quarter of the first segments that do not end their send as
  // failed (its header check), 0 to 40 cycles after their last beat; one in ten reports
  // names a job number that is not the send's (a send whose context was reused): it must
  // end nothing.
  txdma_pkt notice_q[NumPorts][$];
  longint notice_at[NumPorts][$];
  bit notice_bogus[NumPorts][$];

  for (genvar gp = 0; gp < NumPorts; gp++) begin : g_fail
    always @(posedge core_clk) begin
      fail_valid[gp] <= 1'b0;
      if (core_rst_n && notice_q[gp].size() != 0 && longint'(cyc) >= notice_at[gp][0]) begin
        txdma_pkt s;
        bit       bogus;
        s     = notice_q[gp].pop_front();
        bogus = notice_bogus[gp].pop_front();
        void'(notice_at[gp].pop_front());
        fail_valid[gp] <= 1'b1;
        fail_d[gp].ctx <= TSO_CTX_W'(s.ctx);
        fail_d[gp].seq <= bogus ? JOB_SEQ_W'(s.seq + 128) : JOB_SEQ_W'(s.seq);
        if (bogus || !s.alive) begin
          n_stray++;
        end else begin
          n_notice++;
          s.may_end     = 1;
          s.must_end    = 1;
          s.must_end_at = longint'(cyc) + 6;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------- memory
  always @(posedge core_clk) begin
    ar_ready <= perf || (urand(rng_mem, 0, 99) >= bp_pct);
    r_valid  <= 1'b0;
    if (core_rst_n) begin
      if (ar_valid && ar_ready) begin
        rd_t                rd;
        logic        [63:0] end_a;
        int unsigned        bytes;
        rd.tag      = ar.tag;
        rd.addr     = ar.addr;
        rd.beats    = int'(ar.len) + 1;
        rd.sent     = 0;
        rd.ready_at = longint'(cyc) + longint'(urand(rng_mem, lat_min, lat_max));
        rd.err      = (ar.addr & ErrBase) != 0;
        end_a       = (ar.addr & ~64'(KeepW - 1)) + 64'(rd.beats * KeepW) - 1;
        bytes       = int'(end_a - ar.addr) + 1;
        if (tag_out[ar.tag]) fail($sformatf("AR tag %0d already outstanding", ar.tag));
        if ((ar.addr >> 12) != (end_a >> 12)) fail("AR crosses a 4 KB boundary");
        if ((ar.addr >> 10) != (end_a >> 10)) fail("AR crosses a 1 KB boundary");
        if (bytes > 1024 + KeepW) fail("AR longer than 1 KB");
        if (!ar_func.exists(ar.addr)) begin
          fail($sformatf("AR address %h is not a legal read start", ar.addr));
        end
        if (ar.func != FUNC_W'(ar_func[ar.addr])) begin
          fail($sformatf("AR func %0d, expected %0d", ar.func, ar_func[ar.addr]));
        end
        tag_out[ar.tag] = 1'b1;
        tag_fn[ar.tag]  = ar.func;
        tag_pkt[ar.tag] = ar_pkt.exists(ar.addr) ? ar_pkt[ar.addr] : null;
        if (tag_pkt[ar.tag] != null) begin
          if (tag_pkt[ar.tag].ended) begin
            fail($sformatf("AR %h of a large send after its last job", ar.addr));
          end
          tag_pkt[ar.tag].rd_out++;
        end
        rd_q.push_back(rd);
        if (rd_q.size() > Cfg.tx_rd_outst) fail("more reads outstanding than tx_rd_outst");
        if (rd_q.size() > max_outst) max_outst = rd_q.size();
      end
      begin
        int unsigned cand[$];
        cand.delete();
        foreach (rd_q[i]) begin
          if (rd_q[i].ready_at <= longint'(cyc)) cand.push_back(i);
        end
        if (cand.size() != 0 && (perf || urand(rng_mem, 0, 99) < 85)) begin
          int unsigned i;
          logic [63:0] ba;
          logic [DataW-1:0] d;
          i  = perf ? cand[0] : cand[urand(rng_mem, 0, cand.size()-1)];
          ba = (rd_q[i].addr & ~64'(KeepW - 1)) + 64'(rd_q[i].sent * KeepW);
          for (int b = 0; b < KeepW; b++) d[8*b+:8] = mem_byte(ba + 64'(b));
          // A read outstanding is its function's transmit work (reset drain).
          if (!fm_busy[tag_fn[rd_q[i].tag][$clog2(Cfg.num_func)-1:0]]) begin
            fail($sformatf(
                 "function %0d: read outstanding, transmit busy clear", tag_fn[rd_q[i].tag]));
          end
          r_valid <= 1'b1;
          r_data <= d;
          r_info.tag <= AXI_TAG_W'(rd_q[i].tag);
          r_info.resp <= (rd_q[i].err && rd_q[i].sent == rd_q[i].beats / 2) ?
                         AXI_RESP_SLVERR : AXI_RESP_OKAY;
          r_info.last <= (rd_q[i].sent + 1 == rd_q[i].beats);
          rd_q[i].sent++;
          if (rd_q[i].sent == rd_q[i].beats) begin
            tag_out[rd_q[i].tag] = 1'b0;
            if (tag_pkt[rd_q[i].tag] != null) tag_pkt[rd_q[i].tag].rd_out--;
            rd_q.delete(i);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------- charges
  // Exactly one per job in job order. A continuation's outcome (segment k or stale) and a
  // probe's (first segment or dropped by a queue operation since its grant) are decided by
  // the DUT within the limits the specification allows, and recorded for the meta check.
  function automatic int unsigned sat_total(txdma_pkt k);
    return (k.total() > 262143) ? 262143 : k.total();
  endfunction

  task automatic check_charge(int unsigned p, txdma_pkt j, ebt_tx_charge_t c);
    int unsigned qi = j.qid / NumPorts;
    int unsigned e_bytes;
    bit e_hold;
    bit e_more;
    bit e_rel;
    e_hold   = j.probe || j.cont;
    e_more   = 0;
    e_rel    = j.probe;
    j.chg_at = longint'(cyc);
    if (c.qid != QID_W'(j.qid) || c.func != FUNC_W'(j.func)) begin
      fail($sformatf(
           "port %0d charge qid %0d func %0d, expected %0d %0d", p, c.qid, c.func, j.qid, j.func));
    end
    if (j.cont) begin
      txdma_pkt s = j.send;
      bit got_stale = (c.bytes == 0) && !c.seg_more && !c.ctx_rel;
      bit got_end = (c.bytes == 0) && !c.seg_more && c.ctx_rel;
      if (got_end) begin
        // The end of a failed send: nothing cut, the context freed.
        // (A queue operation sent in the last cycles frees the context only after this cut.)
        if (s == null || !s.may_end || (!s.alive && !(s.freed && longint'(cyc) <= s.freed_at + 6)))
          fail($sformatf(
               "port %0d q %0d: a send ended that has not failed (%0d %0d %0d)",
               p,
               j.qid,
               s == null,
               (s == null) ? 0 : s.may_end,
               (s == null) ? 0 : s.alive
               ));
        j.cut_end = 1;
        s.alive   = 0;
        n_end_cut++;
        e_bytes = 0;
        e_rel   = 1;
      end else if (got_stale) begin
        if (s != null && !s.freed)
          fail($sformatf("port %0d q %0d: stale cut of a live send", p, j.qid));
        j.cut_stale = 1;
        n_stale_cont++;
        e_bytes = 0;
        e_rel   = 0;
      end else begin
        int unsigned pay;
        if (s == null)
          fail($sformatf("port %0d q %0d: continuation without a send was cut", p, j.qid));
        if (s.freed && longint'(cyc) > s.freed_at + 6) begin
          fail($sformatf(
               "port %0d q %0d: cut %0d cycles after its context was freed",
               p,
               j.qid,
               longint'(cyc) - s.freed_at
               ));
        end
        if (s.must_end && longint'(cyc) >= s.must_end_at) begin
          fail($sformatf("port %0d q %0d: segment %0d cut after its send failed", p, j.qid, s.next_k
               ));
        end
        j.k = s.next_k;
        s.next_k++;
        begin
          int unsigned f;
          int unsigned t;
          s.seg_range(j.k, f, t);
          if (s.range_err(f, t)) s.may_end = 1;
        end
        pay = s.payload() - j.k * s.mss;
        if (pay > s.mss) pay = s.mss;
        e_bytes = s.hdr_len + pay;
        e_more  = (j.k + 1 < s.nsegs());
        e_rel   = !e_more;
        if (!e_more) s.alive = 0;
      end
    end else if (j.probe && !j.stale && j.is_tso() && j.tso_ok(Cfg.max_frame_bytes)) begin
      bit single = (j.payload() <= j.mss);
      n_sends++;
      if (c.bytes == 0 && c.ctx_rel && !c.seg_more) begin
        if (q_free_time[p][qi] < j.grant_at - 2) begin
          fail($sformatf("port %0d q %0d: large send dropped without a queue operation", p, j.qid));
        end
        j.killed = 1;
        n_killed++;
        e_bytes = 0;
      end else begin
        // A queue operation after the grant, in force before the send's end was decided
        // (the charge follows that decision by one cycle, a push takes two to apply), must
        // have dropped the send: no one would free its context later.
        if (q_free_time[p][qi] >= j.grant_at && longint'(cyc) >= q_free_time[p][qi] + 4) begin
          fail($sformatf("port %0d q %0d: large send not dropped after a queue operation", p, j.qid
               ));
        end
        j.k      = 0;
        j.next_k = 1;
        j.alive  = !single;
        begin
          int unsigned f;
          int unsigned t;
          j.seg_range(0, f, t);
          if (j.range_err(f, t)) j.may_end = 1;
        end
        e_bytes = single ? j.total() : j.hdr_len + j.mss;
        e_more  = !single;
        e_rel   = single;
        // A queue operation after the grant frees the context once the send is live.
        if (j.alive && q_free_time[p][qi] >= j.grant_at - 2) begin
          j.freed    = 1;
          j.freed_at = q_free_time[p][qi];
          j.alive    = 0;
          free_allow[p]++;
        end
        if (e_more) q_send[p][qi] = j;
      end
    end else begin
      e_bytes = j.stale ? 0 : sat_total(j);
    end
    if (c.bytes != PKT_LEN_W'(e_bytes) || c.hold != e_hold || c.seg_more != e_more ||
        c.ctx_rel != e_rel) begin
      $display("job: probe %0d cont %0d stale %0d flags %b hdr %0d mss %0d total %0d bufs %p",
               j.probe, j.cont, j.stale, j.flags, j.hdr_len, j.mss, j.total(), j.len);
      if (j.send != null) begin
        $display("send: k %0d flags %b hdr %0d mss %0d total %0d bufs %p seq %0d", j.k,
                 j.send.flags, j.send.hdr_len, j.send.mss, j.send.total(), j.send.len, j.send.seq);
      end
      fail({
           $sformatf(
             "port %0d seq %0d q %0d charge bytes %0d hold %0d more %0d rel %0d,",
             p,
             j.seq,
             j.qid,
             c.bytes,
             c.hold,
             c.seg_more,
             c.ctx_rel
           ),
           $sformatf(" expected %0d %0d %0d %0d", e_bytes, e_hold, e_more, e_rel)
           });
    end
    // Scheduler model: the charge ends the hold and sets or clears the send state.
    if (e_hold) q_wait_chg[p][qi] = 0;
    if (e_hold) q_seg_active[p][qi] = c.seg_more;
    if (c.seg_more && perf) cont_after[p] = longint'(cyc) + 4;
    if (c.ctx_rel) credits[p]++;
    if (credits[p] > int'(Cfg.tso_ctx))
      fail($sformatf("port %0d: context credit returned twice", p));
  endtask

  for (genvar gp = 0; gp < NumPorts; gp++) begin : g_chg
    always @(posedge core_clk) begin
      if (core_rst_n && chg_valid[gp]) begin
        if (exp_chg[gp].size() == 0) fail("unexpected charge");
        check_charge(gp, exp_chg[gp].pop_front(), chg[gp]);
      end
      if (core_rst_n && ctx_free[gp]) begin
        credits[gp]++;
        n_ctx_free++;
        if (credits[gp] > int'(Cfg.tso_ctx)) fail($sformatf("port %0d: context freed twice", gp));
        // Only a disable or scrub of a live send's queue frees its context by a pulse.
        if (free_allow[gp] == 0) begin
          fail($sformatf("port %0d: ctx_free without a disable or scrub of a live send", gp));
        end
        free_allow[gp]--;
      end
    end
  end

  // ---------------------------------------------------------------------------- meta, data
  // The job is a segment of a large send (its charge has settled its outcome).
  function automatic bit is_seg_job(txdma_pkt k);
    if (k.cont) return !k.cut_stale && !k.cut_end;
    return k.probe && !k.stale && !k.killed && k.is_tso() && k.tso_ok(Cfg.max_frame_bytes);
  endfunction

  // Expected meta fields of a job whose outcome the charge has settled. The drain's own
  // flush (epoch changed, earlier error of the queue) is predicted as for packets.
  task automatic check_meta(int unsigned p, txdma_pkt k, ebt_tx_meta_t m);
    int unsigned qi = k.qid / NumPorts;
    txdma_pkt    s;  // the send (or the packet)
    bit          forced;  // flushed whatever the queue state
    bit          want_flush;
    int unsigned ep_now;
    bit          held_now;
    bit          ambig;
    bit          is_seg;
    bit          bad;
    int unsigned from;
    int unsigned to;
    int unsigned lane;
    int unsigned e_len;
    meta_seen[p] = 1'b0;
    s            = k.cont ? k.send : k;
    if (m.qid != QID_W'(k.qid) || m.func != FUNC_W'(k.func) || m.epoch != EPOCH_W'(k.epoch) ||
        m.seq != JOB_SEQ_W'(k.seq)) begin
      fail(
        $sformatf(
        "port %0d meta job fields qid %0d seq %0d, expected %0d %0d", p, m.qid, m.seq, k.qid, k.seq
        ));
    end
    forced = k.cont ? k.cut_stale : (k.stale || k.killed);
    is_seg = !forced && (k.cont || (k.probe && k.is_tso() && k.tso_ok(Cfg.max_frame_bytes)));
    bad    = !forced && !k.cont && k.is_tso() && !is_seg;
    // The drain decided one cycle before the meta became valid; a push takes effect in the
    // DUT two cycles after it is sent.
    if (meta_rise[p] - 1 >= q_chg_time[p][qi] + 2) begin
      ep_now   = q_epoch[p][qi];
      held_now = q_held[p][qi];
    end else begin
      ep_now   = q_prev_epoch[p][qi];
      held_now = q_prev_held[p][qi];
    end
    want_flush = forced || (!k.cont && !bad && k.total() == 0) ||
                 (EPOCH_W'(k.epoch) != EPOCH_W'(ep_now)) || (held_now && k.epoch == ep_now);
    // A refused send's meta follows the answers of the reads made before the refusal
    // (interface page, "Transmit path"): the drain may have decided it at any time since
    // its charge, so a queue operation since then may or may not flush it.
    ambig = (epoch_ambiguous(p, qi, meta_rise[p] - 1) ||
             (bad && q_chg_time[p][qi] + 3 >= k.chg_at && q_chg_time[p][qi] < meta_rise[p])) &&
      !forced;
    if (ambig) n_ambig++;
    if (!ambig && m.flush != want_flush) begin
      fail({
           $sformatf(
             "port %0d seq %0d q %0d flush %0d, expected %0d (forced %0d",
             p,
             k.seq,
             k.qid,
             m.flush,
             want_flush,
             forced
           ),
           $sformatf(
             " epoch %0d/%0d held %0d change @%0d meta @%0d)",
             k.epoch,
             q_epoch[p][qi],
             q_held[p][qi],
             q_chg_time[p][qi],
             meta_rise[p]
           )
           });
    end
    if (m.flush) begin
      n_flush++;
      in_flight[p]--;
      cred_pend[p]++;
      done_count[p]++;
      return;
    end
    if (k.cont && k.cut_end) begin
      // The end of a failed send: every read of the send answered, none may follow; the
      // send's deferred error report comes now.
      if (!m.seg_end || !m.seg || m.seg_first || !m.seg_last || m.len != 0 || m.tso_bad ||
          m.ctx != TSO_CTX_W'(s.ctx)) begin
        fail($sformatf(
             "port %0d seq %0d: end of a send: seg_end %0d seg %0d first %0d last %0d",
             p,
             k.seq,
             m.seg_end,
             m.seg,
             m.seg_first,
             m.seg_last
             ));
      end
      if (s.rd_out != 0)
        fail($sformatf("port %0d seq %0d: send ended with %0d reads out", p, k.seq, s.rd_out));
      s.ended = 1;
      if (s.rep_pending) begin
        ebt_qerr_t e;
        e.rx    = 1'b0;
        e.qid   = QID_W'(k.qid);
        e.cause = QERR_PAY_RD;
        e.idx   = RING_IDX_W'(s.first_idx);
        if (q_stop_ext[p][qi]) opt_qerr.push_back(e);
        else exp_qerr.push_back(e);
        q_held[p][qi] = 1'b1;
        s.rep_pending = 0;
      end
      in_flight[p]--;
      cred_pend[p]++;
      done_count[p]++;
      return;
    end
    if (m.seg_end) begin
      fail($sformatf("port %0d seq %0d: seg_end on a job that ends no send", p, k.seq));
    end
    if (is_seg) begin
      s.seg_range(k.k, from, to);
      e_len = to - from + (k.k == 0 ? 0 : s.hdr_len);
      lane  = (k.k == 0) ? 0 : (s.hdr_len + s.vlan_bytes()) % KeepW;
    end else begin
      from  = 0;
      to    = k.total();
      e_len = sat_total(k);
      lane  = 0;
    end
    if (m.len != PKT_LEN_W'(e_len) || m.desc_count != DESC_CNT_W'(s.addr.size()) ||
        m.first_idx != RING_IDX_W'(s.first_idx) ||
        {m.vlan_ins, m.tso, m.l4_csum, m.ip_csum} != s.flags[3:0] || m.hdr_len != s.hdr_len ||
        m.mss != s.mss || m.vlan_tci != s.tci) begin
      fail($sformatf(
           "port %0d seq %0d meta fields: len %0d exp %0d cnt %0d exp %0d",
           p,
           k.seq,
           m.len,
           e_len,
           m.desc_count,
           s.addr.size()
           ));
    end
    if (m.seg != is_seg || m.tso_bad != bad || m.lane != LANE_W'(lane)) begin
      fail($sformatf(
           "port %0d seq %0d seg %0d tso_bad %0d lane %0d, expected %0d %0d %0d",
           p,
           k.seq,
           m.seg,
           m.tso_bad,
           m.lane,
           is_seg,
           bad,
           lane
           ));
    end
    if (is_seg) begin
      if (m.seg_first != (k.k == 0) || m.seg_last != (k.k + 1 == s.nsegs()) ||
          m.seg_idx != SEG_IDX_W'(k.k) || m.seg_off != PKT_LEN_W'(k.k * s.mss)) begin
        fail($sformatf(
             "port %0d seq %0d segment %0d: first %0d last %0d idx %0d off %0d",
             p,
             k.seq,
             k.k,
             m.seg_first,
             m.seg_last,
             m.seg_idx,
             m.seg_off
             ));
      end
      if (k.k == 0) begin
        s.ctx       = m.ctx;
        s.ctx_known = 1;
      end else if (!s.ctx_known || m.ctx != TSO_CTX_W'(s.ctx)) begin
        fail($sformatf("port %0d seq %0d: context %0d, the send's is %0d", p, k.seq, m.ctx, s.ctx));
      end
      if (32'(m.ctx) >= Cfg.tso_ctx) fail("context number out of range");
      n_segs++;
    end else if (m.seg_first || m.seg_last || m.seg_idx != 0 || m.seg_off != 0) begin
      fail($sformatf("port %0d seq %0d: segment fields on a packet", p, k.seq));
    end
    if (bad) begin
      // Refused: no data follows; its completion follows, so its reads are answered.
      if (k.rd_out != 0) begin
        fail($sformatf(
             "port %0d seq %0d: refused send's meta with %0d reads out", p, k.seq, k.rd_out));
      end
      n_bad++;
      in_flight[p]--;
      cred_pend[p]++;
      done_count[p]++;
      return;
    end
    exp_data[p].push_back(k);
    exp_from[p].push_back(from);
    exp_to[p].push_back(to);
    exp_lane[p].push_back(lane);
    // A payload error of a segment that does not end its send is reported with the send's
    // last job.
    begin
      bit defer;
      bit rep;
      defer = is_seg && (k.k + 1 < s.nsegs());
      rep   = defer ? 1'b0 : (s.range_err(from, to) || (is_seg && s.rep_pending));
      if (defer && s.range_err(from, to) && !s.rep_pending) begin
        s.rep_pending = 1;
        rep_sends.push_back(s);
      end
      if (is_seg && !defer) s.rep_pending = 0;
      exp_err[p].push_back(s.range_err(from, to));
      exp_rep[p].push_back(rep);
      exp_send_end[p].push_back(is_seg && !defer);
    end
    exp_dec[p].push_back(meta_rise[p] - 1);
    if (exp_rep[p][$]) begin
      ebt_qerr_t e;
      e.rx    = 1'b0;
      e.qid   = QID_W'(k.qid);
      e.cause = QERR_PAY_RD;
      e.idx   = RING_IDX_W'(s.first_idx);
      if (q_stop_ext[p][qi]) opt_qerr.push_back(e);
      else exp_qerr.push_back(e);
      q_held[p][qi] = 1'b1;
    end
  endtask

  for (genvar gp = 0; gp < NumPorts; gp++) begin : g_sb
    int unsigned lane0;
    bit          late_stale;
    always @(posedge core_clk) begin
      meta_ready[gp] <= perf || (urand(rng_sb[gp], 0, 99) >= bp_pct);
      d_ready[gp]    <= (perf || (urand(rng_sb[gp], 0, 99) >= bp_pct)) && !port_stalled(gp);
      if (core_rst_n) begin
        if (meta_valid[gp] && !meta_seen[gp]) begin
          meta_seen[gp] = 1'b1;
          meta_rise[gp] = longint'(cyc);
        end
        if (meta_valid[gp] && meta_ready[gp]) begin
          if (exp_meta[gp].size() == 0) fail("unexpected meta");
          check_meta(gp, exp_meta[gp].pop_front(), meta[gp]);
        end
        if (d_valid[gp] && d_ready[gp]) begin
          txdma_pkt k;
          if (exp_data[gp].size() == 0) fail("data beat without a meta");
          k     = exp_data[gp][0];
          lane0 = 0;
          if (cur_pos[gp] == 0) begin
            txdma_pkt s;
            s = k.cont ? k.send : k;
            s.range_bytes(exp_from[gp][0], exp_to[gp][0], cur_bytes[gp]);
            lane0 = exp_lane[gp][0];
          end
          for (int b = 0; b < KeepW; b++) begin
            if (d_keep[gp][b]) begin
              if (b < lane0)
                fail($sformatf("port %0d seq %0d: keep set below lane %0d", gp, k.seq, lane0));
              if (cur_pos[gp] >= cur_bytes[gp].size()) fail("packet longer than its buffers");
              if (d_data[gp][8*b+:8] != cur_bytes[gp][cur_pos[gp]]) begin
                fail($sformatf(
                     "port %0d seq %0d byte %0d: %02x expected %02x",
                     gp,
                     k.seq,
                     cur_pos[gp],
                     d_data[gp][8*b+:8],
                     cur_bytes[gp][cur_pos[gp]]
                     ));
              end
              cur_pos[gp]++;
            end else if (b == lane0 || (b > lane0 && d_keep[gp][b-1] && !d_last[gp])) begin
              fail($sformatf(
                   "port %0d seq %0d: keep does not run from lane %0d to the end", gp, k.seq, lane0
                   ));
            end
          end
          if (d_keep[gp] != '0 && ((d_keep[gp] >> lane0) & ((d_keep[gp] >> lane0) + 1'b1)) != '0)
          begin
            fail("keep not contiguous");
          end
          if (d_last[gp]) begin
            if (cur_pos[gp] != cur_bytes[gp].size()) begin
              fail($sformatf(
                   "port %0d seq %0d: %0d bytes, expected %0d",
                   gp,
                   k.seq,
                   cur_pos[gp],
                   cur_bytes[gp].size()
                   ));
            end
            // A packet whose queue was disabled or scrubbed after its meta was decided ends
            // with err (txoff drops it whole), without a report; near the decision either.
            late_stale = q_ep_time[gp][k.qid/NumPorts] >= exp_dec[gp][0] - 2;
            if (late_stale && exp_rep[gp][0]) begin
              foreach (exp_qerr[i]) begin
                if (exp_qerr[i].qid == QID_W'(k.qid)) begin
                  opt_qerr.push_back(exp_qerr[i]);
                  exp_qerr.delete(i);
                  break;
                end
              end
            end
            // Flushed after its meta: dropped without completion, never an error.
            if (d_flush[gp]) begin
              if (!late_stale) begin
                fail($sformatf("port %0d seq %0d: flush without a late queue operation", gp, k.seq
                     ));
              end
              if (d_err[gp]) fail("err and flush on one last beat");
              n_late_stale++;
            end else if (d_err[gp] != exp_err[gp][0]) begin
              fail($sformatf(
                   "port %0d seq %0d err %0d expected %0d", gp, k.seq, d_err[gp], exp_err[gp][0]));
            end
            begin
              txdma_pkt s;
              s = k.cont ? k.send : k;
              if (is_seg_job(k) && !d_flush[gp]) s.segs_out++;
              if (exp_send_end[gp][0]) begin
                if (s.rd_out != 0) begin
                  fail($sformatf(
                       "port %0d seq %0d: send's last job with %0d reads out", gp, k.seq, s.rd_out
                       ));
                end
                s.ended = 1;
                // A send its queue's stop was aimed at: every segment cut and drained.
                if (s.is_tso() && s.segs_out == s.nsegs() && !d_err[gp]) begin
                  if (s.stop_live) n_live_done++;
                  if (s.stop_probe) n_probe_done++;
                end
              end else if (s.is_tso() && (k.cont || k.probe) && d_err[gp]) begin
                // The drain marked the send failed when it walked this beat: its next cut
                // ends it.
                s.must_end    = 1;
                s.must_end_at = longint'(cyc) + 1;
              end else if (!perf && k.probe && !k.cont && s.is_tso() && k.k == 0 && !d_flush[gp]
                           && s.alive && urand(
                  rng_fail[gp], 0, 99
                ) < 25) begin
                notice_q[gp].push_back(s);
                notice_at[gp].push_back(longint'(cyc) + longint'(urand(rng_fail[gp], 0, 40)));
                notice_bogus[gp].push_back(urand(rng_fail[gp], 0, 9) == 0);
              end
            end
            if (exp_err[gp][0]) n_err++;
            if (tso_phase && k.cont == 1 || (tso_phase && k == perf_send)) begin
              seg_end.push_back(longint'(cyc));
            end
            void'(exp_data[gp].pop_front());
            void'(exp_from[gp].pop_front());
            void'(exp_to[gp].pop_front());
            void'(exp_lane[gp].pop_front());
            void'(exp_err[gp].pop_front());
            void'(exp_dec[gp].pop_front());
            void'(exp_rep[gp].pop_front());
            void'(exp_send_end[gp].pop_front());
            cur_pos[gp] = 0;
            n_pkts++;
            in_flight[gp]--;
            cred_pend[gp]++;
            done_count[gp]++;
            if (!tso_phase) begin
              if (first_done[gp] == 0) first_done[gp] = longint'(cyc);
              last_done[gp] = longint'(cyc);
            end else if (gp == 1) begin
              if (p1_done == 0) p1_first = longint'(cyc);
              p1_last = longint'(cyc);
              p1_done++;
            end
          end else if (d_err[gp]) begin
            fail("err before the last beat");
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------- errors
  always @(posedge core_clk) begin
    qerr_ready <= perf || (urand(rng_qerr, 0, 99) >= bp_pct);
    if (core_rst_n && qerr_valid && qerr_ready) begin
      bit found;
      found = 0;
      foreach (exp_qerr[i]) begin
        if (!found && exp_qerr[i] == qerr) begin
          exp_qerr.delete(i);
          found = 1;
        end
      end
      foreach (opt_qerr[i]) begin
        if (!found && opt_qerr[i] == qerr) begin
          opt_qerr.delete(i);
          found = 1;
        end
      end
      if (!found) fail($sformatf("unexpected qerr qid %0d idx %0d", qerr.qid, qerr.idx));
      stop_q.push_back(int'(qerr.qid));
    end
  end

  // ---------------------------------------------------------------------------- credits
  for (genvar gp = 0; gp < NumPorts; gp++) begin : g_credit
    always @(posedge core_clk) begin
      credit[gp] <= 1'b0;
      if (core_rst_n && cred_pend[gp] != 0 && (perf || urand(rng_cred[gp], 0, 99) < 70)) begin
        credit[gp] <= 1'b1;
        cred_pend[gp]--;
      end
    end
  end

  // ---------------------------------------------------------------------------- end
  always @(posedge core_clk) begin
    bit all_done;
    all_done = core_rst_n;
    for (int p = 0; p < NumPorts; p++) begin
      if (gen_count[p] != jobs_per_port || !port_finished(p)) all_done = 0;
    end
    if (all_done && perf && !tso_phase) begin
      // Plain phase over: report it, then the large send on port 0 of an idle block.
      for (int p = 0; p < NumPorts; p++) begin
        real rate;
        rate = real'(done_count[p] - 1) / real'(last_done[p] - first_done[p]);
        $display("port %0d: %0.2f cycles per 1518-byte packet (line rate %0.0f Gb/s: %0.2f)", p,
                 1.0 / rate, LineGbps, PktCyc);
        if (1.0 / rate > PktCyc / 0.98) fail("transmit rate below 98% of line rate");
      end
      repeat (600) @(posedge core_clk);
      // Non-blocking: every process of this edge still sees the plain phase, and all of them
      // see the large-send phase from the next edge on, whatever order they run in.
      tso_phase <= 1'b1;
      all_done = 0;
    end
    if (all_done && perf && tso_phase && perf_send == null) all_done = 0;
    if (all_done) begin
      repeat (20) @(posedge core_clk);
      if (exp_qerr.size() != 0) fail("error report missing");
      for (int p = 0; p < NumPorts; p++) while (cred_pend[p] != 0) @(posedge core_clk);
      repeat (4) @(posedge core_clk);
      if (fm_busy != '0) fail($sformatf("transmit busy %h with no work left", fm_busy));
      for (int p = 0; p < NumPorts; p++) begin
        if (exp_chg[p].size() != 0) begin
          fail($sformatf(
               "port %0d: charge missing for seq %0d q %0d (%0d missing)",
               p,
               exp_chg[p][0].seq,
               exp_chg[p][0].qid,
               exp_chg[p].size()
               ));
        end
        if (credits[p] != int'(Cfg.tso_ctx)) begin
          fail($sformatf("port %0d: %0d of %0d context credits returned", p, credits[p], Cfg.tso_ctx
               ));
        end
      end
      $display("packets and segments %0d (segments %0d), sends %0d, refused %0d, dropped %0d",
               n_pkts, n_segs, n_sends, n_bad, n_killed);
      $display("stale continuations %0d, contexts freed by queue operations %0d", n_stale_cont,
               n_ctx_free);
      $display("ended with flush after a late disable or scrub %0d", n_late_stale);
      $display("failure reports %0d (stray %0d), failed sends ended at a cut %0d", n_notice,
               n_stray, n_end_cut);
      $display("aimed disables %0d, queue operations meeting their context's last cut %0d",
               n_race_arm, n_race_hit);
      $display("flushed %0d (epoch race %0d), with error %0d, max reads %0d", n_flush, n_ambig,
               n_err, max_outst);
      $display("error stops %0d (%0d at random), aimed at a live send %0d (%0d ran to %s", n_stops,
               n_stop_ext, n_aim_live, n_live_done, "their end)");
      $display("  aimed at a probe collecting its descriptors %0d (%0d ran to their end)",
               n_aim_probe, n_probe_done);
      if (!perf && (n_live_done == 0 || n_probe_done == 0))
        fail("no send stopped in its segments and none stopped in its probe ran to its end");
      if (n_pkts == 0) fail("no packet delivered");
      if (!perf && NumPorts > 1) begin
        $display("port 1 jobs done while port 0 was stalled: %0d", other_at_to - other_at_from);
        if (other_at_to - other_at_from < 100) fail("port 1 blocked by the stalled port 0");
      end
      if (!perf && (n_sends < 20 || n_segs < 100 || n_bad == 0 || n_stale_cont == 0)) begin
        fail("too few large sends, segments, refused sends or stale continuations");
      end
      if (!perf && (n_notice == 0 || n_end_cut == 0)) fail("no failed send ended at a cut");
      $display("grant to first AR: %0d cycles (descriptor model %0d; budget 12)", t_ar - t_job,
               t_rsp - t_req);
      if (perf && (t_ar - t_job > 12)) fail("grant to first payload AR over 12 cycles");
      if (perf) begin
        int unsigned n;
        real per_seg;
        n = perf_send.nsegs();
        $display("large send: %0d segments, grant to first payload AR %0d cycles (budget 12)",
                 seg_end.size(), t_send_ar - t_send_job);
        if (seg_end.size() != n) fail("large send: segment count");
        if (t_send_ar - t_send_job > 12) fail("large send: grant to first payload AR over 12");
        // Full segments only: from the end of the first to the end of the last full one.
        per_seg = real'(seg_end[n-2] - seg_end[0]) / real'(n - 2);
        $display("large send: %0.2f cycles per %0d-byte segment (line rate: %0.2f)", per_seg,
                 PerfHdr + PerfMss, SegCyc);
        if (per_seg > SegCyc / 0.98) fail("large send: segment rate below 98% of line rate");
        if (NumPorts > 1) begin
          real p1_rate;
          if (p1_done != Phase2Pkts) fail("port 1: frames missing during the large send");
          p1_rate = real'(p1_last - p1_first) / real'(p1_done - 1);
          $display("port 1 during the large send: %0.2f cycles per 1518-byte packet (%0.2f)",
                   p1_rate, PktCyc);
          if (p1_rate > PktCyc / 0.98) fail("port 1 below 98% of line rate during the large send");
        end
      end
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
