// tb_fm_flr: unit test of the function-level reset sequence of ebt_fm.
// Function: drives ebt_fm's register bus and models the units that answer a reset, as the
//           interface specification defines them: qm (takes the scrub request after a random
//           delay, pulses its done later), the AXI unit's per-function outstanding counts and
//           rxbuf's idle signal (drained at a random time after qm's done, or never), cmpl and
//           stats (acknowledge the scrub pulse after random delays), and an event MSI sink
//           with random ready. It checks the order of the steps (flr_active before the queue
//           scrub request, the scrub pulse only after the drain or FLR_DRAIN_CYCLES, done only
//           after both acknowledgements), one reset at a time, absorbed requests (FN_CTRL of
//           the function and FN_FLR of the PF during its reset), several functions queued and
//           served lowest first, the timeout, the reset of the PF itself, the FN_FLR and
//           FN_STATUS bits, the function scrub (mailboxes both ways, error cause and count,
//           event vector) with the function table and other functions' state surviving, no
//           event MSI for a function in reset and the PF's event MSI at the end.
// Latency:  testbench; a cycle watchdog ends a hung run.
// Handshakes: drives at the falling edge, samples at the rising edge.
module tb_fm_flr;
  import ebt_pkg::*;

  parameter int unsigned CfgSel = 0;

  localparam ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::cfg_of(
    CfgSel == 0 ? ebt_cfg_pkg::CFG_SEL_DUAL : ebt_cfg_pkg::CFG_SEL_COMPACT
  );
  localparam int unsigned NumFunc = Cfg.num_func;
  localparam int unsigned NumPort = Cfg.num_ports;
  localparam int unsigned OutstW = AXI_ID_W + 1;
  // Register offsets (register map).
  localparam int unsigned A_STATUS = 'h040;
  localparam int unsigned A_CTRL = 'h044;
  localparam int unsigned A_EVEC = 'h048;
  localparam int unsigned A_CAUSE = 'h04C;
  localparam int unsigned A_COUNT = 'h050;
  localparam int unsigned A_MBCTRL = 'h05C;
  localparam int unsigned A_MBOUT = 'h080;
  localparam int unsigned A_MBIN = 'h0C0;
  localparam int unsigned A_TXQ = 'h840;
  localparam int unsigned A_RXQ = 'h844;
  localparam int unsigned A_STREAM = 'h848;
  localparam int unsigned A_CFG = 'h84C;
  localparam int unsigned A_FLR = 'h850;
  localparam int unsigned A_PFCTRL = 'h854;
  localparam int unsigned A_PFOUT = 'h980;

  logic core_clk = 1'b0;
  logic core_rst_n = 1'b0;
  always #1 core_clk = !core_clk;
  longint cyc = 0;
  always @(posedge core_clk) begin
    cyc <= cyc + 1;
    if (cyc > 1500000) $fatal(1, "watchdog: test did not finish");
  end

  // ---------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------
  logic                       req_valid;
  logic                       req_ready;
  ebt_reg_req_t               req;
  logic                       rsp_valid;
  ebt_reg_rsp_t               rsp;
  ebt_func_cfg_t              tbl         [NumFunc];
  logic                       err_valid;
  logic                       err_ready;
  ebt_fn_err_t                err;
  logic                       msi_valid;
  logic                       msi_ready;
  ebt_fn_msi_t                msi;
  logic                       flr_valid;
  logic                       flr_ready;
  logic          [FUNC_W-1:0] flr_func;
  logic                       flr_done;
  logic          [OutstW-1:0] rd_outst    [NumFunc];
  logic          [OutstW-1:0] wr_outst    [NumFunc];
  logic                       rx_idle     [NumFunc];
  logic                       tx_busy     [NumPort];
  logic                       scrub_valid;
  logic          [FUNC_W-1:0] scrub_func;
  logic                       cmpl_done;
  logic                       stats_done;

  ebt_fm #(
    .Cfg(Cfg)
  ) u_dut (
    .core_clk              (core_clk),
    .core_rst_n            (core_rst_n),
    .regs_fm_req_valid     (req_valid),
    .regs_fm_req_ready     (req_ready),
    .regs_fm_req           (req),
    .fm_regs_rsp_valid     (rsp_valid),
    .fm_regs_rsp           (rsp),
    .fm_all_func_cfg       (tbl),
    .qm_fm_fn_err_valid    (err_valid),
    .qm_fm_fn_err_ready    (err_ready),
    .qm_fm_fn_err          (err),
    .fm_cmpl_fn_msi_valid  (msi_valid),
    .fm_cmpl_fn_msi_ready  (msi_ready),
    .fm_cmpl_fn_msi        (msi),
    .cmpl_fm_msi_err_valid (1'b0),
    .cmpl_fm_msi_err_func  ('0),
    .fm_qm_flr_valid       (flr_valid),
    .fm_qm_flr_ready       (flr_ready),
    .fm_qm_flr_func        (flr_func),
    .qm_fm_flr_done        (flr_done),
    .axi_fm_rd_outst       (rd_outst),
    .axi_fm_wr_outst       (wr_outst),
    .rxbuf_fm_idle         (rx_idle),
    .txsched_fm_tx_busy    (tx_busy),
    .fm_all_flr_scrub_valid(scrub_valid),
    .fm_all_flr_scrub_func (scrub_func),
    .cmpl_fm_scrub_done    (cmpl_done),
    .stats_fm_scrub_done   (stats_done)
  );

  int unsigned errors = 0;
  function automatic void fail(string m);
    $display("[%0d] ERROR: %s", cyc, m);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------------------------
  // Register access, one at a time
  // ---------------------------------------------------------------------------------------
  task automatic acc(input bit wr, input int unsigned f, input int unsigned ofs,
                     input logic [31:0] d, output logic [31:0] r);
    int unsigned t;
    @(negedge core_clk);
    req_valid = 1'b1;
    req.wr    = wr;
    req.pf    = (ofs >= 'h800);
    req.func  = FUNC_W'(f);
    req.addr  = 12'(ofs);
    req.wdata = wr ? d : '0;
    req.wstrb = 4'hF;
    @(posedge core_clk);
    while (!req_ready) @(posedge core_clk);
    @(negedge core_clk);
    req_valid = 1'b0;
    t         = 0;
    while (!rsp_valid) begin
      @(posedge core_clk);
      if (++t > 10) $fatal(1, "register request not answered");
    end
    r = rsp.rdata;
    if (rsp.err) fail("register answer with error");
  endtask

  task automatic wr(int unsigned f, int unsigned ofs, logic [31:0] d);
    logic [31:0] r;
    acc(1'b1, f, ofs, d, r);
  endtask

  task automatic rd(input int unsigned f, input int unsigned ofs, output logic [31:0] r);
    acc(1'b0, f, ofs, '0, r);
  endtask

  task automatic expect_rd(int unsigned f, int unsigned ofs, logic [31:0] e, string what);
    logic [31:0] r;
    rd(f, ofs, r);
    if (r !== e)
      fail($sformatf("%s: function %0d offset %h reads %h, expected %h", what, f, ofs, r, e));
  endtask

  // ---------------------------------------------------------------------------------------
  // Models of the answering units
  // ---------------------------------------------------------------------------------------
  int n_qreq[NumFunc];  // queue scrub requests per function
  int order[$];  // functions in the order their resets began
  int cur = -1;  // function whose reset is under way (from qm's request)
  longint t_qdone;
  longint t_drained;  // drain condition of cur true since (-1: not)
  longint t_pulse;
  longint t_cmpl_ack;
  longint t_stats_ack;
  bit never_drain;  // the next reset's drain never completes
  bit hold_drain;  // the next reset's drain waits for release_drain()
  int qm_delay;
  int qdone_at;
  int drain_at;
  int cmpl_at;
  int stats_at;
  int n_pulse;
  int n_end;
  longint t_end;
  int msis[NumFunc][$];  // vectors of the event MSIs taken per function
  longint msi_t[NumFunc][$];
  logic [3:0] evec[NumFunc];  // model of FN_EVENT_VEC
  int ready_pct = 60;

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      flr_ready  <= 1'b0;
      flr_done   <= 1'b0;
      cmpl_done  <= 1'b0;
      stats_done <= 1'b0;
      msi_ready  <= 1'b0;
      qdone_at = -1;
      drain_at = -1;
      cmpl_at  = -1;
      stats_at = -1;
      qm_delay = 0;
    end else begin
      flr_done   <= 1'b0;
      cmpl_done  <= 1'b0;
      stats_done <= 1'b0;
      // qm: takes the request after a random delay, answers later.
      if (flr_valid && flr_ready) begin
        int f;
        f = int'(flr_func);
        if (!tbl[f].flr_active) fail("queue scrub request before the table shows flr_active");
        if (cur >= 0) fail("queue scrub request during another reset");
        for (int g = 0; g < NumFunc; g++)
        if (g != f && tbl[g].flr_active) fail("two functions in reset");
        n_qreq[f]++;
        order.push_back(f);
        cur         = f;
        qdone_at    = $urandom_range(300, 5);
        t_drained   = -1;
        t_pulse     = -1;
        t_cmpl_ack  = -1;
        t_stats_ack = -1;
        flr_ready <= 1'b0;
        qm_delay = $urandom_range(20);
      end else if (flr_valid) begin
        if (qm_delay > 0) qm_delay--;
        flr_ready <= (qm_delay == 0);
      end else begin
        flr_ready <= 1'b0;
      end
      if (qdone_at > 0) begin
        qdone_at--;
      end else if (qdone_at == 0) begin
        flr_done <= 1'b1;
        t_qdone  = cyc;
        qdone_at = -1;
        drain_at = (never_drain || hold_drain) ? -2 : $urandom_range(800);
      end
      // AXI counts and rxbuf idle of the function in reset clear drain_at cycles after done.
      if (drain_at > 0) begin
        drain_at--;
      end else if (drain_at == 0) begin
        rd_outst[cur] <= '0;
        wr_outst[cur] <= '0;
        rx_idle[cur]  <= 1'b1;
        for (int p = 0; p < NumPort; p++) tx_busy[p] <= 1'b0;
        drain_at = -1;
      end
      if (cur >= 0 && rd_outst[cur] == 0 && wr_outst[cur] == 0 && rx_idle[cur] &&
          !tx_any() && t_drained < 0 && t_qdone >= 0)
        t_drained = cyc;
      // Function scrub pulse: only after the drain (registered once) or the time limit.
      if (scrub_valid) begin
        n_pulse++;
        t_pulse = cyc;
        if (int'(scrub_func) != cur) fail("scrub pulse for another function");
        if (t_qdone < 0 || qdone_at >= 0) fail("scrub pulse before qm's done");
        if (!((t_drained >= 0 && cyc > t_drained) || (cyc - t_qdone >= longint'(FLR_DRAIN_CYCLES))))
          fail("scrub pulse before the drain ended");
        cmpl_at  = $urandom_range(200, 1);
        stats_at = $urandom_range(2 * Cfg.num_rxq + 50, 1);
      end
      if (cmpl_at > 0) begin
        cmpl_at--;
      end else if (cmpl_at == 0) begin
        cmpl_done <= 1'b1;
        t_cmpl_ack = cyc;
        cmpl_at    = -1;
      end
      if (stats_at > 0) begin
        stats_at--;
      end else if (stats_at == 0) begin
        stats_done <= 1'b1;
        t_stats_ack = cyc;
        stats_at    = -1;
      end
      // Event MSI sink.
      if (msi_valid && msi_ready) begin
        msis[int'(msi.func)].push_back(int'(msi.vector));
        msi_t[int'(msi.func)].push_back(cyc);
        if (int'(msi.func) < NumFunc && tbl[int'(msi.func)].flr_active)
          fail($sformatf("event MSI for function %0d in reset", msi.func));
      end
      msi_ready <= ($urandom_range(99) < ready_pct);
    end
  end

  // End of a reset: flr_active of cur falls, after both acknowledgements.
  logic [NumFunc-1:0] act_q;
  always @(posedge core_clk) begin
    for (int f = 0; f < NumFunc; f++) begin
      if (core_rst_n && act_q[f] && !tbl[f].flr_active) begin
        if (f != cur) fail("end of a reset of a function not in reset");
        if (t_cmpl_ack < 0 || t_stats_ack < 0 || t_pulse < 0)
          fail("reset ended before the scrub acknowledgements");
        n_end++;
        t_end   = cyc;
        cur     = -1;
        t_qdone = -1;
      end
      act_q[f] <= tbl[f].flr_active;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Scenario helpers
  // ---------------------------------------------------------------------------------------
  // Function state written before a reset: mailbox words both ways, both sends, an error.
  task automatic fill_state(int unsigned f);
    for (int w = 0; w < 16; w++) wr(f, A_MBOUT + 4 * w, 32'hA500_0000 | (f << 8) | w);
    for (int w = 0; w < 16; w++) wr(f, A_PFOUT + 4 * w, 32'h5A00_0000 | (f << 8) | w);
    wr(f, A_MBCTRL, 32'h1);  // function to PF: send
    wr(f, A_PFCTRL, 32'h1);  // PF to function: send
    @(negedge core_clk);
    err_valid = 1'b1;
    err.func  = FUNC_W'(f);
    err.cause = QERR_DESC_RD;
    @(posedge core_clk);
    while (!err_ready) @(posedge core_clk);
    @(negedge core_clk);
    err_valid = 1'b0;
    repeat (200) @(negedge core_clk);
  endtask

  function automatic bit tx_any();
    for (int p = 0; p < NumPort; p++) if (tx_busy[p]) return 1'b1;
    return 1'b0;
  endfunction

  // Outstanding work of f before its reset (cleared by the drain model).
  task automatic make_busy(int unsigned f);
    @(negedge core_clk);
    rd_outst[f] = OutstW'($urandom_range(30, 1));
    wr_outst[f] = OutstW'($urandom_range(30, 0));
    rx_idle[f]  = 1'b0;
    // a transmit job of the function in flight on one port (txsched's drain flag)
    if ($urandom_range(1)) tx_busy[$urandom_range(NumPort-1)] = 1'b1;
  endtask

  // Poll FN_FLR of f (PF region: FSEL's function is f) until done and not busy.
  task automatic wait_done(int unsigned f);
    logic   [31:0] r;
    longint        t0;
    t0 = cyc;
    forever begin
      rd(f, A_FLR, r);
      if (r[1] && !r[2]) break;
      repeat (50) @(negedge core_clk);
      if (cyc - t0 > 200000) begin
        fail($sformatf("reset of function %0d never done", f));
        break;
      end
    end
  endtask

  // Checks after the reset of f: the scrubbed state, the surviving table.
  task automatic check_after(int unsigned f, bit timeout, ebt_func_cfg_t tb0);
    logic [31:0] r;
    expect_rd(f, A_FLR, {28'd0, timeout, 1'b0, 1'b1, 1'b0}, "FN_FLR after the reset");
    expect_rd(f, A_STATUS, 32'h2, "FN_STATUS after the reset");
    expect_rd(f, A_CAUSE, 32'h0, "FN_ERR_CAUSE scrubbed");
    expect_rd(f, A_COUNT, 32'h0, "FN_ERR_COUNT scrubbed");
    expect_rd(f, A_EVEC, 32'h0, "FN_EVENT_VEC scrubbed");
    expect_rd(f, A_MBCTRL, 32'h0, "MBOX_CTRL scrubbed");
    expect_rd(f, A_PFCTRL, 32'h0, "MBOX_PF_CTRL scrubbed");
    for (int w = 0; w < 16; w++) begin
      expect_rd(f, A_MBOUT + 4 * w, 32'h0, "MBOX_OUT word scrubbed");
      expect_rd(f, A_MBIN + 4 * w, 32'h0, "MBOX_IN word scrubbed");
    end
    evec[f] = '0;
    rd(f, A_TXQ, r);
    if (r != {5'd0, tb0.txq_count, 6'd0, tb0.txq_base}) fail("FN_TXQ did not survive");
    rd(f, A_RXQ, r);
    if (r != {5'd0, tb0.rxq_count, 6'd0, tb0.rxq_base}) fail("FN_RXQ did not survive");
    rd(f, A_STREAM, r);
    if (r != 32'(tb0.stream_id)) fail("FN_STREAM did not survive");
    rd(f, A_CFG, r);
    if (r != {30'd0, tb0.rx_discard, tb0.enable}) fail("FN_CFG did not survive");
    if (tbl[f] != tb0) fail("function table entry changed");
  endtask

  // Another function's state is untouched by f's reset.
  task automatic check_other(int unsigned g);
    expect_rd(g, A_MBOUT + 8, 32'hA500_0000 | (g << 8) | 2, "other function's mailbox word");
    expect_rd(g, A_MBIN + 12, 32'h5A00_0000 | (g << 8) | 3, "other function's incoming word");
    expect_rd(g, A_EVEC, 32'(evec[g]), "other function's event vector");
    expect_rd(g, A_COUNT, 32'h1, "other function's error count");
  endtask

  // One reset of f requested by the PF (or by f itself), with absorbed requests meanwhile.
  task automatic one_reset(int unsigned f, bit by_self, bit timeout, bit absorb);
    ebt_func_cfg_t        tb0;
    int                   nq0;
    int                   npf0;
    int                   nf0;
    logic          [ 3:0] pfvec;
    logic          [31:0] r;
    tb0         = tbl[f];
    nq0         = n_qreq[f];
    npf0        = msis[0].size();
    nf0         = msis[f].size();
    never_drain = timeout;
    hold_drain  = absorb;
    make_busy(f);
    if (by_self) wr(f, A_CTRL, 32'h1);
    else wr(f, A_FLR, 32'h1);
    // Busy at once, done cleared by the request.
    rd(f, A_FLR, r);
    if (r[2:1] != 2'b10) fail($sformatf("FN_FLR %h right after the request", r));
    if (absorb) begin
      // Requests while it is under way are absorbed; its events (a queue error, a mailbox
      // message to it) raise no MSI and are scrubbed. The drain waits meanwhile.
      while (t_qdone < 0 || cur != int'(f)) @(negedge core_clk);
      wr(f, A_CTRL, 32'h1);
      wr(f, A_FLR, 32'h1);
      if (f != 0) wr(f, A_PFCTRL, 32'h1);
      @(negedge core_clk);
      err_valid = 1'b1;
      err.func  = FUNC_W'(f);
      err.cause = QERR_PAY_RD;
      @(posedge core_clk);
      while (!err_ready) @(posedge core_clk);
      @(negedge core_clk);
      err_valid = 1'b0;
      repeat (50) @(negedge core_clk);
      rd(f, A_FLR, r);
      if (r[2:1] != 2'b10) fail($sformatf("FN_FLR %h during the reset", r));
      rd(f, A_STATUS, r);
      if (r[1:0] != 2'b01) fail($sformatf("FN_STATUS %h during the reset", r));
      drain_at = $urandom_range(20);
    end
    pfvec = (f == 0) ? 4'd0 : evec[0];
    wait_done(f);
    repeat (400) @(negedge core_clk);
    if (n_qreq[f] != nq0 + 1)
      fail($sformatf("function %0d: %0d resets for one", f, n_qreq[f] - nq0));
    if (msis[f].size() != nf0 && f != 0) fail("event MSI for the function in reset");
    if (msis[0].size() != npf0 + 1)
      fail($sformatf("%0d event MSIs to the PF for one reset", msis[0].size() - npf0));
    else if (msis[0][npf0] != int'(pfvec)) fail("PF's event MSI on the wrong vector");
    else if (msi_t[0][npf0] < t_end) fail("PF's event MSI before the end of the reset");
    check_after(f, timeout, tb0);
    never_drain = 1'b0;
    hold_drain  = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------
  initial begin
    int unsigned        seed;
    int                 g;
    int                 fa;
    logic        [31:0] r;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    req_valid   = 1'b0;
    req         = '0;
    err_valid   = 1'b0;
    err         = '0;
    never_drain = 1'b0;
    hold_drain  = 1'b0;
    n_pulse     = 0;
    n_end       = 0;
    t_qdone     = -1;
    for (int f = 0; f < NumFunc; f++) begin
      rd_outst[f] = '0;
      wr_outst[f] = '0;
      rx_idle[f]  = 1'b1;
      n_qreq[f]   = 0;
    end
    for (int p = 0; p < NumPort; p++) tx_busy[p] = 1'b0;
    repeat (5) @(posedge core_clk);
    core_rst_n = 1'b1;
    repeat (3) @(negedge core_clk);
    // Function table and event vectors; every function holds mailbox state and one error.
    for (int f = 0; f < NumFunc; f++) begin
      wr(f, A_TXQ, {5'd0, 11'(2), 6'd0, 10'(2 * f)});
      wr(f, A_RXQ, {5'd0, 11'(3), 6'd0, 10'(3 * f)});
      wr(f, A_STREAM, 32'(16'h7000 + f));
      wr(f, A_CFG, 32'h1 | ((f % 2) << 1));
      evec[f] = 4'($urandom_range(15, 1));
      wr(f, A_EVEC, 32'(evec[f]));
    end
    for (int f = 0; f < NumFunc; f++) fill_state(f);
    repeat (500) @(negedge core_clk);
    // A: one function, with absorbed requests and events during its reset.
    fa = $urandom_range(NumFunc - 1, 1);
    g  = (fa == 1) ? 2 : 1;
    one_reset(fa, 1'b0, 1'b0, 1'b1);
    check_other(g);
    // The function's own request (FN_CTRL), after new state.
    fill_state(fa);
    wr(fa, A_EVEC, 32'(evec[fa]));
    one_reset(fa, 1'b1, 1'b0, 1'b0);
    check_other(g);
    // B: several functions requested back to back are served one at a time, lowest first
    // once the first is under way.
    begin
      int fs [3];
      int n0;
      fs[0] = NumFunc - 1;
      fs[1] = 2;
      fs[2] = 1;
      n0    = order.size();
      foreach (fs[i]) make_busy(fs[i]);
      foreach (fs[i]) wr(fs[i], A_FLR, 32'h1);
      foreach (fs[i]) begin
        rd(fs[i], A_FLR, r);
        if (!r[2]) fail($sformatf("function %0d not busy while queued", fs[i]));
      end
      foreach (fs[i]) wait_done(fs[i]);
      repeat (200) @(negedge core_clk);
      if (order.size() != n0 + 3 || order[n0] != fs[0] || order[n0+1] != 1 || order[n0+2] != 2)
        fail($sformatf("queued resets served in order %p", order));
      foreach (fs[i]) expect_rd(fs[i], A_FLR, 32'h2, "FN_FLR of a queued reset");
    end
    // C: the drain never completes: the reset goes on after FLR_DRAIN_CYCLES, timeout set;
    // the next reset of the function clears it.
    one_reset(g, 1'b0, 1'b1, 1'b0);
    if (t_pulse - t_qdone < 0) fail("timeout reset ended without a pulse");
    one_reset(g, 1'b0, 1'b0, 1'b0);
    // D: the PF resets itself.
    fill_state(0);
    one_reset(0, 1'b1, 1'b0, 1'b1);
    if (n_pulse != n_end || n_end != order.size()) fail("pulses, ends and resets differ");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("resets %0d (order %p), event MSIs to the PF %0d", n_end, order, msis[0].size());
    $display("TEST PASSED");
    $finish;
  end
endmodule
