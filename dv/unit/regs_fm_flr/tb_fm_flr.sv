// tb_fm_flr: unit test of the function-level reset sequence of ebt_fm.
// Function: drives ebt_fm's register bus and models the units that answer resets, as the
//           interface specification defines them: qm (one walk at a time, takes a request
//           after a random delay and pulses its done later), the AXI unit's per-function
//           outstanding counts, rxbuf's idle and txsched's busy bits per function (drained at
//           a random time after qm's done, or never), stats (one walk per scrub pulse, in
//           order), cmpl (answers each function after its own random delay, naming it, in
//           any order), rxclass (busy for a random time from flr_active's rise) and an event
//           MSI sink with random ready. Per function it checks the order of the steps
//           (flr_active before the queue scrub request, the scrub pulse only after the
//           function's own drain or FLR_DRAIN_CYCLES, done only after its answers), absorbed
//           requests, the timeout, the FN_FLR and FN_STATUS bits, the function scrub and the
//           surviving table; with several functions at once, that they run concurrently (a
//           function whose drain never ends holds no other one, whose done comes within the
//           unit bound and with its timeout clear) and, with every function at once, that
//           all end with the right timeout bits.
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
  logic req_valid;
  logic req_ready;
  ebt_reg_req_t req;
  logic rsp_valid;
  ebt_reg_rsp_t rsp;
  ebt_func_cfg_t tbl[NumFunc];
  logic err_valid;
  logic err_ready;
  ebt_fn_err_t err;
  logic msi_valid;
  logic msi_ready;
  ebt_fn_msi_t msi;
  logic flr_valid;
  logic flr_ready;
  logic [FUNC_W-1:0] flr_func;
  logic flr_done;
  logic [OutstW-1:0] rd_outst[NumFunc];
  logic [OutstW-1:0] wr_outst[NumFunc];
  logic rx_idle[NumFunc];
  logic [NumFunc-1:0] tx_busy[NumPort];
  logic [NumFunc-1:0] tx_busy_any;  // transmit work in txdma, of either port's jobs
  logic [NumFunc-1:0] rxc_busy;
  logic scrub_valid;
  logic [FUNC_W-1:0] scrub_func;
  logic scrub_tmo;
  logic cmpl_done;
  logic [FUNC_W-1:0] cmpl_done_func;
  logic stats_done;

  ebt_fm #(
    .Cfg(Cfg)
  ) u_dut (
    .core_clk               (core_clk),
    .core_rst_n             (core_rst_n),
    .regs_fm_req_valid      (req_valid),
    .regs_fm_req_ready      (req_ready),
    .regs_fm_req            (req),
    .fm_regs_rsp_valid      (rsp_valid),
    .fm_regs_rsp            (rsp),
    .fm_all_func_cfg        (tbl),
    .qm_fm_fn_err_valid     (err_valid),
    .qm_fm_fn_err_ready     (err_ready),
    .qm_fm_fn_err           (err),
    .fm_cmpl_fn_msi_valid   (msi_valid),
    .fm_cmpl_fn_msi_ready   (msi_ready),
    .fm_cmpl_fn_msi         (msi),
    .cmpl_fm_msi_err_valid  (1'b0),
    .cmpl_fm_msi_err_func   ('0),
    .fm_qm_flr_valid        (flr_valid),
    .fm_qm_flr_ready        (flr_ready),
    .fm_qm_flr_func         (flr_func),
    .qm_fm_flr_done         (flr_done),
    .axi_fm_rd_outst        (rd_outst),
    .axi_fm_wr_outst        (wr_outst),
    .rxbuf_fm_idle          (rx_idle),
    .txdma_fm_tx_busy       (tx_busy_any),
    .fm_txdma_flr_walked    (),
    .rxclass_fm_scrub_busy  (rxc_busy),
    .fm_all_flr_scrub_valid (scrub_valid),
    .fm_all_flr_scrub_func  (scrub_func),
    .fm_all_flr_scrub_tmo   (scrub_tmo),
    .cmpl_fm_scrub_done     (cmpl_done),
    .cmpl_fm_scrub_done_func(cmpl_done_func),
    .stats_fm_scrub_done    (stats_done)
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
  // Models of the answering units, state per function
  // ---------------------------------------------------------------------------------------
  localparam int unsigned StatsMax = 2 * Cfg.num_rxq + 50;  // stats walk, model delay
  localparam int unsigned CmplMax = 200;  // cmpl answer, model delay
  localparam int unsigned RxcMax = 100;  // rxclass walk, model delay
  int n_qreq[NumFunc];  // queue scrub requests per function
  int order[$];  // functions in the order qm took their walks
  int qm_cur = -1;  // function whose queue walk qm runs
  longint t_req[NumFunc];  // its request (the FN_FLR or FN_CTRL write)
  longint t_qdone[NumFunc];
  longint t_drained[NumFunc];  // drain condition of f true since (-1: not)
  longint t_pulse[NumFunc];
  longint t_cmpl_ack[NumFunc];
  longint t_stats_ack[NumFunc];
  longint t_end[NumFunc];
  bit pulse_tmo[NumFunc];
  bit never_drain[NumFunc];  // the reset's drain never completes
  bit hold_drain[NumFunc];  // the reset's drain waits for the scenario
  int drain_at[NumFunc];
  int cmpl_at[NumFunc];
  int rxc_at[NumFunc];
  int qm_delay;
  int qdone_at;
  int stats_at;
  int stats_f;
  int n_pulse;
  int n_end;
  int msis[NumFunc][$];  // vectors of the event MSIs taken per function
  longint msi_t[NumFunc][$];
  logic [3:0] evec[NumFunc];  // model of FN_EVENT_VEC
  int ready_pct = 60;
  logic [NumFunc-1:0] act_m;  // flr_active as seen one cycle before

  always_comb begin
    tx_busy_any = '0;
    for (int p = 0; p < NumPort; p++) tx_busy_any = tx_busy_any | tx_busy[p];
  end

  function automatic bit tx_any(int unsigned f);
    for (int p = 0; p < NumPort; p++) if (tx_busy[p][f]) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      flr_ready  <= 1'b0;
      flr_done   <= 1'b0;
      cmpl_done  <= 1'b0;
      stats_done <= 1'b0;
      msi_ready  <= 1'b0;
      rxc_busy   <= '0;
      qdone_at = -1;
      stats_at = -1;
      qm_delay = 0;
      for (int f = 0; f < NumFunc; f++) begin
        drain_at[f] = -1;
        cmpl_at[f]  = -1;
        rxc_at[f]   = -1;
      end
    end else begin
      bit cmpl_sent;
      flr_done   <= 1'b0;
      cmpl_done  <= 1'b0;
      stats_done <= 1'b0;
      // qm: one walk at a time; takes the request after a random delay, answers later.
      if (flr_valid && flr_ready) begin
        int f;
        f = int'(flr_func);
        if (!tbl[f].flr_active) fail("queue scrub request before the table shows flr_active");
        if (qm_cur >= 0) fail("queue scrub request during another walk");
        if (t_qdone[f] >= 0) fail("second queue scrub request in one reset");
        n_qreq[f]++;
        order.push_back(f);
        qm_cur         = f;
        qdone_at       = $urandom_range(300, 5);
        t_drained[f]   = -1;
        t_pulse[f]     = -1;
        t_cmpl_ack[f]  = -1;
        t_stats_ack[f] = -1;
        flr_ready <= 1'b0;
        qm_delay = $urandom_range(20);
      end else if (flr_valid && qm_cur < 0) begin
        if (qm_delay > 0) qm_delay--;
        flr_ready <= (qm_delay == 0);
      end else begin
        flr_ready <= 1'b0;
      end
      if (qdone_at > 0) begin
        qdone_at--;
      end else if (qdone_at == 0) begin
        flr_done <= 1'b1;
        t_qdone[qm_cur]  = cyc;
        drain_at[qm_cur] = (never_drain[qm_cur] || hold_drain[qm_cur]) ? -2 : $urandom_range(800);
        qm_cur           = -1;
        qdone_at         = -1;
      end
      // Each function's AXI counts, rxbuf idle and TX busy clear drain_at cycles after done.
      for (int f = 0; f < NumFunc; f++) begin
        if (drain_at[f] > 0) begin
          drain_at[f]--;
        end else if (drain_at[f] == 0) begin
          rd_outst[f] <= '0;
          wr_outst[f] <= '0;
          rx_idle[f]  <= 1'b1;
          for (int p = 0; p < NumPort; p++) tx_busy[p][f] <= 1'b0;
          drain_at[f] = -1;
        end
        if (rd_outst[f] == 0 && wr_outst[f] == 0 && rx_idle[f] && !tx_any(
            f
          ) && t_drained[f] < 0 && t_qdone[f] >= 0)
          t_drained[f] = cyc;
      end
      // Function scrub pulse: only after the function's own drain or its time limit, and
      // only once the previous slot's stats walk has been answered.
      if (scrub_valid) begin
        int f;
        f = int'(scrub_func);
        n_pulse++;
        t_pulse[f]   = cyc;
        pulse_tmo[f] = scrub_tmo;
        if (!tbl[f].flr_active) fail("scrub pulse for a function not in reset");
        if (t_qdone[f] < 0) fail("scrub pulse before qm's done");
        if (!((t_drained[f] >= 0 && cyc > t_drained[f])
            || (cyc - t_qdone[f] >= longint'(FLR_DRAIN_CYCLES))))
          fail("scrub pulse before the drain ended");
        if (scrub_tmo != (t_drained[f] < 0)) fail("scrub timeout flag wrong");
        if (stats_at >= 0) fail("scrub pulse while stats walks another function");
        if (cmpl_at[f] >= 0) fail("second cmpl scrub request of a function");
        cmpl_at[f] = $urandom_range(CmplMax, 1);
        stats_at   = $urandom_range(StatsMax, 1);
        stats_f    = f;
      end
      if (stats_at > 0) begin
        stats_at--;
      end else if (stats_at == 0) begin
        stats_done <= 1'b1;
        t_stats_ack[stats_f] = cyc;
        stats_at             = -1;
      end
      // cmpl: each function on its own delay, one answer per cycle.
      cmpl_sent = 1'b0;
      for (int f = 0; f < NumFunc; f++) begin
        if (cmpl_at[f] > 0) begin
          cmpl_at[f]--;
        end else if (cmpl_at[f] == 0 && !cmpl_sent) begin
          cmpl_done      <= 1'b1;
          cmpl_done_func <= FUNC_W'(f);
          t_cmpl_ack[f] = cyc;
          cmpl_at[f]    = -1;
          cmpl_sent     = 1'b1;
        end
      end
      // rxclass: busy from the rise of flr_active for a random time.
      for (int f = 0; f < NumFunc; f++) begin
        if (tbl[f].flr_active && !act_m[f]) begin
          rxc_at[f] = $urandom_range(RxcMax);
          rxc_busy[f] <= 1'b1;
        end else if (rxc_at[f] > 0) begin
          rxc_at[f]--;
        end else if (rxc_at[f] == 0) begin
          rxc_busy[f] <= 1'b0;
          rxc_at[f] = -1;
        end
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

  // End of a reset: flr_active of f falls, after its answers.
  always @(posedge core_clk) begin
    for (int f = 0; f < NumFunc; f++) begin
      if (core_rst_n && act_m[f] && !tbl[f].flr_active) begin
        if (t_cmpl_ack[f] < 0 || t_stats_ack[f] < 0 || t_pulse[f] < 0)
          fail($sformatf("reset of function %0d ended before its scrub answers", f));
        if (rxc_busy[f] || rxc_at[f] >= 0)
          fail($sformatf("reset of function %0d ended during rxclass' walk", f));
        n_end++;
        t_end[f] = cyc;
      end
    end
    for (int f = 0; f < NumFunc; f++) act_m[f] <= tbl[f].flr_active;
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

  // Outstanding work of f before its reset (cleared by the drain model).
  task automatic make_busy(int unsigned f);
    @(negedge core_clk);
    rd_outst[f] = OutstW'($urandom_range(30, 1));
    wr_outst[f] = OutstW'($urandom_range(30, 0));
    rx_idle[f]  = 1'b0;
    // a transmit job of the function in flight on one port (txsched's drain flag)
    if ($urandom_range(1)) tx_busy[$urandom_range(NumPort-1)][f] = 1'b1;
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
    // FN_FLR can show done a cycle or two before the end is recorded (the function table's
    // flr_active, seen through act_m): wait for the record.
    while (act_m[f]) @(negedge core_clk);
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

  // Start a reset of f (by the PF, or by f itself) with its work outstanding.
  task automatic start_reset(int unsigned f, bit by_self, bit timeout, bit hold);
    logic [31:0] r;
    never_drain[f] = timeout;
    hold_drain[f]  = hold;
    make_busy(f);
    t_req[f]   = cyc;
    t_qdone[f] = -1;
    if (by_self) wr(f, A_CTRL, 32'h1);
    else wr(f, A_FLR, 32'h1);
    // Busy at once, done cleared by the request.
    rd(f, A_FLR, r);
    if (r[2:1] != 2'b10) fail($sformatf("FN_FLR %h of function %0d after the request", r, f));
  endtask

  // One reset of f requested by the PF (or by f itself), with absorbed requests meanwhile.
  task automatic one_reset(int unsigned f, bit by_self, bit timeout, bit absorb);
    ebt_func_cfg_t        tb0;
    int                   nq0;
    int                   npf0;
    int                   nf0;
    logic          [ 3:0] pfvec;
    logic          [31:0] r;
    tb0  = tbl[f];
    nq0  = n_qreq[f];
    npf0 = msis[0].size();
    nf0  = msis[f].size();
    start_reset(f, by_self, timeout, absorb);
    if (absorb) begin
      // Requests while it is under way are absorbed; its events (a queue error, a mailbox
      // message to it) raise no MSI and are scrubbed. The drain waits meanwhile.
      while (t_qdone[f] < 0) @(negedge core_clk);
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
      drain_at[f] = $urandom_range(20);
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
    else if (msi_t[0][npf0] < t_end[f]) fail("PF's event MSI before the end of the reset");
    check_after(f, timeout, tb0);
    never_drain[f] = 1'b0;
    hold_drain[f]  = 1'b0;
  endtask

  // Unit bound of a reset among n at once, from the later of its request and its drain:
  // the walks of qm ahead of it (the model's 300 + 20 cycles each), the slots ahead of it
  // (the stats model's delay, fm's own 32-cycle walk and hand-over), cmpl's delay, and
  // register stages.
  function automatic longint unit_bound(int n);
    return longint'(n) * (300 + 20 + 8) + longint'(n) * (StatsMax + 48) + CmplMax + RxcMax + 64;
  endfunction

  // Several functions at once: the first one's drain never ends (timeout); the others
  // end on their own time, with the timeout bit clear, while it still waits.
  task automatic concurrent(int fs[$]);
    ebt_func_cfg_t tb0   [NumFunc];
    int            stuck;
    longint        own;
    int            npf0;
    stuck = fs[0];
    npf0  = msis[0].size();
    foreach (fs[i]) tb0[fs[i]] = tbl[fs[i]];
    foreach (fs[i]) start_reset(fs[i], 1'b0, (i == 0), 1'b0);
    for (int i = 1; i < fs.size(); i++) wait_done(fs[i]);
    if (!tbl[stuck].flr_active) fail("the stuck function ended before the others");
    for (int i = 1; i < fs.size(); i++) begin
      int f;
      f   = fs[i];
      own = (t_drained[f] > t_req[f]) ? t_drained[f] : t_req[f];
      if (t_end[f] - own > unit_bound(fs.size()))
        fail($sformatf(
             "function %0d: done %0d cycles after its own drain, bound %0d",
             f,
             t_end[f] - own,
             unit_bound(
               fs.size()
             )
             ));
      check_after(f, 1'b0, tb0[f]);
    end
    wait_done(stuck);
    if (t_end[stuck] - t_qdone[stuck] < longint'(FLR_DRAIN_CYCLES) && t_qdone[stuck] >= 0)
      fail($sformatf(
           "stuck function %0d ended early: request %0d, qm done %0d, drained %0d, done %0d",
           stuck,
           t_req[stuck],
           t_qdone[stuck],
           t_drained[stuck],
           t_end[stuck]
           ));
    check_after(stuck, 1'b1, tb0[stuck]);
    repeat (400) @(negedge core_clk);
    // End-of-reset MSIs to the PF coalesce: at least one, at most one per reset, the last
    // after the last end.
    if (msis[0].size() == npf0 || msis[0].size() > npf0 + fs.size())
      fail($sformatf("%0d event MSIs to the PF for %0d resets", msis[0].size() - npf0, fs.size()));
    else if (msi_t[0][msis[0].size()-1] < t_end[stuck]) fail("no PF event MSI after the last end");
    foreach (fs[i]) never_drain[fs[i]] = 1'b0;
  endtask

  // Every function at once (the PF by its own FN_CTRL, last), random drains, none stuck.
  task automatic all_at_once();
    ebt_func_cfg_t tb0 [NumFunc];
    longint        own;
    for (int f = 0; f < NumFunc; f++) tb0[f] = tbl[f];
    for (int f = NumFunc - 1; f >= 0; f--) start_reset(f, (f == 0), 1'b0, 1'b0);
    for (int f = 0; f < NumFunc; f++) wait_done(f);
    for (int f = 0; f < NumFunc; f++) begin
      own = (t_drained[f] > t_req[f]) ? t_drained[f] : t_req[f];
      if (t_end[f] - own > unit_bound(NumFunc))
        fail($sformatf(
             "function %0d: done %0d cycles after its own drain, bound %0d",
             f,
             t_end[f] - own,
             unit_bound(
               NumFunc
             )
             ));
    end
    for (int f = 1; f < NumFunc; f++) check_after(f, 1'b0, tb0[f]);
    // The PF's own state: FN_FLR of function 0 after its reset.
    expect_rd(0, A_FLR, 32'h2, "FN_FLR of the PF after every function's reset");
    for (int f = 0; f < NumFunc; f++) evec[f] = '0;
  endtask

  // ---------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    int          g;
    int          fa;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    req_valid = 1'b0;
    req       = '0;
    err_valid = 1'b0;
    err       = '0;
    n_pulse   = 0;
    n_end     = 0;
    for (int f = 0; f < NumFunc; f++) begin
      rd_outst[f]    = '0;
      wr_outst[f]    = '0;
      rx_idle[f]     = 1'b1;
      n_qreq[f]      = 0;
      never_drain[f] = 1'b0;
      hold_drain[f]  = 1'b0;
      t_qdone[f]     = -1;
      t_drained[f]   = -1;
      t_end[f]       = -1;
    end
    for (int p = 0; p < NumPort; p++) tx_busy[p] = '0;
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
    // B: three functions at once, the first stuck in its drain: the others are not held.
    fill_state(fa);
    wr(fa, A_EVEC, 32'(evec[fa]));
    begin
      int fs[$];
      fs = '{NumFunc - 1, 2, 1};
      concurrent(fs);
    end
    // C: the drain never completes: the reset goes on after FLR_DRAIN_CYCLES, timeout set;
    // the next reset of the function clears it.
    fill_state(g);
    wr(g, A_EVEC, 32'(evec[g]));
    one_reset(g, 1'b0, 1'b1, 1'b0);
    if (t_pulse[g] - t_qdone[g] < 0) fail("timeout reset ended without a pulse");
    one_reset(g, 1'b0, 1'b0, 1'b0);
    // D: the PF resets itself.
    fill_state(0);
    one_reset(0, 1'b1, 1'b0, 1'b1);
    // E: every function at once.
    all_at_once();
    if (n_pulse != n_end || n_end != order.size()) fail("pulses, ends and resets differ");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("resets %0d (qm order %p), event MSIs to the PF %0d", n_end, order, msis[0].size());
    $display("TEST PASSED");
    $finish;
  end
endmodule
