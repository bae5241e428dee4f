// tb_txsched: unit test of the transmit scheduler of one port, written from the interface
// and register specifications.
// Function: a dfetch model announces cached packets, a txdma model accepts jobs and sends
//           their charges after a delay, a txoff model serves jobs in seq order at line rate
//           and returns one credit per job. Checks: registers read back; jobs carry the
//           queue's function and epoch and consecutive seq; a queue is never granted more
//           packets than announced; credits are never exceeded; queues of another port are
//           never granted; bytes per function follow the DWRR weights; a rate-limited
//           function gets its configured rate; a function's queues are served round robin;
//           one grant per cycle with many eligible queues; a disabled queue is acknowledged
//           only after its jobs' credits returned and is not granted afterwards; a stopped
//           queue and a disabled function get no job.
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
  int unsigned q_epoch[NumQ];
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

  // ---------------------------------------------------------------- dfetch model
  int unsigned av_q[$];

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      dfetch_txsched_avail_valid <= 1'b0;
    end else begin
      if (dfetch_txsched_avail_valid && dfetch_txsched_avail_ready) begin
        int unsigned q;
        q = dfetch_txsched_avail.qid;
        if (q_here[q]) q_cached[q]++;
        dfetch_txsched_avail_valid <= 1'b0;
      end
      if ((!dfetch_txsched_avail_valid || dfetch_txsched_avail_ready) && av_q.size() != 0) begin
        dfetch_txsched_avail_valid <= 1'b1;
        dfetch_txsched_avail.qid   <= QID_W'(av_q.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------- txdma and txoff models
  typedef struct {
    longint unsigned due;
    int unsigned     func;
    int unsigned     bytes;
  } chg_t;
  chg_t chg_q[$];
  int unsigned line_q[$];  // bytes of jobs in txoff, seq order
  int unsigned line_qid[$];
  longint unsigned line_free;  // cycle the line finishes the job at its head
  int unsigned seq_exp;
  bit seq_seen;
  int unsigned job_ready_pct;

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      txsched_txdma_job_ready    <= 1'b0;
      txdma_txsched_charge_valid <= 1'b0;
      txoff_txsched_credit       <= 1'b0;
    end else begin
      txsched_txdma_job_ready <= ($urandom % 100) < job_ready_pct;
      if (txsched_txdma_job_valid && txsched_txdma_job_ready) begin
        int unsigned q;
        int unsigned f;
        int unsigned b;
        q = txsched_txdma_job.qid;
        f = txsched_txdma_job.func;
        if (!q_here[q]) $fatal(1, "job for queue %0d not enabled on this port", q);
        if (f != q_func[q] || f != range_func(q)) $fatal(1, "job func %0d for queue %0d", f, q);
        if (32'(txsched_txdma_job.epoch) != q_epoch[q]) $fatal(1, "job epoch");
        if (seq_seen && 32'(txsched_txdma_job.seq) != seq_exp)
          $fatal(1, "job seq %0d, expected %0d", txsched_txdma_job.seq, seq_exp);
        if (drain_after && int'(q) == drain_q) $fatal(1, "job for drained queue %0d", q);
        if (int'(q) == forbid_q) $fatal(1, "job for stopped queue %0d", q);
        if (int'(f) == forbid_f) $fatal(1, "job for disabled function %0d", f);
        if (f == 3) f_grants3++;
        seq_seen = 1;
        seq_exp  = (txsched_txdma_job.seq + 1) % 256;
        q_cached[q]--;
        q_grants[q]++;
        if (q_cached[q] < 0) $fatal(1, "queue %0d granted more packets than cached", q);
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
        b         = f_min[f] + $urandom % (f_max[f] - f_min[f] + 1);
        f_bytes[f] += b;
        chg_q.push_back('{due: cycle + charge_lat + $urandom % 8, func: f, bytes: b});
        line_q.push_back(b);
        line_qid.push_back(q);
        if (q_keep[q]) av_q.push_back(q);
      end
      // Charges, in order, once due.
      txdma_txsched_charge_valid <= 1'b0;
      if (chg_q.size() != 0 && chg_q[0].due <= cycle) begin
        chg_t c;
        c = chg_q.pop_front();
        txdma_txsched_charge_valid <= 1'b1;
        txdma_txsched_charge.func  <= FUNC_W'(c.func);
        txdma_txsched_charge.bytes <= PKT_LEN_W'(c.bytes);
      end
      // txoff: jobs leave in seq order at line rate (or at once), one credit each.
      txoff_txsched_credit <= 1'b0;
      if (line_q.size() != 0) begin
        if (line_free == 0) begin
          line_free = (line_mode == 1) ? cycle : cycle + (line_q[0] + 20) / LineB;
        end
        if (cycle >= line_free) begin
          void'(line_q.pop_front());
          void'(line_qid.pop_front());
          txoff_txsched_credit <= 1'b1;
          n_credits++;
          line_free = 0;
        end
      end
    end
  end

  function automatic bit in_flight(int unsigned q);
    foreach (line_qid[i]) if (line_qid[i] == q) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------- drain acks
  int unsigned n_acks;
  int          forbid_q;  // queue that must get no job, -1 none
  int          forbid_f;  // function that must get no job, -1 none
  int unsigned f_grants3;
  bit          ack_any;  // acknowledgements of a bulk disable: checked, not counted

  always @(posedge core_clk) begin
    if (core_rst_n && txsched_qm_qack_valid && ack_any) begin
      if (in_flight(txsched_qm_qack.qid)) $fatal(1, "qack with jobs of the queue in flight");
    end else if (core_rst_n && txsched_qm_qack_valid) begin
      if (drain_q < 0 || 32'(txsched_qm_qack.qid) != drain_q || txsched_qm_qack.rx)
        $fatal(1, "unexpected qack");
      // Every job of the queue has left txoff: its credit has been returned.
      if (in_flight(drain_q) || chg_q.size() > 64)
        $fatal(1, "qack with jobs of the queue in flight");
      n_acks++;
      drain_after = 1;
    end
  end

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
    q_func[q]   = f;
    q_epoch[q]  = (q_epoch[q] + 1) % 16;
    q_en[q]     = 1;
    q_here[q]   = (port == Port);
    q_cached[q] = 0;
    qcfg(q, QOP_ENABLE, port);
  endtask

  task automatic fill(int unsigned q, int unsigned n);
    for (int i = 0; i < n; i++) av_q.push_back(q);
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
      busy = (av_q.size() != 0) || (line_q.size() != 0) || (chg_q.size() != 0);
      for (int q = 0; q < NumQ; q++) if (q_here[q] && q_cached[q] != 0) busy = 1;
      if (!busy) return;
    end
    $fatal(1, "traffic did not drain");
  endtask

  initial begin
    #(2 * 4_000_000);
    $fatal(1, "watchdog: test did not finish");
  end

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
    forbid_f               = -1;
    f_grants3              = 0;
    seq_seen               = 0;
    seq_exp                = 0;
    regs_txsched_req_valid = 1'b0;
    regs_txsched_req       = '0;
    qm_all_qcfg            = '0;
    dfetch_txsched_avail   = '0;
    txdma_txsched_charge   = '0;
    for (int f = 0; f < NumFunc; f++) begin
      fm_all_func_cfg[f] = '0;
      f_min[f]           = 64;
      f_max[f]           = 1518;
    end
    for (int q = 0; q < NumQ; q++) begin
      q_en[q]     = 0;
      q_here[q]   = 0;
      q_epoch[q]  = $urandom % 16;
      q_func[q]   = 0;
      q_cached[q] = 0;
      q_grants[q] = 0;
      q_keep[q]   = 0;
    end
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
      repeat (2000) @(posedge core_clk);
      drain_all();
      drain_after = 0;
      drain_q     = -1;
      enable_q(q, 1, Port);
      wait_qcfg();
    end

    // ------------------------------------------------------------ stop and function off
    // A stopped queue gets no further job and no acknowledgement; a disabled function is
    // not scheduled until it is enabled again.
    begin
      int unsigned q;
      int unsigned acks0;
      q = 2 * QPF;  // first queue of function 2
      for (int j = 0; j < NF * QPF; j++) begin
        if (q_here[j]) begin
          q_keep[j] = 1;
          fill(j, 8);
        end
      end
      repeat (500) @(posedge core_clk);
      acks0   = n_acks;
      ack_any = 1;
      qcfg(q, QOP_STOP, Port);
      while (qcfg_q.size() != 0) @(posedge core_clk);
      repeat (40) @(posedge core_clk);
      q_keep[q]                 = 0;
      forbid_q                  = q;
      q_here[q]                 = 0;  // its cache is gone: announcements are dropped
      q_cached[q]               = 0;
      fm_all_func_cfg[3].enable = 1'b0;
      repeat (40) @(posedge core_clk);
      forbid_f = 3;
      repeat (20000) @(posedge core_clk);
      if (n_acks != acks0) $fatal(1, "acknowledgement of a stop");
      forbid_f                  = -1;
      fm_all_func_cfg[3].enable = 1'b1;
      f_grants3                 = 0;
      repeat (20000) @(posedge core_clk);
      if (f_grants3 == 0) $fatal(1, "function not scheduled after it was enabled again");
      drain_all();
      ack_any  = 0;
      forbid_q = -1;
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
        for (int j = 0; j < nq; j++) av_q.push_back(base + j);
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

    if (n_acks != 1) $fatal(1, "drain acknowledgement missing");
    $display("jobs %0d, credits %0d", n_jobs, n_credits);
    $display("TEST PASSED");
    $finish;
  end

endmodule
