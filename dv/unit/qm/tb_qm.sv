// tb_qm: unit test of the queue manager (ebt_qm) against a behavioural model written from
//        the register map and the inter-unit interface specification.
// Function: doorbell translation and ownership (DB_DROPPED), coalescing toward dfetch,
//           context cache with more queues than cache entries (hit, miss, eviction,
//           write-back checked by reading every context back), enable/disable/drain with
//           delayed acknowledgements, error stops through the drain engine (error hidden
//           until the stop's drain has ended; disables and stops interleaved, a disable of a
//           stopping queue), one-doorbell-per-cycle throughput, and the function-level reset
//           walk (scrub of exactly the function's ranges under other functions' doorbells,
//           abandoned disables and stops, done after the last push).
// Latency:  testbench; a cycle watchdog ends a hung run with $fatal.
// Handshakes: drives and checks every channel of ebt_qm.
module tb_qm;
  import ebt_pkg::*;

  parameter int unsigned CfgSel = 0;
  localparam ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(CfgSel));
  localparam int unsigned NumFunc = Cfg.num_func;
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned NumQ = Cfg.num_txq;
  localparam int unsigned QPerFn = NumQ / NumFunc;

  // -------------------------------------------------------------- clock, reset, watchdog
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  always #1 clk = !clk;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400000) $fatal(1, "watchdog: test did not finish");
  end

  // -------------------------------------------------------------- DUT signals
  logic                        regs_qm_req_valid;
  logic                        regs_qm_req_ready;
  ebt_reg_req_t                regs_qm_req;
  logic                        qm_regs_rsp_valid;
  ebt_reg_rsp_t                qm_regs_rsp;
  ebt_func_cfg_t               fm_all_func_cfg             [ NumFunc];
  logic                        qm_all_qcfg_valid;
  ebt_qcfg_t                   qm_all_qcfg;
  logic                        qm_dfetch_fetch_valid;
  logic                        qm_dfetch_fetch_ready;
  ebt_fetch_req_t              qm_dfetch_fetch;
  logic                        qm_cmpl_cqdb_valid;
  logic                        qm_cmpl_cqdb_ready = 1'b1;
  ebt_cq_db_t                  qm_cmpl_cqdb;
  logic                        dfetch_qm_qack_valid = 1'b0;
  ebt_qack_t                   dfetch_qm_qack = '0;
  logic                        txsched_qm_qack_valid       [NumPorts];
  ebt_qack_t                   txsched_qm_qack             [NumPorts];
  logic                        rxdma_qm_qack_valid = 1'b0;
  ebt_qack_t                   rxdma_qm_qack = '0;
  logic                        qm_cmpl_drain_valid;
  logic                        qm_cmpl_drain_ready = 1'b0;
  ebt_qack_t                   qm_cmpl_drain;
  logic                        cmpl_qm_qack_valid = 1'b0;
  ebt_qack_t                   cmpl_qm_qack = '0;
  logic                        dfetch_qm_qerr_valid = 1'b0;
  logic                        dfetch_qm_qerr_ready;
  ebt_qerr_t                   dfetch_qm_qerr = '0;
  logic                        txdma_qm_qerr_valid = 1'b0;
  logic                        txdma_qm_qerr_ready;
  ebt_qerr_t                   txdma_qm_qerr = '0;
  logic                        rxdma_qm_qerr_valid = 1'b0;
  logic                        rxdma_qm_qerr_ready;
  ebt_qerr_t                   rxdma_qm_qerr = '0;
  logic                        cmpl_qm_qerr_valid = 1'b0;
  logic                        cmpl_qm_qerr_ready;
  ebt_qerr_t                   cmpl_qm_qerr = '0;
  logic                        qm_fm_fn_err_valid;
  logic                        qm_fm_fn_err_ready;
  ebt_fn_err_t                 qm_fm_fn_err;
  logic                        fm_qm_flr_valid = 1'b0;
  logic                        fm_qm_flr_ready;
  logic           [FUNC_W-1:0] fm_qm_flr_func = '0;
  logic                        qm_fm_flr_done;

  initial begin
    for (int p = 0; p < NumPorts; p++) begin
      txsched_qm_qack_valid[p] = 1'b0;
      txsched_qm_qack[p]       = '0;
    end
    for (int f = 0; f < NumFunc; f++) begin
      fm_all_func_cfg[f] = '0;
    end
  end

  ebt_qm #(
    .Cfg(Cfg)
  ) dut (
    .core_clk  (clk),
    .core_rst_n(rst_n),
    .*
  );

  // -------------------------------------------------------------- model
  // M_STOP: an error was reported on the enabled queue; its stop has not yet ended
  // (inter-unit interface specification, "Error reports"): it reads as enabled, no error.
  typedef enum int {
    M_DIS,
    M_EN,
    M_DRAIN,
    M_ERR,
    M_STOP
  } mstate_e;

  typedef struct {
    mstate_e     st;
    logic [15:0] prod;
    logic [3:0]  epoch;
    logic [63:0] ring;
    logic [3:0]  ring_log2;
    logic [63:0] cq;
    logic [3:0]  cq_log2;
    logic [31:0] irq;
    logic [3:0]  buf_log2;
    logic        port;
    logic        err;
    logic        drained;
    logic [3:0]  cause;
    logic [15:0] eidx;
    logic [3:0]  pcause;     // M_STOP: the error recorded, shown when the stop ends
    logic [15:0] pidx;
    logic [5:0]  func;
    logic [15:0] hist[$];    // producer indices written since the enable
    int          hist_pos;   // index in hist of the last notification
  } mq_t;

  mq_t         mq               [      2] [NumQ];
  int unsigned m_dropped        [NumFunc];
  int unsigned errors = 0;
  int unsigned n_notify = 0;
  int unsigned n_db_applied = 0;

  function automatic void fail(string msg);
    $display("[%0d] ERROR: %s", cycle, msg);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  // Ownership of a function-relative queue (host programming model, functions).
  function automatic int owned_abs(int f, bit rx, int rel);
    ebt_func_cfg_t c;
    int base;
    int cnt;
    c    = fm_all_func_cfg[f];
    base = rx ? int'(c.rxq_base) : int'(c.txq_base);
    cnt  = rx ? int'(c.rxq_count) : int'(c.txq_count);
    if (!c.enable || c.flr_active) return -1;
    if (rel >= cnt) return -1;
    if (base + rel >= int'(NumQ)) return -1;
    return base + rel;
  endfunction

  // -------------------------------------------------------------- register driver
  typedef struct {
    ebt_reg_req_t req;
    int           id;
  } rq_t;
  rq_t                rq_pending      [$];
  int                 rsp_expect      [$];
  logic        [31:0] rsp_data        [int];
  int unsigned        rsp_cycle       [int];  // cycle of each answer
  int                 next_id = 0;
  int                 outstanding = 0;
  int unsigned        accept_cycle    [$];

  // Answers first, then issue in order with at most four open (the regs unit's limit).
  always @(posedge clk) begin
    if (regs_qm_req_valid && regs_qm_req_ready) begin
      accept_cycle.push_back(cycle);
    end
    if (qm_regs_rsp_valid) begin
      if (rsp_expect.size() == 0) begin
        fail("register answer without request");
      end else begin
        rsp_cycle[rsp_expect[0]]         = cycle;
        rsp_data[rsp_expect.pop_front()] = qm_regs_rsp.rdata;
        outstanding--;
      end
      if (qm_regs_rsp.err) fail("register answer with error");
    end
    if (!regs_qm_req_valid || regs_qm_req_ready) begin
      if ((rq_pending.size() != 0) && (outstanding < 4)) begin
        rq_t r;
        r = rq_pending.pop_front();
        regs_qm_req       <= r.req;
        regs_qm_req_valid <= 1'b1;
        rsp_expect.push_back(r.id);
        outstanding++;
      end else begin
        regs_qm_req_valid <= 1'b0;
      end
    end
  end

  function automatic int reg_issue(int f, int addr, logic [31:0] wd, bit wr);
    rq_t r;
    r.req       = '0;
    r.req.wr    = wr;
    r.req.func  = 6'(f);
    r.req.addr  = 12'(addr);
    r.req.wdata = wd;
    r.req.wstrb = 4'hF;
    r.id        = next_id++;
    rq_pending.push_back(r);
    return r.id;
  endfunction

  task automatic reg_wait(int id);
    while (!rsp_data.exists(id)) @(posedge clk);
  endtask

  task automatic reg_write(int f, int addr, logic [31:0] wd);
    int id;
    id = reg_issue(f, addr, wd, 1'b1);
    reg_wait(id);
  endtask

  task automatic reg_read(int f, int addr, output logic [31:0] rd);
    int id;
    id = reg_issue(f, addr, '0, 1'b0);
    reg_wait(id);
    rd = rsp_data[id];
  endtask

  task automatic drain_reqs();
    while ((rq_pending.size() != 0) || (outstanding != 0) || regs_qm_req_valid) @(posedge clk);
  endtask

  // -------------------------------------------------------------- doorbells in the model
  // Model update at issue time: the DUT processes register requests in order.
  function automatic void db_model(int f, bit rx, int rel, logic [15:0] prod);
    int a;
    a = owned_abs(f, rx, rel);
    if (a < 0) begin
      m_dropped[f]++;
    end else if (mq[rx][a].st == M_EN) begin
      mq[rx][a].prod = prod;
      mq[rx][a].hist.push_back(prod);
      n_db_applied++;
    end
  endfunction

  function automatic void doorbell(int f, bit rx, int rel, logic [15:0] prod);
    void'(reg_issue(f, rx ? 12'h004 : 12'h000, {6'd0, 10'(rel), prod}, 1'b1));
    db_model(f, rx, rel, prod);
  endfunction

  // -------------------------------------------------------------- dfetch model
  int unsigned fetch_ready_pct = 100;

  always @(posedge clk) begin
    if (qm_dfetch_fetch_valid && qm_dfetch_fetch_ready) begin
      automatic bit rx = qm_dfetch_fetch.rx;
      automatic int q = int'(qm_dfetch_fetch.qid);
      automatic int pos = -1;
      n_notify++;
      if (q >= int'(NumQ)) begin
        fail($sformatf("notification for queue %0d out of range", q));
      end else begin
        // The index delivered is one written since the enable, never older than the last.
        for (int i = mq[rx][q].hist_pos; i < mq[rx][q].hist.size(); i++) begin
          if (mq[rx][q].hist[i] == qm_dfetch_fetch.prod_idx) pos = i;
        end
        if (pos < 0 && !(qm_dfetch_fetch.prod_idx == 16'd0)) begin
          fail(
            $sformatf(
            "notification rx%0d q%0d prod %0d not written or stale", rx, q, qm_dfetch_fetch.prod_idx
            ));
        end else if (pos >= 0) begin
          mq[rx][q].hist_pos = pos;
        end
      end
    end
    qm_dfetch_fetch_ready <= ($urandom_range(99) < fetch_ready_pct);
  end

  // -------------------------------------------------------------- qcfg monitor
  ebt_qcfg_t pushes[$];
  int unsigned last_push = 0;
  // Cycle of each queue's last QOP_ENABLE push, -1 while an enable's push is still due.
  int en_sent[2][NumQ];
  initial foreach (en_sent[r, q]) en_sent[r][q] = 0;

  always @(posedge clk) begin
    if (qm_all_qcfg_valid) begin
      if ((last_push != 0) && (cycle - last_push < 8)) fail("qcfg pushes closer than 8 cycles");
      last_push = cycle;
      pushes.push_back(qm_all_qcfg);
      if (qm_all_qcfg.op == QOP_ENABLE) en_sent[qm_all_qcfg.rx][int'(qm_all_qcfg.qid)] = cycle;
    end
  end

  task automatic expect_push(ebt_qop_e op, bit rx, int q);
    int unsigned t0;
    ebt_qcfg_t p;
    mq_t m;
    t0 = cycle;
    while (pushes.size() == 0) begin
      @(posedge clk);
      if (cycle - t0 > 400) begin
        fail($sformatf("no qcfg push %s for rx%0d q%0d", op.name(), rx, q));
        return;
      end
    end
    p = pushes.pop_front();
    m = mq[rx][q];
    if (p.op != op || p.rx != rx || int'(p.qid) != q || p.epoch != m.epoch)
      fail($sformatf(
           "push %s rx%0d q%0d e%0d, expected %s rx%0d q%0d e%0d",
           p.op.name(),
           p.rx,
           p.qid,
           p.epoch,
           op.name(),
           rx,
           q,
           m.epoch
           ));
    if (op == QOP_ENABLE && (p.ring_base != m.ring || p.ring_log2 != m.ring_log2
        || p.cq_base != m.cq || p.cq_log2 != m.cq_log2 || p.vector != m.irq[3:0]
        || p.mod_count != m.irq[15:8] || p.mod_timer != m.irq[31:16] || p.func != m.func
        || (rx && p.buf_log2 != m.buf_log2) || (!rx && p.port != m.port)))
      fail($sformatf("enable push fields differ for rx%0d q%0d", rx, q));
  endtask

  // -------------------------------------------------------------- fn_err monitor
  // Every notification must have a cause the model knows of by then (n_fnerr_allowed): a
  // stop's only once cmpl has acknowledged the stop's drain.
  ebt_fn_err_t fnerrs                                                  [$];
  int unsigned last_fnerr_cycle = 0;
  int unsigned fnerr_rise_cycle = 0;  // last cycle fn_err's valid rose
  logic        fnerr_valid_q = 1'b0;
  always @(posedge clk) begin
    if (qm_fm_fn_err_valid && !fnerr_valid_q) fnerr_rise_cycle = cycle;
    fnerr_valid_q = qm_fm_fn_err_valid;
    if (qm_fm_fn_err_valid && qm_fm_fn_err_ready) begin
      fnerrs.push_back(qm_fm_fn_err);
      last_fnerr_cycle = cycle;
      n_fnerr_seen++;
      if (n_fnerr_seen > n_fnerr_allowed)
        fail($sformatf(
             "fn_err %0d (f%0d %s) before its cause could show",
             n_fnerr_seen,
             qm_fm_fn_err.func,
             qm_fm_fn_err.cause.name()
             ));
    end
    qm_fm_fn_err_ready <= ($urandom_range(3) != 0);
  end

  task automatic expect_fnerr(int f, ebt_qerr_cause_e cause);
    int unsigned t0;
    ebt_fn_err_t e;
    t0 = cycle;
    while (fnerrs.size() == 0) begin
      @(posedge clk);
      if (cycle - t0 > 200) begin
        fail("no fn_err");
        return;
      end
    end
    e = fnerrs.pop_front();
    if (int'(e.func) != f || e.cause != cause)
      fail($sformatf("fn_err f%0d %s, expected f%0d %s", e.func, e.cause.name(), f, cause.name()));
  endtask

  // -------------------------------------------------------------- drain set and cmpl
  // The testbench plays dfetch, txsched (each port) and rxdma for drains: every QOP_DISABLE
  // is acknowledged by dfetch and by the queue's unit (txsched of its port, or rxdma),
  // every QOP_STOP by the unit only (dfetch does not acknowledge stops), after random
  // delays. hold_dis_acks / hold_stop_acks keep the units' acknowledgements back, as does
  // hold_key for one queue (key rx * NumQ + queue). On TX
  // the other port's instance first sends a stray acknowledgement, which must be ignored.
  // One driver per unit sends at most one acknowledgement per cycle, in request order.
  typedef struct {
    int        unit;  // 0 dfetch, 1 txsched, 2 rxdma
    int        port;
    ebt_qack_t a;
    bit        own;   // the acknowledgement of the queue's drain set (not the stray one)
  } ackreq_t;
  ackreq_t     ack_q                 [$];
  bit          hold_dis_acks = 1'b0;
  bit          hold_stop_acks = 1'b0;
  bit          hold_key              [int];

  // Drain tracker, per queue key (rx * NumQ + queue): cycles of the last QOP_DISABLE or
  // QOP_STOP push, of the acknowledgements sent after it, of cmpl's drain request and
  // acknowledgement. The engine handles one disable or stop at a time: "open" is the one
  // under way (from its push to cmpl's acknowledgement, or to a scrub of the queue before
  // its drain request).
  int unsigned trk_push              [int];
  bit          trk_is_stop           [int];
  int unsigned trk_fack              [int];
  int unsigned trk_uack              [int];
  int unsigned trk_req               [int];
  int unsigned trk_cack              [int];
  int unsigned trk_nreq              [int];
  bit          open_valid = 1'b0;
  int          open_key;
  bit          open_req;
  int unsigned n_drain_starts = 0;
  // fn_err bound: notifications the model allows so far (immediate ones when issued, a
  // stop's once cmpl's acknowledgement of its drain has been given).
  int unsigned n_fnerr_allowed = 0;
  int unsigned n_fnerr_seen = 0;

  function automatic int key_of(bit rx, int q);
    return rx ? int'(NumQ) + q : q;
  endfunction

  always @(posedge clk) begin
    if (qm_all_qcfg_valid) begin
      automatic int k = key_of(qm_all_qcfg.rx, int'(qm_all_qcfg.qid));
      if (qm_all_qcfg.op inside {QOP_DISABLE, QOP_STOP}) begin
        if (open_valid)
          fail($sformatf(
               "%s of key %0d while key %0d is under way", qm_all_qcfg.op.name(), k, open_key));
        open_valid     = 1'b1;
        open_key       = k;
        open_req       = 1'b0;
        trk_push[k]    = cycle;
        trk_is_stop[k] = (qm_all_qcfg.op == QOP_STOP);
        n_drain_starts++;
        begin
          automatic ebt_qcfg_t p = qm_all_qcfg;
          automatic int d1 = $urandom_range(40, 5);
          automatic int d2 = $urandom_range(40, 5);
          automatic ebt_qack_t a = '{rx: p.rx, qid: p.qid};
          automatic bit stop = (p.op == QOP_STOP);
          fork
            begin
              if (!stop) begin
                repeat (d1) @(posedge clk);
                ack_q.push_back('{unit: 0, port: 0, a: a, own: 1'b1});
              end
            end
            begin
              @(posedge clk);
              while ((stop ? hold_stop_acks : hold_dis_acks) || hold_key.exists(
                key_of(p.rx, int'(p.qid))
              ))
              @(posedge clk);
              repeat (d2) @(posedge clk);
              if (p.rx) begin
                ack_q.push_back('{unit: 2, port: 0, a: a, own: 1'b1});
              end else begin
                if (NumPorts > 1) begin
                  ack_q.push_back('{unit: 1, port: 1 - int'(p.port), a: a, own: 1'b0});
                  repeat (6) @(posedge clk);
                end
                ack_q.push_back('{unit: 1, port: int'(p.port), a: a, own: 1'b1});
              end
            end
          join_none
        end
      end else if ((qm_all_qcfg.op == QOP_SCRUB) && open_valid && (open_key == k)
                   && !open_req) begin
        open_valid = 1'b0;
      end
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      #0.1;
      dfetch_qm_qack_valid = 1'b0;
      rxdma_qm_qack_valid  = 1'b0;
      for (int i = 0; i < NumPorts; i++) txsched_qm_qack_valid[i] = 1'b0;
      begin
        automatic bit used[3][2] = '{default: 1'b0};
        automatic ackreq_t keep[$];
        foreach (ack_q[i]) begin
          automatic ackreq_t r = ack_q[i];
          automatic int k = key_of(r.a.rx, int'(r.a.qid));
          if (used[r.unit][r.port]) begin
            keep.push_back(r);
          end else begin
            used[r.unit][r.port] = 1'b1;
            case (r.unit)
              0: begin
                dfetch_qm_qack_valid = 1'b1;
                dfetch_qm_qack       = r.a;
              end
              1: begin
                txsched_qm_qack_valid[r.port] = 1'b1;
                txsched_qm_qack[r.port]       = r.a;
              end
              default: begin
                rxdma_qm_qack_valid = 1'b1;
                rxdma_qm_qack       = r.a;
              end
            endcase
            if (r.own && (r.unit == 0)) trk_fack[k] = cycle;
            if (r.own && (r.unit != 0)) trk_uack[k] = cycle;
          end
        end
        ack_q = keep;
      end
    end
  end

  // cmpl: takes each drain request after a random delay and acknowledges it later; the
  // request must name the queue under way and follow its drain set's acknowledgements.
  initial begin
    forever begin
      @(posedge clk);
      if (qm_cmpl_drain_valid && !qm_cmpl_drain_ready) begin
        automatic ebt_qack_t r = qm_cmpl_drain;
        automatic int k = key_of(r.rx, int'(r.qid));
        if (!open_valid || (open_key != k)) begin
          fail($sformatf("cmpl drain request of key %0d, not under way", k));
        end else begin
          if (!trk_uack.exists(k) || (trk_uack[k] <= trk_push[k]) || (cycle <= trk_uack[k]))
            fail($sformatf("cmpl drain of key %0d before its unit's acknowledgement", k));
          if (!trk_is_stop[k] && (!trk_fack.exists(
              k
            ) || (trk_fack[k] <= trk_push[k]) || (cycle <= trk_fack[k])))
            fail($sformatf("cmpl drain of key %0d before dfetch's acknowledgement", k));
        end
        open_req   = 1'b1;
        trk_req[k] = cycle;
        if (!trk_nreq.exists(k)) trk_nreq[k] = 0;
        trk_nreq[k]++;
        repeat ($urandom_range(6)) @(posedge clk);
        #0.1;
        qm_cmpl_drain_ready = 1'b1;
        @(posedge clk);
        #0.1;
        qm_cmpl_drain_ready = 1'b0;
        repeat ($urandom_range(30, 2)) @(posedge clk);
        #0.1;
        cmpl_qm_qack_valid = 1'b1;
        cmpl_qm_qack       = r;
        trk_cack[k]        = cycle;
        if (trk_is_stop.exists(k) && trk_is_stop[k]) n_fnerr_allowed++;
        if (open_valid && (open_key == k)) open_valid = 1'b0;
        @(posedge clk);
        #0.1;
        cmpl_qm_qack_valid = 1'b0;
      end
    end
  end

  // -------------------------------------------------------------- test steps
  `include "tb_qm_steps.svh"

endmodule
