// ebt_stats_pipe: one counter pipeline: event buffers, arbiter, queue bank and function bank.
// Function: every source has an accumulator and a FIFO (ebt_stats_src); a round-robin arbiter
//           over the sources and the register read port grants one per cycle into s0, from
//           where the update (increments of the event, or zero for a register read) goes to
//           the queue bank (entry = absolute queue, only when the key's qen is set) and the
//           function bank (entry = function) together. A register read returns both entries
//           as they are after every update granted before it. A function-level reset scrub
//           walks the function's queue range with clear updates (queue entry and function
//           entry to zero) in cycles no source head or read is held, and at least every fourth
//           cycle, then pulses scrub_done; a range of no queue (or beyond NumQ) clears the
//           function entry only, and only the walk's first clear names the function entry.
//           Stale events (generation older than their function's) never leave the source
//           buffers. An event of the walked function granted before the walk has cleared its
//           row is a fresh update: it counts from zero and marks the row, so the walk's clear
//           of that row keeps it (the walk clears only what the old incarnation wrote).
// Latency:  event to RAM write 5 cycles on an idle pipeline (accumulator, FIFO, s0, s1, s2);
//           register read grant to rd_rsp_valid 3 cycles.
// Handshakes: events have no ready; rd_req_valid/rd_req_ready (hold until ready); rd_rsp_valid
//           is a pulse. One update per cycle sustained; nothing is granted during the reset
//           sweep of the banks (busy).
module ebt_stats_pipe
  import ebt_pkg::*;
  import ebt_stats_pkg::*;
#(
  parameter  int unsigned NumSrc = 1,
  parameter  int unsigned Cnts   = 1,
  parameter  int unsigned NumQ   = 1024,
  parameter  int unsigned NumF   = 64,
  localparam int unsigned IncsW  = Cnts * INC_W,
  localparam int unsigned WordW  = Cnts * CNT_W
) (
  input  logic                        clk,
  input  logic                        rst_n,
  // current generation of every function (toggled at the start of its scrub)
  input  logic           [  NumF-1:0] func_gen,
  // events (observed, no ready)
  input  logic                        ev_valid    [NumSrc],
  input  ebt_stats_key_t              ev_key      [NumSrc],
  input  logic           [ IncsW-1:0] ev_inc      [NumSrc],
  output logic                        src_lost    [NumSrc],
  // register read port
  input  logic                        rd_req_valid,
  output logic                        rd_req_ready,
  input  logic           [ QID_W-1:0] rd_req_qid,
  input  logic           [FUNC_W-1:0] rd_req_func,
  output logic                        rd_rsp_valid,
  output logic           [ WordW-1:0] rd_rsp_q,
  output logic           [ WordW-1:0] rd_rsp_f,
  // function-level reset scrub of one function and its queue range
  input  logic                        scrub_valid,
  input  logic           [FUNC_W-1:0] scrub_func,
  input  logic           [ QID_W-1:0] scrub_base,
  input  logic           [   QID_W:0] scrub_count,
  output logic                        scrub_done,
  // reset sweep of the banks in progress
  output logic                        busy
);

  localparam int unsigned NumReq = NumSrc + 1;
  localparam int unsigned ReqW = (NumReq <= 2) ? 1 : $clog2(NumReq);
  localparam int unsigned QIdxW = (NumQ <= 2) ? 1 : $clog2(NumQ);
  localparam int unsigned FIdxW = (NumF <= 2) ? 1 : $clog2(NumF);

  if (NumSrc < 1) begin : g_bad_src
    $error("ebt_stats_pipe: NumSrc must be at least 1");
  end
  if ((NumQ > (1 << QID_W)) || (NumF > (1 << FUNC_W))) begin : g_bad_size
    $error("ebt_stats_pipe: more entries than the key can address");
  end

  // ---------------------------------------------------------------------------------------
  // Source buffers
  // ---------------------------------------------------------------------------------------
  logic                       src_valid[NumSrc];
  logic                       src_held [NumSrc];
  logic                       src_ready[NumSrc];
  ebt_stats_key_t             src_key  [NumSrc];
  logic           [IncsW-1:0] src_inc  [NumSrc];

  for (genvar k = 0; k < NumSrc; k++) begin : g_src
    ebt_stats_src #(
      .Cnts(Cnts),
      .NumF(NumF)
    ) u_src (
      .clk      (clk),
      .rst_n    (rst_n),
      .func_gen (func_gen),
      .ev_valid (ev_valid[k]),
      .ev_key   (ev_key[k]),
      .ev_inc   (ev_inc[k]),
      .out_valid(src_valid[k]),
      .out_held (src_held[k]),
      .out_ready(src_ready[k]),
      .out_key  (src_key[k]),
      .out_inc  (src_inc[k]),
      .src_lost (src_lost[k])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Arbiter: sources 0..NumSrc-1, then the register read port
  // ---------------------------------------------------------------------------------------
  logic [NumReq-1:0] arb_req;
  logic [NumReq-1:0] arb_grant;
  logic [  ReqW-1:0] arb_idx;
  logic              arb_valid;
  logic              q_busy;
  logic              f_busy;

  assign busy = q_busy || f_busy;

  // Scrub walk: sc_idx counts the queues of the range; the last clear also names the
  // function entry once more, so a range of no queue clears it too.
  logic              sc_active;
  logic [   QID_W:0] sc_idx;
  logic [FUNC_W-1:0] sc_func;
  logic [ QID_W-1:0] sc_base;
  logic [   QID_W:0] sc_count;
  logic [   QID_W:0] sc_abs;
  logic [   QID_W:0] sc_end;
  logic              sc_fdone;  // the function entry has been cleared by this walk
  logic              sc_qen;
  logic              sc_last;
  logic              sc_go;
  logic              src_any;
  logic [       1:0] sc_wait;  // cycles the walk has yielded to the sources

  assign sc_abs  = {1'b0, sc_base} + sc_idx;
  assign sc_end  = {1'b0, sc_base} + sc_count;
  assign sc_qen  = (sc_idx < sc_count) && (sc_abs < (QID_W + 1)'(NumQ));
  assign sc_last = !sc_qen || ((sc_idx + 1'b1) >= sc_count);
  // The walk takes idle slots, and a slot of its own after yielding three: other
  // functions' events keep at least three slots in four, the walk is never starved. A stale
  // head counts as held: while a buffer discards old events the walk keeps running at its
  // slowest, so the live events behind them still share the slots with it.
  always_comb begin
    src_any = rd_req_valid;
    for (int k = 0; k < NumSrc; k++) begin
      src_any = src_any || src_held[k];
    end
  end

  assign sc_go = sc_active && !busy && (!src_any || (sc_wait == 2'd3));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_active  <= 1'b0;
      sc_idx     <= '0;
      sc_wait    <= '0;
      sc_fdone   <= 1'b0;
      scrub_done <= 1'b0;
    end else begin
      scrub_done <= sc_go && sc_last;
      if (scrub_valid || sc_go) begin
        sc_wait <= '0;
      end else if (sc_active && !busy) begin
        sc_wait <= sc_wait + 1'b1;
      end
      if (scrub_valid) begin
        sc_active <= 1'b1;
        sc_idx    <= '0;
        sc_fdone  <= 1'b0;
      end else if (sc_go) begin
        sc_idx   <= sc_idx + 1'b1;
        sc_fdone <= 1'b1;
        if (sc_last) begin
          sc_active <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_valid) begin
      sc_func  <= scrub_func;
      sc_base  <= scrub_base;
      sc_count <= scrub_count;
    end
  end

  always_comb begin
    for (int k = 0; k < NumSrc; k++) begin
      arb_req[k] = src_valid[k] && !busy && !sc_go;
    end
    arb_req[NumSrc] = rd_req_valid && !busy && !sc_go;
  end

  ebt_rr_arb #(
    .N(NumReq)
  ) u_arb (
    .clk         (clk),
    .rst_n       (rst_n),
    .req         (arb_req),
    .grant_accept(arb_valid),
    .grant       (arb_grant),
    .grant_idx   (arb_idx),
    .grant_valid (arb_valid)
  );

  always_comb begin
    for (int k = 0; k < NumSrc; k++) begin
      src_ready[k] = arb_grant[k];
    end
  end
  assign rd_req_ready = arb_grant[NumSrc];

  // ---------------------------------------------------------------------------------------
  // s0: the granted update
  // ---------------------------------------------------------------------------------------
  logic                       upd_valid_s0;
  logic                       upd_clr_s0;
  logic                       upd_fclr_s0;  // the walk's clear also names the function entry
  logic                       upd_fresh_q_s0;  // event ahead of the walk: queue row from zero
  logic                       upd_fresh_f_s0;  // likewise for the function entry
  logic                       upd_rd_s0;
  ebt_stats_key_t             upd_key_s0;
  logic           [IncsW-1:0] upd_inc_s0;
  ebt_stats_key_t             arb_key;
  logic           [IncsW-1:0] arb_inc;
  logic                       arb_rd;
  logic                       arb_own;
  logic                       arb_fresh_q;
  logic                       arb_fresh_f;

  always_comb begin
    arb_key = '{qen: 1'b1, qid: rd_req_qid, func: rd_req_func, gen: 1'b0};
    arb_inc = '0;
    for (int k = 0; k < NumSrc; k++) begin
      if (arb_idx == ReqW'(k)) begin
        arb_key = src_key[k];
        arb_inc = src_inc[k];
      end
    end
  end

  // An event of the walked function is of the new generation (stale ones never reach the
  // arbiter; the generation toggled before the walk started, and the observe register,
  // accumulator and FIFO delay every event past the walk's start). If the walk has not yet
  // cleared its row, the row's old value belongs to the old incarnation: the update counts
  // from zero and marks the row fresh, and the walk's later clear keeps a fresh row.
  assign arb_rd = (arb_idx == ReqW'(NumSrc));
  assign arb_own = arb_valid && !arb_rd && sc_active && (arb_key.func == sc_func);
  assign arb_fresh_f = arb_own && !sc_fdone;
  assign arb_fresh_q = arb_own && arb_key.qen && ({1'b0, arb_key.qid} >= sc_abs) &&
                       ({1'b0, arb_key.qid} < sc_end) &&
                       ({1'b0, arb_key.qid} < (QID_W + 1)'(NumQ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_s0   <= 1'b0;
      upd_clr_s0     <= 1'b0;
      upd_fclr_s0    <= 1'b0;
      upd_fresh_q_s0 <= 1'b0;
      upd_fresh_f_s0 <= 1'b0;
      upd_rd_s0      <= 1'b0;
    end else begin
      upd_valid_s0   <= arb_valid || sc_go;
      upd_clr_s0     <= sc_go;
      upd_fclr_s0    <= sc_go && !sc_fdone;
      upd_fresh_q_s0 <= arb_fresh_q;
      upd_fresh_f_s0 <= arb_fresh_f;
      upd_rd_s0      <= arb_valid && arb_rd;
    end
  end

  always_ff @(posedge clk) begin
    if (sc_go) begin
      upd_key_s0 <= '{qen: sc_qen, qid: QID_W'(sc_abs[QID_W-1:0]), func: sc_func, gen: 1'b0};
      upd_inc_s0 <= '0;
    end else if (arb_valid) begin
      upd_key_s0 <= arb_key;
      upd_inc_s0 <= arb_inc;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------------------
  logic [IncsW-1:0] q_inc_s0;

  assign q_inc_s0 = upd_key_s0.qen ? upd_inc_s0 : '0;

  ebt_stats_bank #(
    .Entries(NumQ),
    .Cnts   (Cnts)
  ) u_qbank (
    .clk         (clk),
    .rst_n       (rst_n),
    .upd_valid_s0(upd_valid_s0),
    .upd_idx_s0  (upd_key_s0.qid[QIdxW-1:0]),
    .upd_inc_s0  (q_inc_s0),
    .upd_clr_s0  (upd_clr_s0 && upd_key_s0.qen),
    .upd_fresh_s0(upd_fresh_q_s0),
    .upd_sum_s2  (rd_rsp_q),
    .clr_busy    (q_busy)
  );

  ebt_stats_bank #(
    .Entries(NumF),
    .Cnts   (Cnts)
  ) u_fbank (
    .clk         (clk),
    .rst_n       (rst_n),
    .upd_valid_s0(upd_valid_s0),
    .upd_idx_s0  (upd_key_s0.func[FIdxW-1:0]),
    .upd_inc_s0  (upd_inc_s0),
    .upd_clr_s0  (upd_clr_s0 && upd_fclr_s0),
    .upd_fresh_s0(upd_fresh_f_s0),
    .upd_sum_s2  (rd_rsp_f),
    .clr_busy    (f_busy)
  );

  // Register reads travel beside the banks' s1 and s2.
  logic upd_rd_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_rd_s1    <= 1'b0;
      rd_rsp_valid <= 1'b0;
    end else begin
      upd_rd_s1    <= upd_rd_s0;
      rd_rsp_valid <= upd_rd_s1;
    end
  end

  // Upper key bits above a smaller configuration's entries are zero by the interface rule.
  logic unused_key;
  assign unused_key = ^{upd_key_s0.qid, upd_key_s0.func, upd_key_s0.gen};

endmodule
