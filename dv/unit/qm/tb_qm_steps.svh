// Test steps of tb_qm (included in the module body).

localparam int A_TXDB = 12'h000;
localparam int A_RXDB = 12'h004;
localparam int A_CQDB = 12'h008;
localparam int A_DROP = 12'h00C;
localparam int A_QSEL = 12'h010;
localparam int A_RLO = 12'h014;
localparam int A_RHI = 12'h018;
localparam int A_RSZ = 12'h01C;
localparam int A_CLO = 12'h020;
localparam int A_CHI = 12'h024;
localparam int A_CSZ = 12'h028;
localparam int A_IRQ = 12'h02C;
localparam int A_OPT = 12'h030;
localparam int A_CTRL = 12'h034;
localparam int A_STAT = 12'h038;
localparam int A_PROD = 12'h03C;

typedef struct {
  int f;
  bit rx;
  int rel;
} aq_t;
aq_t        active         [$];

// CQDB monitor. cq_hold keeps cmpl's ready low (back-pressure step).
ebt_cq_db_t cq_expect      [$];
bit         cq_hold = 1'b0;
always @(posedge clk) begin
  if (qm_cmpl_cqdb_valid && qm_cmpl_cqdb_ready) begin
    if (cq_expect.size() == 0) begin
      fail("unexpected CQDB to cmpl");
    end else begin
      automatic ebt_cq_db_t e = cq_expect.pop_front();
      if (e != qm_cmpl_cqdb) fail($sformatf("CQDB %p, expected %p", qm_cmpl_cqdb, e));
    end
  end
  qm_cmpl_cqdb_ready <= !cq_hold && ($urandom_range(3) != 0);
end

function automatic int abs_of(aq_t a);
  return owned_abs(a.f, a.rx, a.rel);
endfunction

task automatic setup_funcs();
  for (int f = 0; f < NumFunc; f++) begin
    ebt_func_cfg_t c;
    c           = '0;
    c.enable    = 1'b1;
    c.stream_id = 16'(16'h100 + f);
    if (NumFunc == 4) begin
      c.txq_base  = (f == 0) ? 0 : (f == 1) ? 3 : 6;
      c.txq_count = (f < 2) ? 3 : 2;
    end else begin
      c.txq_base  = 10'(f * QPerFn);
      c.txq_count = (f == NumFunc - 2) ? 11'd0 : 11'(QPerFn);
    end
    c.rxq_base  = c.txq_base;
    c.rxq_count = c.txq_count;
    if (f == NumFunc - 1) c.enable = 1'b0;
    fm_all_func_cfg[f] = c;
  end
endtask

function automatic logic [31:0] model_reg(int f, bit rx, int rel, int addr);
  int  a;
  mq_t m;
  a = owned_abs(f, rx, rel);
  if (a < 0) return '0;
  m = mq[rx][a];
  case (addr)
    A_RLO:   return {m.ring[31:6], 6'd0};
    A_RHI:   return m.ring[63:32];
    A_RSZ:   return {28'd0, m.ring_log2};
    A_CLO:   return {m.cq[31:6], 6'd0};
    A_CHI:   return m.cq[63:32];
    A_CSZ:   return {28'd0, m.cq_log2};
    A_IRQ:   return {m.irq[31:8], 4'd0, m.irq[3:0]};
    A_OPT:   return {12'd0, m.buf_log2, 15'd0, m.port};
    A_CTRL:  return {31'd0, m.st inside {M_EN, M_STOP, M_ERR}};
    A_STAT:  return {m.eidx, m.cause, 9'd0, m.err, m.drained, m.st inside {M_EN, M_STOP}};
    A_PROD:  return {16'd0, m.prod};
    default: return '0;
  endcase
endfunction

task automatic qsel(int f, bit rx, int rel);
  void'(reg_issue(f, A_QSEL, {15'd0, rx, 6'd0, 10'(rel)}, 1'b1));
endtask

// Count a queue-window access to a queue the function does not own.
function automatic void win_model(int f, bit rx, int rel);
  if (owned_abs(f, rx, rel) < 0) m_dropped[f]++;
endfunction

// Q_STATUS.enabled and enable_pend of an enabled queue, for a read issued at cycle t_iss and
// answered at t_rsp (register map, qm page): enabled once the enable's push was sent
// QCFG_GAP (8) cycles ago, enable_pend before; never both. A push that became effective
// between issue and answer allows either. A stopping queue reads as enabled. Other states:
// both zero.
int unsigned n_pend_seen = 0;
int unsigned n_en_seen = 0;
function automatic void check_status_en(int f, bit rx, int rel, logic [31:0] rd, int unsigned t_iss,
                                        int unsigned t_rsp);
  int a;
  bit en;
  bit pend;
  bit must_en;
  bit must_pend;
  a    = owned_abs(f, rx, rel);
  en   = rd[0];
  pend = rd[3];
  if (a < 0 || !(mq[rx][a].st inside {M_EN, M_STOP})) begin
    if (en || pend) fail($sformatf("f%0d rx%0d rel%0d Q_STATUS %08h: not enabled", f, rx, rel, rd));
    return;
  end
  must_en   = (en_sent[rx][a] >= 0) && (en_sent[rx][a] + 8 <= int'(t_iss));
  must_pend = (en_sent[rx][a] < 0) || (en_sent[rx][a] + 8 > int'(t_rsp));
  if ((en == pend) || (must_en && !en) || (must_pend && !pend))
    fail($sformatf(
         "f%0d rx%0d rel%0d Q_STATUS %08h read %0d..%0d, enable push sent at %0d",
         f,
         rx,
         rel,
         rd,
         t_iss,
         t_rsp,
         en_sent[rx][a]
         ));
  if (pend) n_pend_seen++;
  if (en) n_en_seen++;
endfunction

task automatic check_window(int f, bit rx, int rel);
  logic [31:0] rd;
  logic [31:0] mask;
  int unsigned t_iss;
  qsel(f, rx, rel);
  for (int addr = A_RLO; addr <= A_PROD; addr += 4) begin
    win_model(f, rx, rel);
    t_iss = cycle;
    reg_read(f, addr, rd);
    // Q_STATUS.enabled and enable_pend: checked against the push's time.
    mask = (addr == A_STAT) ? 32'hFFFF_FFF6 : 32'hFFFF_FFFF;
    if (addr == A_STAT) check_status_en(f, rx, rel, rd, t_iss, cycle);
    if ((rd & mask) != (model_reg(f, rx, rel, addr) & mask))
      fail($sformatf(
           "f%0d rx%0d rel%0d reg %03h = %08h, expected %08h",
           f,
           rx,
           rel,
           addr,
           rd,
           model_reg(
             f, rx, rel, addr
           )
           ));
  end
endtask

task automatic configure(int f, bit rx, int rel, int rlog, int clog, int blog);
  int a;
  logic [63:0] ring;
  logic [63:0] cq;
  logic [31:0] irq;
  bit port;
  ring = {$urandom(), $urandom()} & ~64'h3F;
  cq   = {$urandom(), $urandom()} & ~64'h3F;
  irq  = $urandom() & 32'hFFFF_FF0F;
  port = (NumPorts > 1) ? 1'($urandom_range(1)) : 1'b0;
  a    = owned_abs(f, rx, rel);
  qsel(f, rx, rel);
  void'(reg_issue(f, A_RLO, ring[31:0] | 32'h3F, 1'b1));
  void'(reg_issue(f, A_RHI, ring[63:32], 1'b1));
  void'(reg_issue(f, A_RSZ, 32'(rlog), 1'b1));
  void'(reg_issue(f, A_CLO, cq[31:0], 1'b1));
  void'(reg_issue(f, A_CHI, cq[63:32], 1'b1));
  void'(reg_issue(f, A_CSZ, 32'(clog), 1'b1));
  void'(reg_issue(f, A_IRQ, irq | 32'h0000_00F0, 1'b1));
  void'(reg_issue(f, A_OPT, {12'd0, 4'(blog), 15'd0, port}, 1'b1));
  for (int i = 0; i < 8; i++) win_model(f, rx, rel);
  if (a >= 0) begin
    mq[rx][a].ring      = ring;
    mq[rx][a].ring_log2 = 4'(rlog);
    mq[rx][a].cq        = cq;
    mq[rx][a].cq_log2   = 4'(clog);
    mq[rx][a].irq       = irq;
    mq[rx][a].buf_log2  = 4'(blog);
    mq[rx][a].port      = port;
  end
  drain_reqs();
endtask

// Q_CTRL write and the expected push or error.
task automatic enable_q(int f, bit rx, int rel);
  int a;
  bit ok;
  int id_st;
  int unsigned t_iss;
  a = owned_abs(f, rx, rel);
  qsel(f, rx, rel);
  drain_reqs();
  if ((a >= 0) && (mq[rx][a].st inside {M_DIS, M_ERR})) begin
    en_sent[rx][a] = -1;
    // An invalid configuration is reported at once.
    if (!((mq[rx][a].ring_log2 >= 4) && (mq[rx][a].cq_log2 >= 4)
          && (!rx || (mq[rx][a].buf_log2 >= 8 && mq[rx][a].buf_log2 <= 14))))
      n_fnerr_allowed++;
  end
  void'(reg_issue(f, A_CTRL, 32'd1, 1'b1));
  win_model(f, rx, rel);
  // Q_STATUS right behind the enable: the push cannot yet be effective.
  t_iss = cycle;
  id_st = reg_issue(f, A_STAT, '0, 1'b0);
  win_model(f, rx, rel);
  drain_reqs();
  if (a < 0) return;
  if (!(mq[rx][a].st inside {M_DIS, M_ERR})) return;
  ok = (mq[rx][a].ring_log2 >= 4) && (mq[rx][a].cq_log2 >= 4)
      && (!rx || (mq[rx][a].buf_log2 >= 8 && mq[rx][a].buf_log2 <= 14));
  mq[rx][a].func = 6'(f);
  mq[rx][a].drained = 1'b0;
  if (ok) begin
    mq[rx][a].st       = M_EN;
    mq[rx][a].epoch    = mq[rx][a].epoch + 1'b1;
    mq[rx][a].prod     = '0;
    mq[rx][a].err      = 1'b0;
    mq[rx][a].cause    = '0;
    mq[rx][a].eidx     = '0;
    mq[rx][a].hist     = {};
    mq[rx][a].hist_pos = 0;
    expect_push(QOP_ENABLE, rx, a);
  end else begin
    mq[rx][a].st    = M_ERR;
    mq[rx][a].err   = 1'b1;
    mq[rx][a].cause = QERR_BAD_CFG;
    mq[rx][a].eidx  = '0;
    expect_fnerr(f, QERR_BAD_CFG);
  end
  check_status_en(f, rx, rel, rsp_data[id_st], t_iss, rsp_cycle[id_st]);
endtask

// -------------------------------------------------------------- steps
task automatic step_ownership();
  logic [31:0] rd;
  // Doorbells to queues of no function, beyond the count, of a disabled function, and
  // to owned queues that are not enabled (ignored, not counted).
  for (int i = 0; i < 200; i++) begin
    int f;
    int rel;
    bit rx;
    f   = $urandom_range(NumFunc - 1);
    rx  = $urandom_range(1);
    rel = $urandom_range(QPerFn + 3);
    doorbell(f, rx, rel, 16'($urandom()));
  end
  // Window access to a foreign queue reads zero and is counted.
  check_window(0, 1'b0, 1000 % 1024);
  drain_reqs();
  repeat (20) @(posedge clk);
  if (n_notify != 0) fail("notification for a queue that is not enabled");
  for (int f = 0; f < NumFunc; f++) begin
    reg_read(f, A_DROP, rd);
    if (rd != m_dropped[f])
      fail($sformatf("DB_DROPPED f%0d = %0d, expected %0d", f, rd, m_dropped[f]));
  end
endtask

task automatic step_enable();
  // Active set: more queues than cache entries on the Dual configuration.
  int nf;
  nf = (NumFunc == 4) ? 3 : 12;
  for (int f = 0; f < nf; f++) begin
    int cnt;
    cnt = int'(fm_all_func_cfg[f].txq_count);
    for (int r = 0; r < ((NumFunc == 4) ? cnt : 4); r++) active.push_back('{f, 1'b0, r});
    for (int r = 0; r < ((NumFunc == 4) ? cnt : 2); r++) active.push_back('{f, 1'b1, r});
  end
  // An invalid configuration first: completion ring of 4 entries, then RX buffer 2^15.
  begin
    aq_t l;
    l = active[active.size()-1];
    configure(l.f, l.rx, l.rel, 6, 2, 10);
    enable_q(l.f, l.rx, l.rel);
    check_window(l.f, l.rx, l.rel);
    configure(l.f, 1'b1, l.rel, 6, 6, 15);
    enable_q(l.f, 1'b1, l.rel);
    check_window(l.f, 1'b1, l.rel);
  end
  foreach (active[i]) begin
    configure(active[i].f, active[i].rx, active[i].rel, $urandom_range(15, 4), $urandom_range(15, 4
              ), $urandom_range(14, 8));
    enable_q(active[i].f, active[i].rx, active[i].rel);
  end
  // Enable of an enabled queue is ignored.
  enable_q(active[0].f, active[0].rx, active[0].rel);
  if (pushes.size() != 0) fail("enable of an enabled queue pushed");
  foreach (active[i]) check_window(active[i].f, active[i].rx, active[i].rel);
endtask

task automatic step_traffic();
  fetch_ready_pct = 70;
  for (int i = 0; i < 3000; i++) begin
    int k;
    k = $urandom_range(99);
    if (k < 85) begin
      aq_t a;
      a = active[$urandom_range(active.size()-1)];
      doorbell(a.f, a.rx, a.rel, 16'($urandom()));
    end else if (k < 95) begin
      doorbell($urandom_range(NumFunc - 1), 1'($urandom_range(1)), QPerFn + 5, 16'(i));
    end else if (k < 97) begin
      // Completion-ring doorbell, translated for cmpl.
      aq_t a;
      logic [31:0] wd;
      int q;
      a  = active[$urandom_range(active.size()-1)];
      wd = {1'($urandom_range(1)), a.rx, 4'd0, 10'(a.rel), 16'($urandom())};
      q  = owned_abs(a.f, a.rx, a.rel);
      cq_expect.push_back('{rx: a.rx, arm: wd[31], qid: 10'(q), cons_idx: wd[15:0]});
      void'(reg_issue(a.f, A_CQDB, wd, 1'b1));
    end else begin
      // A window read of the producer index between doorbells.
      aq_t a;
      logic [31:0] rd;
      logic [31:0] exp;
      a = active[$urandom_range(active.size()-1)];
      qsel(a.f, a.rx, a.rel);
      exp = model_reg(a.f, a.rx, a.rel, A_PROD);
      reg_read(a.f, A_PROD, rd);
      if (rd != exp) fail($sformatf("Q_PROD %0h, expected %0h", rd, exp));
    end
    if ($urandom_range(7) == 0) @(posedge clk);
  end
  drain_reqs();
  fetch_ready_pct = 100;
  repeat (300) @(posedge clk);
  if (cq_expect.size() != 0) fail("CQDB not delivered");
  foreach (active[i]) begin
    int a;
    bit rx;
    a  = abs_of(active[i]);
    rx = active[i].rx;
    if ((mq[rx][a].hist.size() != 0) && (mq[rx][a].hist_pos != mq[rx][a].hist.size() - 1))
      fail($sformatf("rx%0d q%0d: latest producer index %0d not delivered", rx, a, mq[rx][a].prod));
  end
  if (n_notify > n_db_applied) fail("more notifications than doorbells");
  $display("traffic: %0d doorbells applied, %0d notifications", n_db_applied, n_notify);
  foreach (active[i]) check_window(active[i].f, active[i].rx, active[i].rel);
endtask

// Completion-ring doorbells while cmpl takes none: the queue manager holds them (its CQDB
// FIFO fills, then the register front end waits), loses none, and delivers every one in
// order, with its queue, arm bit and consumer index, once cmpl takes them again.
task automatic step_cq_backpressure();
  int n;
  n       = 0;
  cq_hold = 1'b1;
  repeat (2) @(posedge clk);
  for (int i = 0; i < 12; i++) begin
    aq_t a;
    logic [31:0] wd;
    a  = active[i%active.size()];
    wd = {1'(i % 2), a.rx, 4'd0, 10'(a.rel), 16'(16'h0100 + i)};
    cq_expect.push_back('{rx: a.rx, arm: wd[31], qid: 10'(abs_of(a)), cons_idx: wd[15:0]});
    void'(reg_issue(a.f, A_CQDB, wd, 1'b1));
  end
  repeat (400) begin
    @(posedge clk);
    if (qm_cmpl_cqdb_valid && qm_cmpl_cqdb_ready) n++;
  end
  if (n != 0) fail("CQDB delivered while cmpl held ready low");
  if (cq_expect.size() != 12) fail($sformatf("%0d CQDBs of 12 held", cq_expect.size()));
  cq_hold = 1'b0;
  drain_reqs();
  repeat (300) @(posedge clk);
  if (cq_expect.size() != 0) fail("CQDB not delivered after back-pressure");
  $display("cq back-pressure: 12 CQDBs held and delivered in order");
endtask

task automatic step_coalesce();
  aq_t a;
  int  n0;
  int  q;
  a               = active[0];
  q               = abs_of(a);
  fetch_ready_pct = 0;
  repeat (5) @(posedge clk);
  n0 = n_notify;
  for (int i = 0; i < 10; i++) doorbell(a.f, a.rx, a.rel, 16'(100 + i));
  drain_reqs();
  repeat (30) @(posedge clk);
  fetch_ready_pct = 100;
  repeat (30) @(posedge clk);
  if (n_notify - n0 > 2)
    fail($sformatf("coalescing: %0d notifications for 10 doorbells", n_notify - n0));
  if (mq[a.rx][q].hist_pos != mq[a.rx][q].hist.size() - 1) fail("coalescing: stale index");
endtask

task automatic step_throughput();
  int unsigned first;
  int unsigned last;
  int          n0;
  for (int i = 0; i < 8; i++) doorbell(active[i].f, active[i].rx, active[i].rel, 16'(i));
  drain_reqs();
  repeat (200) @(posedge clk);
  n0 = accept_cycle.size();
  for (int i = 0; i < 64; i++) begin
    doorbell(active[i%8].f, active[i%8].rx, active[i%8].rel, 16'(200 + i));
  end
  drain_reqs();
  first = accept_cycle[n0];
  last  = accept_cycle[n0+63];
  $display("throughput: 64 doorbells accepted in %0d cycles", last - first + 1);
  for (int i = 1; i < 64; i++)
    if (accept_cycle[n0+i] - accept_cycle[n0+i-1] > 1)
      $display("gap at %0d: %0d", i, accept_cycle[n0+i] - accept_cycle[n0+i-1]);
  if (last - first + 1 > 72) fail("doorbells not accepted at one per cycle");
  repeat (50) @(posedge clk);
  // Latency of one doorbell to a cached queue on an idle block.
  begin
    int unsigned n1;
    int unsigned t1;
    n1 = accept_cycle.size();
    doorbell(active[0].f, active[0].rx, active[0].rel, 16'h0333);
    while (accept_cycle.size() == n1) @(posedge clk);
    t1 = accept_cycle[n1];
    while (!qm_dfetch_fetch_valid) @(posedge clk);
    $display("latency: doorbell accepted to fetch request valid in %0d cycles", cycle - t1);
    if (cycle - t1 > 10) fail("doorbell to fetch request above 10 cycles");
    repeat (20) @(posedge clk);
  end
  // Answer latency of a posted write (QSEL) and of a window read of a cached queue, counted
  // like the doorbell's: from the accepting edge to the edge that samples the answer.
  begin
    int unsigned n2;
    int          id_w;
    int          id_r;
    n2   = accept_cycle.size();
    id_w = reg_issue(active[0].f, A_QSEL, {15'd0, active[0].rx, 6'd0, 10'(active[0].rel)}, 1'b1);
    reg_wait(id_w);
    repeat (5) @(posedge clk);
    win_model(active[0].f, active[0].rx, active[0].rel);
    id_r = reg_issue(active[0].f, A_PROD, '0, 1'b0);
    reg_wait(id_r);
    $display("latency: posted write answered in %0d cycles, cached window read in %0d",
             rsp_cycle[id_w] - accept_cycle[n2], rsp_cycle[id_r] - accept_cycle[n2+1]);
    if (rsp_data[id_r] != model_reg(active[0].f, active[0].rx, active[0].rel, A_PROD))
      fail("Q_PROD read of the latency check");
  end
endtask

task automatic inject_err(int src, bit rx, int q, ebt_qerr_cause_e cause, logic [15:0] idx);
  ebt_qerr_t e;
  e = '{rx: rx, qid: 10'(q), cause: cause, idx: idx};
  @(posedge clk);
  #0.1;
  case (src)
    0: begin
      dfetch_qm_qerr_valid = 1'b1;
      dfetch_qm_qerr       = e;
    end
    1: begin
      txdma_qm_qerr_valid = 1'b1;
      txdma_qm_qerr       = e;
    end
    2: begin
      txdma_qm_qerr_valid = 1'b1;
      txdma_qm_qerr       = e;
    end  // second TX source
    3: begin
      rxdma_qm_qerr_valid = 1'b1;
      rxdma_qm_qerr       = e;
    end
    default: begin
      cmpl_qm_qerr_valid = 1'b1;
      cmpl_qm_qerr       = e;
    end
  endcase
  forever begin
    @(posedge clk);
    if ((src == 0 && dfetch_qm_qerr_ready) || (src == 1 && txdma_qm_qerr_ready)
          || (src == 2 && txdma_qm_qerr_ready) || (src == 3 && rxdma_qm_qerr_ready)
          || (src == 4 && cmpl_qm_qerr_ready))
      break;
  end
  #0.1;
  dfetch_qm_qerr_valid = 1'b0;
  txdma_qm_qerr_valid  = 1'b0;
  rxdma_qm_qerr_valid  = 1'b0;
  cmpl_qm_qerr_valid   = 1'b0;
endtask

// Error report in the model (inter-unit interface specification, "Error reports"): the
// first error of an enabled queue is recorded hidden and the queue is stopping; an error of
// a draining queue without one is recorded and notified at once; otherwise ignored.
function automatic void err_model(bit rx, int q, ebt_qerr_cause_e cause, logic [15:0] idx);
  if (mq[rx][q].st == M_EN) begin
    mq[rx][q].st     = M_STOP;
    mq[rx][q].pcause = cause;
    mq[rx][q].pidx   = idx;
  end else if ((mq[rx][q].st == M_DRAIN) && !mq[rx][q].err) begin
    mq[rx][q].err   = 1'b1;
    mq[rx][q].cause = cause;
    mq[rx][q].eidx  = idx;
    n_fnerr_allowed++;
  end
endfunction

// The stop's end in the model: the recorded error shows.
function automatic void stop_end_model(bit rx, int q);
  mq[rx][q].st    = M_ERR;
  mq[rx][q].err   = 1'b1;
  mq[rx][q].cause = mq[rx][q].pcause;
  mq[rx][q].eidx  = mq[rx][q].pidx;
endfunction

// Poll Q_STATUS of a stopping queue until the error shows: no answer before cmpl's
// acknowledgement of the stop's drain shows it; until it shows the queue reads enabled
// (or enable_pend) with error, cause and index zero.
task automatic wait_stop_shown(aq_t a);
  int          q;
  int          k;
  int unsigned t0;
  int          id;
  logic [31:0] rd;
  q  = abs_of(a);
  k  = key_of(a.rx, q);
  t0 = cycle;
  qsel(a.f, a.rx, a.rel);
  forever begin
    id = reg_issue(a.f, A_STAT, '0, 1'b0);
    reg_wait(id);
    rd = rsp_data[id];
    if (rd[2]) begin
      if (!trk_cack.exists(k) || (trk_cack[k] < trk_push[k]) || (rsp_cycle[id] <= trk_cack[k]))
        fail($sformatf("rx%0d q%0d: error shown before cmpl acknowledged the stop's drain",
                       a.rx, q));
      break;
    end
    if (!(rd[0] || rd[3]) || (rd[31:12] != '0))
      fail($sformatf("rx%0d q%0d stopping: Q_STATUS %08h", a.rx, q, rd));
    if (cycle - t0 > 3000) begin
      fail($sformatf("rx%0d q%0d: error never shown", a.rx, q));
      break;
    end
  end
  stop_end_model(a.rx, q);
endtask

// Error stop of one queue from each source, the drain engine idle: the error is recorded
// hidden; QOP_STOP with the new epoch; while the stop waits for its acknowledgement (held
// back) Q_STATUS reads enabled with no error, a second report, a doorbell and an enable are
// ignored, no fn_err and no cmpl drain request. Released, the unit's acknowledgement alone
// (dfetch gives none) leads to cmpl's drain; only after cmpl's acknowledgement does the
// error show and fm get fn_err.
task automatic step_errors();
  ebt_qerr_cause_e causes[5] = '{
    QERR_DESC_RD,
    QERR_PAY_RD,
    QERR_BAD_DESC,
    QERR_PAY_WR,
    QERR_CMPL_WR
  };
  for (int s = 0; s < 5; s++) begin
    aq_t a;
    int q;
    int k;
    int unsigned t_rep;
    logic [15:0] idx;
    // TX sources take a TX queue, RX sources an RX queue.
    foreach (active[i]) begin
      if ((active[i].rx == (s >= 3)) && (mq[active[i].rx][abs_of(
          active[i]
        )].st == M_EN) && (i > 8)) begin
        a = active[i];
        break;
      end
    end
    q   = abs_of(a);
    k   = key_of(a.rx, q);
    idx = 16'($urandom());
    hold_stop_acks = 1'b1;
    err_model(a.rx, q, causes[s], idx);
    inject_err(s, a.rx, q, causes[s], idx);
    t_rep = cycle;
    mq[a.rx][q].epoch = mq[a.rx][q].epoch + 1'b1;
    expect_push(QOP_STOP, a.rx, q);
    // A second report of the stopping queue changes nothing.
    err_model(a.rx, q, QERR_DESC_RD, 16'h5555);
    inject_err((s + 1) % 5, a.rx, q, QERR_DESC_RD, 16'h5555);
    // Doorbells to the stopping queue are ignored and not counted; an enable is ignored.
    doorbell(a.f, a.rx, a.rel, 16'h7777);
    enable_q(a.f, a.rx, a.rel);
    check_window(a.f, a.rx, a.rel);
    drain_reqs();
    repeat (60) @(posedge clk);
    if (pushes.size() != 0) fail("push while a stop waits for its acknowledgement");
    if (fnerrs.size() != 0) fail("error notified before the stop's drain");
    if (trk_req.exists(k) && (trk_req[k] > trk_push[k]))
      fail("cmpl drain requested before the stop's acknowledgement");
    hold_stop_acks = 1'b0;
    wait_stop_shown(a);
    expect_fnerr(a.f, causes[s]);
    if (last_fnerr_cycle <= trk_cack[k]) fail("fn_err before cmpl acknowledged the stop");
    $display("stop rx%0d q%0d: report taken to QOP_STOP %0d cycles, unit ack to cmpl drain %0d, %s",
             a.rx, q, trk_push[k] - t_rep, trk_req[k] - trk_uack[k], $sformatf(
             "cmpl ack to fn_err valid %0d", fnerr_rise_cycle - trk_cack[k]));
    // Doorbells to the stopped queue are ignored too; a report changes nothing.
    doorbell(a.f, a.rx, a.rel, 16'h7778);
    err_model(a.rx, q, QERR_PAY_RD, 16'h6666);
    inject_err((s + 2) % 5, a.rx, q, QERR_PAY_RD, 16'h6666);
    drain_reqs();
    repeat (40) @(posedge clk);
    if (pushes.size() != 0) fail("error of a stopped queue pushed");
    if (fnerrs.size() != 0) fail("error of a stopped queue notified");
    check_window(a.f, a.rx, a.rel);
  end
endtask

task automatic disable_q(aq_t a);
  int q;
  q = abs_of(a);
  qsel(a.f, a.rx, a.rel);
  void'(reg_issue(a.f, A_CTRL, 32'd0, 1'b1));
  mq[a.rx][q].st      = M_DRAIN;
  mq[a.rx][q].drained = 1'b0;
  drain_reqs();
  mq[a.rx][q].epoch = mq[a.rx][q].epoch + 1'b1;
  expect_push(QOP_DISABLE, a.rx, q);
  wait_drained(a);
endtask

// Poll Q_STATUS until drained; check cmpl's drain request for the queue's last disable.
task automatic wait_drained(aq_t a);
  int q;
  int k;
  int unsigned t0;
  logic [31:0] rd;
  q = abs_of(a);
  k = key_of(a.rx, q);
  qsel(a.f, a.rx, a.rel);
  // Doorbells while draining are ignored.
  doorbell(a.f, a.rx, a.rel, 16'h1234);
  t0 = cycle;
  forever begin
    reg_read(a.f, A_STAT, rd);
    if (rd[1]) break;
    if (cycle - t0 > 2000) begin
      fail("queue never drained");
      break;
    end
  end
  mq[a.rx][q].st      = M_DIS;
  mq[a.rx][q].drained = 1'b1;
  if (!trk_req.exists(k) || (trk_req[k] <= trk_push[k]) || trk_is_stop[k])
    fail("cmpl drain not requested for the queue's disable");
  check_window(a.f, a.rx, a.rel);
endtask

// A random enabled queue of the active set, not in avoid (f = -1: none left).
function automatic aq_t pick_enabled(aq_t avoid[$]);
  aq_t cand[$];
  foreach (active[i]) begin
    bit used;
    used = 1'b0;
    foreach (avoid[j]) if (avoid[j] == active[i]) used = 1'b1;
    if (!used && (mq[active[i].rx][abs_of(active[i])].st == M_EN)) cand.push_back(active[i]);
  end
  if (cand.size() == 0) return '{-1, 1'b0, 0};
  return cand[$urandom_range(cand.size()-1)];
endfunction

// Enable again every active queue left disabled or stopped by an error (all configured).
task automatic reenable_all();
  foreach (active[i]) begin
    if (mq[active[i].rx][abs_of(active[i])].st inside {M_DIS, M_ERR})
      enable_q(active[i].f, active[i].rx, active[i].rel);
  end
  drain_reqs();
  repeat (20) @(posedge clk);
  if (pushes.size() != 0) fail("pushes left after the enables");
endtask

// A disable of a stopping queue shows the error and notifies fm at once (the drain engine
// busy with another queue's disable, held back); the stop waiting behind is then skipped
// (no QOP_STOP) and the queue drains as any disable. Then a stop already under way (its
// QOP_STOP sent, the acknowledgement held back) meets a disable: fn_err at once, the stop's
// drain still completes (cmpl's drain requested) without a second notification, and the
// disable follows with its own new epoch and cmpl drain.
task automatic step_stop_disable();
  aq_t         qa;
  aq_t         qb;
  aq_t         qc;
  aq_t         used[$];
  int          b;
  int          c;
  int          kc;
  int unsigned nreq0;
  qa = pick_enabled(used);
  used.push_back(qa);
  qb = pick_enabled(used);
  used.push_back(qb);
  qc = pick_enabled(used);
  if (qa.f < 0 || qb.f < 0 || qc.f < 0) begin
    fail("stop and disable: not enough enabled queues");
    return;
  end
  b = abs_of(qb);
  c = abs_of(qc);
  // Stop waiting behind a disable.
  hold_dis_acks = 1'b1;
  qsel(qa.f, qa.rx, qa.rel);
  void'(reg_issue(qa.f, A_CTRL, 32'd0, 1'b1));
  mq[qa.rx][abs_of(qa)].st      = M_DRAIN;
  mq[qa.rx][abs_of(qa)].drained = 1'b0;
  drain_reqs();
  mq[qa.rx][abs_of(qa)].epoch = mq[qa.rx][abs_of(qa)].epoch + 1'b1;
  expect_push(QOP_DISABLE, qa.rx, abs_of(qa));
  err_model(qb.rx, b, QERR_DESC_RD, 16'h0123);
  inject_err(qb.rx ? 3 : 0, qb.rx, b, QERR_DESC_RD, 16'h0123);
  repeat (30) @(posedge clk);
  if (pushes.size() != 0) fail("stop started while the drain engine is busy");
  check_window(qb.f, qb.rx, qb.rel);
  n_fnerr_allowed++;
  qsel(qb.f, qb.rx, qb.rel);
  void'(reg_issue(qb.f, A_CTRL, 32'd0, 1'b1));
  mq[qb.rx][b].st      = M_DRAIN;
  mq[qb.rx][b].drained = 1'b0;
  mq[qb.rx][b].err     = 1'b1;
  mq[qb.rx][b].cause   = mq[qb.rx][b].pcause;
  mq[qb.rx][b].eidx    = mq[qb.rx][b].pidx;
  expect_fnerr(qb.f, QERR_DESC_RD);
  check_window(qb.f, qb.rx, qb.rel);
  if (!hold_dis_acks || (pushes.size() != 0)) fail("disable of a stopping queue: not at once");
  hold_dis_acks = 1'b0;
  mq[qb.rx][b].epoch = mq[qb.rx][b].epoch + 1'b1;
  expect_push(QOP_DISABLE, qb.rx, b);
  wait_drained(qa);
  wait_drained(qb);
  // Stop under way, then a disable.
  kc             = key_of(qc.rx, c);
  nreq0          = trk_nreq.exists(kc) ? trk_nreq[kc] : 0;
  hold_stop_acks = 1'b1;
  err_model(qc.rx, c, QERR_CMPL_WR, 16'h0456);
  inject_err(4, qc.rx, c, QERR_CMPL_WR, 16'h0456);
  mq[qc.rx][c].epoch = mq[qc.rx][c].epoch + 1'b1;
  expect_push(QOP_STOP, qc.rx, c);
  n_fnerr_allowed++;
  qsel(qc.f, qc.rx, qc.rel);
  void'(reg_issue(qc.f, A_CTRL, 32'd0, 1'b1));
  mq[qc.rx][c].st      = M_DRAIN;
  mq[qc.rx][c].drained = 1'b0;
  mq[qc.rx][c].err     = 1'b1;
  mq[qc.rx][c].cause   = mq[qc.rx][c].pcause;
  mq[qc.rx][c].eidx    = mq[qc.rx][c].pidx;
  expect_fnerr(qc.f, QERR_CMPL_WR);
  check_window(qc.f, qc.rx, qc.rel);
  repeat (30) @(posedge clk);
  if (pushes.size() != 0) fail("disable started while a stop waits for its acknowledgement");
  hold_stop_acks = 1'b0;
  mq[qc.rx][c].epoch = mq[qc.rx][c].epoch + 1'b1;
  expect_push(QOP_DISABLE, qc.rx, c);
  wait_drained(qc);
  if (trk_nreq[kc] != nreq0 + 2)
    fail($sformatf("stop then disable: %0d cmpl drain requests, expected 2", trk_nreq[kc] - nreq0));
  repeat (40) @(posedge clk);
  if (fnerrs.size() != 0) fail("second fn_err of a stopped and disabled queue");
  $display("stop and disable: a stop skipped behind a disable, a stop then a disable");
endtask

// A stop left pending for a queue that is disabled, drained and enabled again before the
// engine reaches it must do nothing (the queue is enabled with no error). The engine is
// held on a stop of queue x; the stops of e and then b (one direction) wait, e in the
// bitmap's grant register; b is disabled (fn_err at once). Released, x ends, b's disable
// drains, the engine takes e's stop (held); b is enabled again; released, e ends and the
// engine takes b's pending stop: no push, no fn_err, b stays enabled and serves doorbells.
task automatic step_stale_stop();
  aq_t used[$];
  aq_t x;
  aq_t e;
  aq_t b;
  aq_t cand[$];
  int  kx;
  int  ke;
  int  n0;
  x = pick_enabled(used);
  used.push_back(x);
  foreach (active[i])
    if (!(active[i] == x) && (mq[active[i].rx][abs_of(active[i])].st == M_EN))
      cand.push_back(active[i]);
  e.f = -1;
  b.f = -1;
  foreach (cand[i]) begin
    foreach (cand[j]) begin
      if ((e.f < 0) && (j != i) && (cand[i].rx == cand[j].rx)) begin
        e = cand[i];
        b = cand[j];
      end
    end
  end
  if (x.f < 0 || e.f < 0) begin
    fail("stale stop: not enough enabled queues");
    return;
  end
  kx          = key_of(x.rx, abs_of(x));
  ke          = key_of(e.rx, abs_of(e));
  hold_key[kx] = 1'b1;
  hold_key[ke] = 1'b1;
  err_model(x.rx, abs_of(x), QERR_DESC_RD, 16'h0C01);
  inject_err(x.rx ? 3 : 0, x.rx, abs_of(x), QERR_DESC_RD, 16'h0C01);
  mq[x.rx][abs_of(x)].epoch = mq[x.rx][abs_of(x)].epoch + 1'b1;
  expect_push(QOP_STOP, x.rx, abs_of(x));
  err_model(e.rx, abs_of(e), QERR_DESC_RD, 16'h0C02);
  inject_err(e.rx ? 3 : 0, e.rx, abs_of(e), QERR_DESC_RD, 16'h0C02);
  repeat (6) @(posedge clk);
  err_model(b.rx, abs_of(b), QERR_DESC_RD, 16'h0C03);
  inject_err(b.rx ? 3 : 0, b.rx, abs_of(b), QERR_DESC_RD, 16'h0C03);
  n_fnerr_allowed++;
  qsel(b.f, b.rx, b.rel);
  void'(reg_issue(b.f, A_CTRL, 32'd0, 1'b1));
  mq[b.rx][abs_of(b)].st      = M_DRAIN;
  mq[b.rx][abs_of(b)].drained = 1'b0;
  mq[b.rx][abs_of(b)].err     = 1'b1;
  mq[b.rx][abs_of(b)].cause   = QERR_DESC_RD;
  mq[b.rx][abs_of(b)].eidx    = 16'h0C03;
  expect_fnerr(b.f, QERR_DESC_RD);
  hold_key.delete(kx);
  wait_stop_shown(x);
  expect_fnerr(x.f, QERR_DESC_RD);
  mq[b.rx][abs_of(b)].epoch = mq[b.rx][abs_of(b)].epoch + 1'b1;
  expect_push(QOP_DISABLE, b.rx, abs_of(b));
  wait_drained(b);
  mq[e.rx][abs_of(e)].epoch = mq[e.rx][abs_of(e)].epoch + 1'b1;
  expect_push(QOP_STOP, e.rx, abs_of(e));
  enable_q(b.f, b.rx, b.rel);
  hold_key.delete(ke);
  wait_stop_shown(e);
  expect_fnerr(e.f, QERR_DESC_RD);
  repeat (100) @(posedge clk);
  if (pushes.size() != 0) fail("stale stop: a push for a queue enabled again");
  if (fnerrs.size() != 0) fail("stale stop: a notification for a queue enabled again");
  n0 = n_notify;
  doorbell(b.f, b.rx, b.rel, 16'h0009);
  drain_reqs();
  repeat (40) @(posedge clk);
  if (n_notify == n0) fail("stale stop: the queue enabled again serves no doorbell");
  check_window(b.f, b.rx, b.rel);
  $display("stale stop: a pending stop of a queue disabled and enabled again did nothing");
endtask

// Stops and disables of several queues interleaved, with random acknowledgement delays:
// each queue gets a stop (S), a disable (D), a stop then a disable (SD) or a disable then
// an error (DS). Expected: one drain at a time (tracker), per queue the pushes S: QOP_STOP;
// D and DS: QOP_DISABLE; SD: QOP_STOP (only if the stop began before the disable) then
// QOP_DISABLE, each with the next epoch; one fn_err for each S, SD and DS queue; final
// state S: error with its cause and index; D: disabled and drained; SD, DS: disabled,
// drained, with the error kept.
task automatic step_stop_mix(int nq);
  aq_t             qs     [$];
  int              act    [$];
  ebt_qerr_cause_e cz     [$];
  bit              seen_st[$];
  bit              seen_ds[$];
  ebt_fn_err_t     exp_fe [$];
  aq_t             used   [$];
  int unsigned     t0;
  int              n_left;
  for (int i = 0; i < nq; i++) begin
    aq_t a;
    a = pick_enabled(used);
    if (a.f < 0) break;
    used.push_back(a);
    qs.push_back(a);
    act.push_back($urandom_range(3));
    cz.push_back(a.rx ? (($urandom_range(1) != 0) ? QERR_PAY_WR : QERR_CMPL_WR)
                      : (($urandom_range(1) != 0) ? QERR_PAY_RD : QERR_BAD_DESC));
    seen_st.push_back(1'b0);
    seen_ds.push_back(1'b0);
  end
  foreach (qs[i]) begin
    automatic aq_t a = qs[i];
    automatic int q = abs_of(a);
    automatic logic [15:0] idx = 16'(16'h0A00 + i);
    automatic int src = a.rx ? 3 : (cz[i] == QERR_PAY_RD) ? 1 : 0;
    if (act[i] inside {0, 2}) begin
      err_model(a.rx, q, cz[i], idx);
      inject_err(src, a.rx, q, cz[i], idx);
      repeat ($urandom_range(20)) @(posedge clk);
    end
    if (act[i] inside {1, 2, 3}) begin
      // A stop may have ended already (error shown): then the disable notifies nothing.
      if (mq[a.rx][q].st == M_STOP) n_fnerr_allowed++;
      qsel(a.f, a.rx, a.rel);
      void'(reg_issue(a.f, A_CTRL, 32'd0, 1'b1));
      if (mq[a.rx][q].st == M_STOP) begin
        mq[a.rx][q].err   = 1'b1;
        mq[a.rx][q].cause = mq[a.rx][q].pcause;
        mq[a.rx][q].eidx  = mq[a.rx][q].pidx;
      end
      mq[a.rx][q].st      = M_DRAIN;
      mq[a.rx][q].drained = 1'b0;
      drain_reqs();
    end
    if (act[i] == 3) begin
      err_model(a.rx, q, cz[i], idx);
      inject_err(src, a.rx, q, cz[i], idx);
    end
    if (act[i] != 1) exp_fe.push_back('{func: 6'(a.f), cause: cz[i]});
    repeat ($urandom_range(10)) @(posedge clk);
  end
  // Pushes until every queue's last one was seen.
  t0     = cycle;
  n_left = qs.size();
  while (n_left != 0) begin
    while (pushes.size() != 0) begin
      ebt_qcfg_t p;
      int        w;
      p = pushes.pop_front();
      w = -1;
      foreach (qs[i]) if ((qs[i].rx == p.rx) && (abs_of(qs[i]) == int'(p.qid))) w = i;
      if (w < 0) begin
        fail($sformatf("mix: push %s of rx%0d q%0d, not a queue of the step", p.op.name(),
                       p.rx, p.qid));
      end else begin
        automatic int q = int'(p.qid);
        automatic bit ok;
        ok = (p.op == QOP_STOP) ? ((act[w] inside {0, 2}) && !seen_st[w] && !seen_ds[w])
           : (p.op == QOP_DISABLE) ? ((act[w] != 0) && !seen_ds[w]) : 1'b0;
        mq[p.rx][q].epoch = mq[p.rx][q].epoch + 1'b1;
        if (!ok || (p.epoch != mq[p.rx][q].epoch))
          fail($sformatf("mix: push %s rx%0d q%0d e%0d, action %0d, model epoch %0d",
                         p.op.name(), p.rx, q, p.epoch, act[w], mq[p.rx][q].epoch));
        if (p.op == QOP_STOP) seen_st[w] = 1'b1;
        if (p.op == QOP_DISABLE) seen_ds[w] = 1'b1;
        if (((act[w] == 0) && seen_st[w]) || ((act[w] != 0) && seen_ds[w])) n_left--;
      end
    end
    @(posedge clk);
    if (cycle - t0 > 20000) begin
      fail("mix: pushes missing");
      break;
    end
  end
  foreach (qs[i]) begin
    if (act[i] == 0) wait_stop_shown(qs[i]);
    else wait_drained(qs[i]);
  end
  t0 = cycle;
  while ((fnerrs.size() < exp_fe.size()) && (cycle - t0 < 2000)) @(posedge clk);
  repeat (40) @(posedge clk);
  if (fnerrs.size() != exp_fe.size())
    fail($sformatf("mix: %0d fn_err, expected %0d", fnerrs.size(), exp_fe.size()));
  foreach (exp_fe[i]) begin
    int hit[$];
    hit = fnerrs.find_first_index(e) with (e == exp_fe[i]);
    if (hit.size() == 0) begin
      fail($sformatf("mix: fn_err f%0d %s missing", exp_fe[i].func, exp_fe[i].cause.name()));
    end else begin
      fnerrs.delete(hit[0]);
    end
  end
  fnerrs = {};
  foreach (qs[i]) check_window(qs[i].f, qs[i].rx, qs[i].rel);
  $display("stops and disables mixed: %0d queues (actions %p)", qs.size(), act);
endtask

task automatic step_drain();
  aq_t tx_a;
  aq_t rx_a;
  aq_t err_a;
  bit  got_err;
  got_err = 1'b0;
  foreach (active[i]) begin
    int q;
    q = abs_of(active[i]);
    if (!active[i].rx && mq[0][q].st == M_EN && (NumPorts == 1 || mq[0][q].port)) tx_a = active[i];
    if (active[i].rx && mq[1][q].st == M_EN) rx_a = active[i];
    if (mq[active[i].rx][q].st == M_ERR && !got_err) begin
      err_a   = active[i];
      got_err = 1'b1;
    end
  end
  disable_q(tx_a);
  disable_q(rx_a);
  if (got_err) disable_q(err_a);
  // Re-enable after the drain: new epoch, producer index zero.
  enable_q(tx_a.f, tx_a.rx, tx_a.rel);
  doorbell(tx_a.f, tx_a.rx, tx_a.rel, 16'h0042);
  drain_reqs();
  repeat (40) @(posedge clk);
  check_window(tx_a.f, tx_a.rx, tx_a.rel);
  if (mq[0][abs_of(tx_a)].hist_pos != 0 || mq[0][abs_of(tx_a)].hist.size() != 1)
    fail("doorbell after re-enable not delivered");
endtask

// -------------------------------------------------------------- function-level reset walk
// FLR of function f while one of its queues is being disabled and another waits behind it,
// and two more are stopping (their stop acknowledgements held back, so a stop under way can
// only end by its scrub: with stops, the walk starts once the first stop is under way, the
// other stop pending and the second disable queued behind it), with doorbells of other
// functions (and of f, dropped and counted) during the walk. Every queue of f's ranges gets
// exactly one QOP_SCRUB with its epoch advanced (after the disable's or stop's own push when
// that started first); no fn_err for the abandoned stops; the done pulse follows the last
// scrub push; the contexts read back in reset state; the abandoned disables and stops leave
// the drain engine free.
int unsigned flr_done_cycle;
int unsigned n_flr_done = 0;
bit          walk_busy = 1'b0;  // module-level: read by the forked doorbell process
always @(posedge clk) begin
  if (qm_fm_flr_done) begin
    flr_done_cycle = cycle;
    n_flr_done++;
  end
end

task automatic step_flr(int f, bit with_disables);
  ebt_func_cfg_t c;
  int            nscrub;
  int            seen_scrub       [2] [int];
  int            seen_dis         [2] [int];
  int            seen_stop        [2] [int];
  int            nstop;
  int unsigned   last_scrub_cycle;
  int unsigned   t0;
  int            done0;
  aq_t           mine             [$];
  aq_t           others           [$];
  c = fm_all_func_cfg[f];
  foreach (active[i]) begin
    if (active[i].f == f && abs_of(
        active[i]
      ) >= 0 && mq[active[i].rx][abs_of(
        active[i]
      )].st == M_EN)
      mine.push_back(active[i]);
    else if (active[i].f != f && abs_of(active[i]) >= 0) others.push_back(active[i]);
  end
  drain_reqs();
  repeat (20) @(posedge clk);
  if (pushes.size() != 0) fail("pushes left before the reset");
  // Disables in progress of two of the function's queues.
  if (with_disables && mine.size() >= 2) begin
    for (int k = 0; k < 2; k++) begin
      qsel(mine[k].f, mine[k].rx, mine[k].rel);
      void'(reg_issue(mine[k].f, A_CTRL, 32'd0, 1'b1));
      mq[mine[k].rx][abs_of(mine[k])].st = M_DRAIN;
    end
    drain_reqs();
    repeat ($urandom_range(30)) @(posedge clk);
  end
  nstop = 0;
  if (with_disables && mine.size() >= 3) begin
    hold_stop_acks = 1'b1;
    for (int k = 2; k < mine.size() && k < 4; k++) begin
      err_model(mine[k].rx, abs_of(mine[k]), QERR_PAY_WR, 16'(16'h0B00 + k));
      inject_err(mine[k].rx ? 3 : 1, mine[k].rx, abs_of(mine[k]), QERR_PAY_WR, 16'(16'h0B00 + k));
      nstop++;
    end
    // The engine reaches the first stop after the first disable and holds it (a stop under
    // way); the other stop waits in the stop-pending set, the second disable in the FIFO.
    t0 = cycle;
    while (pushes.find_first_index(x) with (x.op == QOP_STOP) .size() == 0) begin
      @(posedge clk);
      if (cycle - t0 > 2000) begin
        fail("flr: no stop started");
        break;
      end
    end
    repeat ($urandom_range(30)) @(posedge clk);
  end
  // Quiesce (the table shows flr_active), then the request.
  c.flr_active       = 1'b1;
  fm_all_func_cfg[f] = c;
  @(posedge clk);
  #0.1;
  fm_qm_flr_valid = 1'b1;
  fm_qm_flr_func  = 6'(f);
  while (!fm_qm_flr_ready) begin
    @(posedge clk);
    #0.1;
  end
  @(posedge clk);
  #0.1;
  fm_qm_flr_valid = 1'b0;
  done0           = n_flr_done;
  // Doorbells during the walk: other functions' go through, the function's are counted.
  walk_busy       = 1'b1;
  fork
    begin
      while (walk_busy) begin
        aq_t a;
        if (others.size() != 0 && $urandom_range(3) != 0) begin
          a = others[$urandom_range(others.size()-1)];
          doorbell(a.f, a.rx, a.rel, 16'($urandom()));
        end else if (mine.size() != 0) begin
          a = mine[$urandom_range(mine.size()-1)];
          doorbell(a.f, a.rx, a.rel, 16'($urandom()));
        end
        repeat ($urandom_range(6, 1)) @(posedge clk);
      end
    end
  join_none
  // Pushes until the done pulse.
  nscrub = 0;
  for (int d = 0; d < 2; d++) begin
    int base = d ? int'(c.rxq_base) : int'(c.txq_base);
    int cnt = d ? int'(c.rxq_count) : int'(c.txq_count);
    for (int q = base; q < base + cnt && q < int'(NumQ); q++) nscrub++;
  end
  t0 = cycle;
  while (n_flr_done == done0 || pushes.size() != 0) begin
    if (pushes.size() != 0) begin
      ebt_qcfg_t p;
      int q;
      p = pushes.pop_front();
      q = int'(p.qid);
      if (n_flr_done != done0 && p.op == QOP_SCRUB) fail("scrub push after the done pulse");
      if (p.op == QOP_DISABLE) begin
        if (mq[p.rx][q].st != M_DRAIN || seen_scrub[p.rx].exists(q) || seen_dis[p.rx].exists(q))
          fail($sformatf("unexpected disable push rx%0d q%0d", p.rx, q));
        mq[p.rx][q].epoch = mq[p.rx][q].epoch + 1'b1;
        if (p.epoch != mq[p.rx][q].epoch) fail("disable push epoch");
        seen_dis[p.rx][q] = 1;
      end else if (p.op == QOP_STOP) begin
        if (mq[p.rx][q].st != M_STOP || seen_scrub[p.rx].exists(q) || seen_stop[p.rx].exists(q))
          fail($sformatf("unexpected stop push rx%0d q%0d", p.rx, q));
        mq[p.rx][q].epoch = mq[p.rx][q].epoch + 1'b1;
        if (p.epoch != mq[p.rx][q].epoch) fail("stop push epoch");
        seen_stop[p.rx][q] = 1;
      end else if (p.op == QOP_SCRUB) begin
        int base = p.rx ? int'(c.rxq_base) : int'(c.txq_base);
        int cnt = p.rx ? int'(c.rxq_count) : int'(c.txq_count);
        if (q < base || q >= base + cnt)
          fail($sformatf("scrub rx%0d q%0d outside the ranges", p.rx, q));
        if (seen_scrub[p.rx].exists(q)) fail($sformatf("second scrub of rx%0d q%0d", p.rx, q));
        seen_scrub[p.rx][q] = 1;
        mq[p.rx][q].epoch   = mq[p.rx][q].epoch + 1'b1;
        if (p.epoch != mq[p.rx][q].epoch || int'(p.func) != f)
          fail($sformatf(
               "scrub push rx%0d q%0d epoch %0d func %0d, expected %0d %0d",
               p.rx,
               q,
               p.epoch,
               p.func,
               mq[p.rx][q].epoch,
               f
               ));
        last_scrub_cycle      = cycle;
        mq[p.rx][q].st        = M_DIS;
        mq[p.rx][q].prod      = '0;
        mq[p.rx][q].ring      = '0;
        mq[p.rx][q].ring_log2 = '0;
        mq[p.rx][q].cq        = '0;
        mq[p.rx][q].cq_log2   = '0;
        mq[p.rx][q].irq       = '0;
        mq[p.rx][q].buf_log2  = '0;
        mq[p.rx][q].port      = '0;
        mq[p.rx][q].err       = '0;
        mq[p.rx][q].drained   = '0;
        mq[p.rx][q].cause     = '0;
        mq[p.rx][q].eidx      = '0;
        mq[p.rx][q].pcause    = '0;
        mq[p.rx][q].pidx      = '0;
        mq[p.rx][q].func      = 6'(f);
        mq[p.rx][q].hist      = {};
        mq[p.rx][q].hist_pos  = 0;
      end else begin
        fail($sformatf("unexpected %s push during the walk", p.op.name()));
      end
    end
    @(posedge clk);
    if (cycle - t0 > 100000) begin
      fail("walk did not end");
      break;
    end
  end
  walk_busy = 1'b0;
  drain_reqs();
  if (n_flr_done != done0 + 1) fail("not exactly one done pulse");
  if (nscrub != seen_scrub[0].size() + seen_scrub[1].size())
    fail($sformatf("%0d scrubs, expected %0d", seen_scrub[0].size() + seen_scrub[1].size(), nscrub
         ));
  if (nscrub != 0 && flr_done_cycle < last_scrub_cycle) fail("done before the last scrub push");
  $display("flr f%0d: %0d scrubs, %0d disables and %0d of %0d stops started before the walk, %s",
           f, nscrub, seen_dis[0].size() + seen_dis[1].size(),
           seen_stop[0].size() + seen_stop[1].size(), nstop,
           $sformatf("done at %0d", flr_done_cycle));
  // Acknowledgements of the abandoned disables and stops still arrive (and are ignored).
  hold_stop_acks = 1'b0;
  repeat (200) @(posedge clk);
  if (fnerrs.size() != 0) fail("fn_err of a stop abandoned by the reset");
  if (pushes.size() != 0) fail("push after the walk");
  c.flr_active       = 1'b0;
  fm_all_func_cfg[f] = c;
  @(posedge clk);
  for (int d = 0; d < 2; d++) begin
    int cnt = d ? int'(c.rxq_count) : int'(c.txq_count);
    for (int r = 0; r < cnt && r < 3; r++) check_window(f, 1'(d), r);
  end
  foreach (others[i]) if (i < 8) check_window(others[i].f, others[i].rx, others[i].rel);
  // The queues can be used again at once; the drain engine serves a new disable.
  if (mine.size() != 0 && c.enable) begin
    configure(mine[0].f, mine[0].rx, mine[0].rel, 6, 6, 10);
    enable_q(mine[0].f, mine[0].rx, mine[0].rel);
    doorbell(mine[0].f, mine[0].rx, mine[0].rel, 16'h0007);
    drain_reqs();
    repeat (40) @(posedge clk);
    check_window(mine[0].f, mine[0].rx, mine[0].rel);
    disable_q(mine[0]);
  end
  if (others.size() != 0) begin
    aq_t o;
    o = others[0];
    if (mq[o.rx][abs_of(o)].st == M_EN) disable_q(o);
  end
endtask

// Cache activity observed on the DUT (coverage of the miss and eviction paths).
int unsigned n_miss = 0;
int unsigned n_evict_dirty = 0;
int unsigned n_hit_under_miss = 0;
always @(posedge clk) begin
  if (dut.u_ctx.c2_to_miss) n_miss++;
  if (dut.u_ctx.c2_evict && dut.u_ctx.line_dirty[dut.u_ctx.c2_way]) n_evict_dirty++;
  if (dut.u_ctx.c2_apply && !dut.u_ctx.c2_op.replay && (dut.u_ctx.mq_count != 0))
    n_hit_under_miss++;
end

task automatic step_final();
  logic [31:0] rd;
  drain_reqs();
  repeat (50) @(posedge clk);
  for (int f = 0; f < NumFunc; f++) begin
    reg_read(f, A_DROP, rd);
    if (rd != m_dropped[f])
      fail($sformatf("DB_DROPPED f%0d = %0d, expected %0d", f, rd, m_dropped[f]));
  end
  foreach (active[i]) check_window(active[i].f, active[i].rx, active[i].rel);
  if (pushes.size() != 0) fail("unexpected qcfg pushes");
  if (fnerrs.size() != 0) fail("unexpected fn_err");
  if (open_valid) fail("a disable or stop never ended");
  $display("drain engine: %0d disables and stops started", n_drain_starts);
  $display("cache: %0d misses, %0d dirty evictions, %0d hits under a miss", n_miss, n_evict_dirty,
           n_hit_under_miss);
  if (active.size() > 32 && (n_evict_dirty == 0 || n_hit_under_miss == 0))
    fail("eviction paths not exercised");
endtask

initial begin
  int seed;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  void'($urandom(seed));
  for (int d = 0; d < 2; d++) begin
    for (int q = 0; q < NumQ; q++) begin
      mq[d][q].st        = M_DIS;
      mq[d][q].prod      = '0;
      mq[d][q].epoch     = '0;
      mq[d][q].ring      = '0;
      mq[d][q].ring_log2 = '0;
      mq[d][q].cq        = '0;
      mq[d][q].cq_log2   = '0;
      mq[d][q].irq       = '0;
      mq[d][q].buf_log2  = '0;
      mq[d][q].port      = '0;
      mq[d][q].err       = '0;
      mq[d][q].drained   = '0;
      mq[d][q].cause     = '0;
      mq[d][q].eidx      = '0;
      mq[d][q].pcause    = '0;
      mq[d][q].pidx      = '0;
      mq[d][q].func      = '0;
      mq[d][q].hist_pos  = 0;
    end
  end
  for (int f = 0; f < NumFunc; f++) m_dropped[f] = 0;
  setup_funcs();
  repeat (5) @(posedge clk);
  rst_n = 1'b1;
  step_ownership();
  step_enable();
  step_traffic();
  step_cq_backpressure();
  step_coalesce();
  step_throughput();
  step_errors();
  step_drain();
  reenable_all();
  step_stop_disable();
  reenable_all();
  step_stale_stop();
  reenable_all();
  step_stop_mix(8);
  reenable_all();
  step_stop_mix(6);
  reenable_all();
  step_flr(1, 1'b1);
  // A function without enabled queues (Dual); on Compact the last function's range overlaps
  // function 2's (it is disabled), so function 2 is reset instead: ranges of functions in
  // use are disjoint.
  step_flr((NumFunc == 4) ? 2 : NumFunc - 1, 1'b0);
  step_final();
  $display("Q_STATUS of enabled queues: enable_pend seen %0d times, enabled %0d times",
           n_pend_seen, n_en_seen);
  if (n_pend_seen == 0 || n_en_seen == 0)
    fail("Q_STATUS never read both before and after an enable took effect");
  if (errors != 0) $fatal(1, "%0d errors", errors);
  $display("TEST PASSED");
  $finish;
end
