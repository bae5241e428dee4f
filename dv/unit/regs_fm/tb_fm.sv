// tb_fm: unit test of ebt_fm (function table, function registers, function errors).
// Function: drives the register bus directly with random accesses to every fm register of
//           random functions, queue errors from qm (held until ready) and MSI write errors
//           from cmpl, spaced, then in bursts of one function on consecutive cycles
//           interleaved with other functions and with queue errors, then one report every
//           cycle sustained; random ready on the event MSI channel. FN_ERR_COUNT must rise by
//           exactly the number of errors of each function (the register map: each one
//           counted).
//           A model typed from the register-map specification predicts every read, the
//           function table after every access, the change pulses, error counts and causes,
//           W1C, both mailboxes of every function (words, send, busy, incoming valid,
//           acknowledge, the PF's pending summary; every word from reset on, at 0), and that
//           every function with an event (queue error, mailbox send to it) gets an event MSI
//           on its FN_EVENT_VEC after its last event (none for MSI write errors alone).
//           FN_CTRL and FN_FLR are only read here (no reset is requested: FLR status bits
//           read zero); the function-level reset sequence has its own test (tb_fm_flr).
// Latency:  response two cycles after the request (also asserted by the checker).
module tb_fm;
  import ebt_pkg::*;

  parameter int unsigned CfgSel = 0;
  parameter int unsigned NumRounds = 6;

  localparam ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::cfg_of(
    CfgSel == 0 ? ebt_cfg_pkg::CFG_SEL_DUAL : ebt_cfg_pkg::CFG_SEL_COMPACT
  );
  localparam int unsigned NumFunc = Cfg.num_func;
  localparam int unsigned NumPort = Cfg.num_ports;
  localparam int unsigned OutstW = AXI_ID_W + 1;

  logic core_clk = 1'b0;
  logic core_rst_n = 1'b0;
  always #1 core_clk = !core_clk;
  longint cyc;
  always_ff @(posedge core_clk) cyc <= core_rst_n ? cyc + 1 : 0;

  logic                        req_valid;
  logic                        req_ready;
  ebt_reg_req_t                req;
  logic                        rsp_valid;
  ebt_reg_rsp_t                rsp;
  ebt_func_cfg_t               fm_all_func_cfg[NumFunc];
  logic                        err_valid;
  logic                        err_ready;
  ebt_fn_err_t                 err;
  logic                        msi_valid;
  logic                        msi_ready;
  ebt_fn_msi_t                 msi;
  logic                        cerr_valid;
  logic          [ FUNC_W-1:0] cerr_func;
  logic          [ OutstW-1:0] outst          [NumFunc];
  logic                        rx_idle        [NumFunc];
  logic          [NumFunc-1:0] tx_busy;
  logic                        flr_valid;
  logic          [ FUNC_W-1:0] flr_func;
  logic                        scrub_valid;
  logic          [ FUNC_W-1:0] scrub_func;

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
    .fm_all_func_cfg        (fm_all_func_cfg),
    .qm_fm_fn_err_valid     (err_valid),
    .qm_fm_fn_err_ready     (err_ready),
    .qm_fm_fn_err           (err),
    .fm_cmpl_fn_msi_valid   (msi_valid),
    .fm_cmpl_fn_msi_ready   (msi_ready),
    .fm_cmpl_fn_msi         (msi),
    .cmpl_fm_msi_err_valid  (cerr_valid),
    .cmpl_fm_msi_err_func   (cerr_func),
    .fm_qm_flr_valid        (flr_valid),
    .fm_qm_flr_ready        (1'b1),
    .fm_qm_flr_func         (flr_func),
    .qm_fm_flr_done         (1'b0),
    .axi_fm_rd_outst        (outst),
    .axi_fm_wr_outst        (outst),
    .rxbuf_fm_idle          (rx_idle),
    .txdma_fm_tx_busy       (tx_busy),
    .fm_txdma_flr_walked    (),
    .rxclass_fm_scrub_busy  ('0),
    .fm_all_flr_scrub_valid (scrub_valid),
    .fm_all_flr_scrub_func  (scrub_func),
    .fm_all_flr_scrub_tmo   (),
    .cmpl_fm_scrub_done     (1'b0),
    .cmpl_fm_scrub_done_func('0),
    .stats_fm_scrub_done    (1'b0)
  );

  for (genvar f = 0; f < NumFunc; f++) begin : g_outst
    assign outst[f]   = '0;
    assign rx_idle[f] = 1'b1;
  end
  assign tx_busy = '0;

  // No reset is requested in this test.
  always @(posedge core_clk) begin
    if (core_rst_n && (flr_valid || scrub_valid)) $fatal(1, "function-level reset started");
  end

  // ---------------------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------------------
  typedef struct {
    logic [9:0]  txq_base;
    logic [10:0] txq_count;
    logic [9:0]  rxq_base;
    logic [10:0] rxq_count;
    logic [15:0] stream;
    logic        enable;
    logic        discard;
    logic [3:0]  vec;
    logic [15:0] cause;
    logic [31:0] count;
    logic        flr;
  } fn_t;

  fn_t m[NumFunc];
  // Mailboxes: up = function to PF, down = PF to function; words known from reset on.
  bit up_valid[NumFunc];
  bit down_valid[NumFunc];
  logic [31:0] up_word[NumFunc][16];
  logic [31:0] down_word[NumFunc][16];
  bit up_known[NumFunc][16];
  bit down_known[NumFunc][16];
  longint last_evt_t[NumFunc];  // cycle of the last event (queue error or mailbox send)
  logic [31:0] cmp_mask;  // bits of the expected read data that are defined
  int unsigned n_mbox_send;
  longint last_err_t[NumFunc];  // cycle of the last queue error accepted
  longint last_msi_t[NumFunc];  // cycle of the last event MSI taken
  int unsigned n_msi;
  int unsigned n_qerr;
  int unsigned n_cerr;
  int unsigned n_word_cmp;

  // Expected read data of an offset; applies a write.
  function automatic logic [31:0] model_access(logic wr, int unsigned f, int unsigned ofs,
                                               logic [31:0] d);
    logic [31:0] r;
    int unsigned w;
    r        = '0;
    cmp_mask = '1;
    w        = (ofs >> 2) & 15;
    if (!wr && ((ofs >= 'h080 && ofs < 'h0C0) || (ofs >= 'h9C0 && ofs < 'hA00)) && up_known[f][w])
      n_word_cmp++;
    if (!wr && ((ofs >= 'h0C0 && ofs < 'h100) || (ofs >= 'h980 && ofs < 'h9C0)) && down_known[f][w])
      n_word_cmp++;
    if (ofs >= 'h080 && ofs < 'h0C0) begin
      r = up_word[f][w];
      if (!up_known[f][w]) cmp_mask = '0;
      if (wr && !up_valid[f]) begin
        up_word[f][w]  = d;
        up_known[f][w] = 1'b1;
      end
      return wr ? '0 : r;
    end
    if (ofs >= 'h0C0 && ofs < 'h100) begin
      if (!down_known[f][w]) cmp_mask = '0;
      return wr ? '0 : down_word[f][w];
    end
    if (ofs >= 'h980 && ofs < 'h9C0) begin
      r = down_word[f][w];
      if (!down_known[f][w]) cmp_mask = '0;
      if (wr && !down_valid[f]) begin
        down_word[f][w]  = d;
        down_known[f][w] = 1'b1;
      end
      return wr ? '0 : r;
    end
    if (ofs >= 'h9C0 && ofs < 'hA00) begin
      if (!up_known[f][w]) cmp_mask = '0;
      return wr ? '0 : up_word[f][w];
    end
    case (ofs)
      'h040:   r = {28'd0, down_valid[f], (m[f].cause != 0), 2'b00};
      'h05C: begin
        r = {23'd0, 1'(down_valid[f]), 6'd0, 1'(up_valid[f]), 1'b0};
        if (wr && d[0] && !up_valid[f]) begin
          up_valid[f]   = 1'b1;
          last_evt_t[0] = cyc;
          n_mbox_send++;
        end
        if (wr && d[9]) down_valid[f] = 1'b0;
      end
      'h854: begin
        r = {23'd0, 1'(up_valid[f]), 6'd0, 1'(down_valid[f]), 1'b0};
        if (wr && d[0] && !down_valid[f]) begin
          down_valid[f] = 1'b1;
          last_evt_t[f] = cyc;
          n_mbox_send++;
        end
        if (wr && d[9]) up_valid[f] = 1'b0;
      end
      'h858:   for (int i = 0; i < 32 && i < NumFunc; i++) r[i] = up_valid[i];
      'h85C:   for (int i = 32; i < NumFunc; i++) r[i-32] = up_valid[i];
      'h044:   r = '0;  // W1S, reads zero
      'h048: begin
        r = 32'(m[f].vec);
        if (wr) m[f].vec = d[3:0];
      end
      'h04C: begin
        r = 32'(m[f].cause);
        if (wr) m[f].cause &= ~d[15:0];
      end
      'h050:   r = m[f].count;
      'h054:   r = 32'(m[f].txq_count);
      'h058:   r = 32'(m[f].rxq_count);
      'h840: begin
        r = {5'd0, m[f].txq_count, 6'd0, m[f].txq_base};
        if (wr) begin
          m[f].txq_count = d[26:16];
          m[f].txq_base  = d[9:0];
        end
      end
      'h844: begin
        r = {5'd0, m[f].rxq_count, 6'd0, m[f].rxq_base};
        if (wr) begin
          m[f].rxq_count = d[26:16];
          m[f].rxq_base  = d[9:0];
        end
      end
      'h848: begin
        r = 32'(m[f].stream);
        if (wr) m[f].stream = d[15:0];
      end
      'h84C: begin
        r = {30'd0, m[f].discard, m[f].enable};
        if (wr) begin
          m[f].discard = d[1];
          m[f].enable  = d[0];
        end
      end
      'h850:   r = '0;  // no reset requested: done, busy and timeout clear
      default: r = '0;  // unlisted offsets read zero
    endcase
    return wr ? '0 : r;
  endfunction

  task automatic check_table();
    for (int f = 0; f < NumFunc; f++) begin
      ebt_func_cfg_t c;
      c = fm_all_func_cfg[f];
      if (c.txq_base !== m[f].txq_base || c.txq_count !== m[f].txq_count
          || c.rxq_base !== m[f].rxq_base || c.rxq_count !== m[f].rxq_count
          || c.stream_id !== m[f].stream || c.enable !== m[f].enable
          || c.rx_discard !== m[f].discard || c.flr_active !== 1'b0)
        $fatal(1, "function %0d: table %p differs from the model", f, c);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Register access (one at a time or back to back)
  // ---------------------------------------------------------------------------------------
  logic  [31:0] exp_rdata[$];
  logic  [31:0] exp_mask [$];
  string        exp_what [$];

  always @(posedge core_clk) begin
    if (core_rst_n && rsp_valid) begin
      logic [31:0] e;
      if (exp_rdata.size() == 0) $fatal(1, "response without request");
      e = exp_rdata.pop_front();
      if (((rsp.rdata ^ e) & exp_mask[0]) !== '0 || rsp.err !== 1'b0)
        $fatal(1, "%s: rdata %h err %0d, expected %h", exp_what[0], rsp.rdata, rsp.err, e);
      void'(exp_what.pop_front());
      void'(exp_mask.pop_front());
    end
  end

  // Called at a falling edge; the request is sampled at the next rising edge.
  task automatic access (logic wr, int unsigned f, int unsigned ofs, logic [31:0] d);
    req_valid = 1'b1;
    req.wr    = wr;
    req.pf    = (ofs >= 'h800);
    req.func  = FUNC_W'(f);
    req.addr  = 12'(ofs);
    req.wdata = wr ? d : '0;
    req.wstrb = wr ? 4'hF : '0;
    exp_rdata.push_back(model_access(wr, f, ofs, d));
    exp_mask.push_back(wr ? '1 : cmp_mask);
    exp_what.push_back($sformatf("%s function %0d offset %h", wr ? "write" : "read", f, ofs));
    // req_ready is a register: its value at a falling edge is the one the next rising edge
    // samples.
    while (!req_ready) @(negedge core_clk);
    @(negedge core_clk);
    req_valid = 1'b0;
  endtask

  task automatic settle();
    repeat (4) @(negedge core_clk);
    if (exp_rdata.size() != 0) $fatal(1, "%0d responses missing", exp_rdata.size());
    check_table();
  endtask

  int unsigned mb_ofs[] = '{'h05C, 'h080, 'h0C0, 'h854, 'h858, 'h85C, 'h980, 'h9C0};
  int unsigned fm_ofs[] = '{
    'h040,
    'h044,
    'h048,
    'h04C,
    'h050,
    'h054,
    'h058,
    'h05C,
    'h080,
    'h0C4,
    'h0FC,
    'h840,
    'h844,
    'h848,
    'h84C,
    'h850,
    'h854,
    'h87C,
    'h980,
    'h9FC
  };

  // ---------------------------------------------------------------------------------------
  // Error sources and MSI sink
  // ---------------------------------------------------------------------------------------
  bit errs_on;
  int unsigned cerr_gap;
  // MSI write error pattern: 0 spaced by eight cycles or more; 1 bursts of one function on
  // consecutive cycles, a quarter of the reports of another function in between; 2 one
  // report every cycle, of a few functions
  int unsigned cerr_mode;
  int unsigned qerr_pct;  // probability of a new queue error per cycle, percent
  int unsigned burst_left;
  int unsigned burst_f;
  int last_cerr_f;  // function of the previous cycle's report, -1 if none
  int unsigned n_cerr_b2b;  // reports of the same function as the previous cycle's
  int unsigned max_wait;  // largest waiting MSI write error count seen (stimulus strength)

  always @(posedge core_clk) begin
    if (core_rst_n) begin
      for (int f = 0; f < NumFunc; f++) begin
        if (int'(u_dut.u_err.msi_err_wait[f]) > max_wait)
          max_wait = int'(u_dut.u_err.msi_err_wait[f]);
      end
    end
  end

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      err_valid  <= 1'b0;
      cerr_valid <= 1'b0;
      msi_ready  <= 1'b0;
      cerr_gap = 0;
    end else begin
      if (err_valid && err_ready) begin
        int unsigned f;
        f                     = int'(err.func);
        m[f].cause[err.cause] = 1'b1;
        m[f].count++;
        last_err_t[f] = cyc;
        last_evt_t[f] = cyc;
        n_qerr++;
        err_valid <= 1'b0;
      end
      if ((!err_valid || err_ready) && errs_on && $urandom_range(99) < qerr_pct) begin
        err_valid <= 1'b1;
        err.func  <= FUNC_W'($urandom_range(NumFunc - 1));
        err.cause <= ebt_qerr_cause_e'($urandom_range(1, 6));
      end
      // MSI write errors: at most one report per cycle, as cmpl makes them.
      cerr_valid <= 1'b0;
      if (cerr_gap != 0) cerr_gap--;
      if (errs_on) begin
        int f;
        f = -1;
        case (cerr_mode)
          0: begin
            if (cerr_gap == 0 && $urandom_range(4) == 0) begin
              f        = $urandom_range(NumFunc - 1);
              cerr_gap = 8;
            end
          end
          1: begin
            if (burst_left == 0 && $urandom_range(2) == 0) begin
              burst_left = $urandom_range(1, 48);
              burst_f    = $urandom_range(NumFunc - 1);
            end
            if (burst_left != 0) begin
              burst_left--;
              f = ($urandom_range(3) == 0) ? $urandom_range(NumFunc - 1) : burst_f;
            end
          end
          default: begin
            case ($urandom_range(
              3
            ))
              0: f = 0;
              1: f = NumFunc - 1;
              2: f = burst_f;
              default: f = $urandom_range(NumFunc - 1);
            endcase
          end
        endcase
        if (f >= 0) begin
          cerr_valid <= 1'b1;
          cerr_func  <= FUNC_W'(f);
          m[f].cause[QERR_CMPL_WR] = 1'b1;
          m[f].count++;
          n_cerr++;
          if (f == last_cerr_f) n_cerr_b2b++;
        end
        last_cerr_f = f;
      end else begin
        last_cerr_f = -1;
      end
      if (msi_valid && msi_ready) begin
        int unsigned f;
        f = int'(msi.func);
        if (last_evt_t[f] < 0) $fatal(1, "event MSI for function %0d without an event", f);
        if (msi.vector !== m[f].vec)
          $fatal(1, "function %0d: MSI vector %0d, expected %0d", f, msi.vector, m[f].vec);
        last_msi_t[f] = cyc;
        n_msi++;
      end
      msi_ready <= ($urandom_range(99) < 60);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    req_valid   = 1'b0;
    errs_on     = 1'b0;
    cerr_mode   = 0;
    qerr_pct    = 25;
    burst_left  = 0;
    burst_f     = 0;
    last_cerr_f = -1;
    n_cerr_b2b  = 0;
    max_wait    = 0;
    for (int f = 0; f < NumFunc; f++) begin
      m[f]          = '{default: '0};
      last_err_t[f] = -1;
      last_evt_t[f] = -1;
      up_valid[f]   = 1'b0;
      down_valid[f] = 1'b0;
      // Register map: every mailbox word resets to 0.
      for (int w = 0; w < 16; w++) begin
        up_word[f][w]    = '0;
        down_word[f][w]  = '0;
        up_known[f][w]   = 1'b1;
        down_known[f][w] = 1'b1;
      end
      last_msi_t[f] = -1;
    end
    repeat (5) @(posedge core_clk);
    core_rst_n = 1'b1;
    repeat (2) @(posedge core_clk);
    @(negedge core_clk);
    check_table();  // reset: every function disabled, no queues, stream ID 0
    for (int rnd = 0; rnd < NumRounds; rnd++) begin
      // Event vectors first (an MSI takes the vector current when it is sent).
      for (int f = 0; f < NumFunc; f++) access (1'b1, f, 'h048, $urandom());
      // Configuration, mailboxes and reads, back to back and spaced.
      for (int i = 0; i < 600; i++) begin
        int unsigned        f;
        int unsigned        o;
        logic        [31:0] d;
        bit                 wr;
        f  = $urandom_range(NumFunc - 1);
        wr = $urandom_range(1);
        d  = $urandom();
        if ($urandom_range(9) < 5) begin
          o = mb_ofs[$urandom_range(mb_ofs.size()-1)];
          if (o inside {'h080, 'h0C0, 'h980, 'h9C0}) o += 4 * $urandom_range(15);
          if (o inside {'h05C, 'h854}) begin
            d = {22'd0, 1'($urandom_range(1)), 8'd0, 1'($urandom_range(1))};
          end
        end else begin
          o = fm_ofs[$urandom_range(fm_ofs.size()-1)];
        end
        if (o == 'h048 || o == 'h044 || o == 'h850) wr = 1'b0;
        access (wr, f, o, d);
        if ($urandom_range(3) == 0) @(negedge core_clk);
      end
      settle();
      // Errors with register traffic that leaves the error state alone: MSI write errors
      // spaced (first round), in bursts with queue errors at every rate, and one per cycle
      // sustained (queue errors still taken in between).
      cerr_mode = rnd % 3;
      qerr_pct  = (rnd % 2 == 0) ? 25 : 90;
      burst_f   = $urandom_range(NumFunc - 1);
      errs_on   = 1'b1;
      for (int i = 0; i < 300; i++) begin
        int unsigned f;
        f = $urandom_range(NumFunc - 1);
        access ($urandom_range(1), f, 'h840 + 4 * $urandom_range(3), $urandom());
      end
      errs_on = 1'b0;
      repeat (200) @(negedge core_clk);
      settle();
      // Every function's error state, then clear some causes.
      for (int f = 0; f < NumFunc; f++) begin
        access (1'b0, f, 'h040, '0);
        access (1'b0, f, 'h04C, '0);
        access (1'b0, f, 'h050, '0);
        access (1'b1, f, 'h04C, $urandom());
        access (1'b0, f, 'h04C, '0);
      end
      settle();
      for (int f = 0; f < NumFunc; f++) begin
        if (last_evt_t[f] >= 0 && last_msi_t[f] <= last_evt_t[f])
          $fatal(1, "function %0d: no event MSI after its last event", f);
      end
    end
    if (n_msi == 0 || n_qerr == 0 || n_cerr == 0 || n_mbox_send < 20 || n_word_cmp < 20 ||
        n_cerr_b2b < 200 || max_wait < 4)
      $fatal(1, "stimulus too weak");
    $display("MSI write errors of the same function on consecutive cycles %0d", n_cerr_b2b);
    $display("largest count of waiting MSI write errors of one function %0d (bound %0d)", max_wait,
             4 * NumFunc);
    $display("queue errors %0d, MSI write errors %0d, mailbox sends %0d, words compared %0d",
             n_qerr, n_cerr, n_mbox_send, n_word_cmp);
    $display("event MSIs %0d", n_msi);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "watchdog: test did not finish");
  end
endmodule
