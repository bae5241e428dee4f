// ebt_txsched_queue: per-queue state of one port's scheduler and the pipelined queue search.
// Function: per TX queue of the port: enable and live bits (a QOP_STOP ends the packets, not
//           a send in progress), count of cached packets and each one's large-send flag
//           (ebt_txsched_qcnt, RAMs), function and epoch (ebt_txsched_qtab: two RAM copies,
//           read by the availability and by the grant), an eligibility bitmap (count > 0)
//           masked into a grantable bitmap by the large-send state and the per-function work
//           counts of ebt_txsched_lsend. A search for function f looks at [txq_base,
//           txq_base + txq_count) after the function's last granted queue: stage A picks the
//           first word with a grantable queue in [start, end), else in [base, start) (edge
//           words masked), stage B reads the candidate words afresh, masks their edges by
//           registered edge words and masks, and picks the first bit (a probe or a
//           continuation by the queue's state); stage C updates the counts (a continuation
//           takes no packet) and sends the job with the function and epoch read in stage B.
//           A granted queue's bit is clear for two cycles after its grant, then set again if
//           it still has packets; a grant needs a non-zero count (or a send in progress).
// Latency:  decision registered into the range stage (the function's range and start), R
//           into A, A into B, grant in B, job out in C: 4 cycles after the decision.
//           Availability to eligible: 1 cycle.
// Handshakes: avail valid/ready (not ready in a configuration cycle); the grant has no ready
//           (room was reserved when the function was selected).
module ebt_txsched_queue
  import ebt_pkg::*;
  import ebt_txsched_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg     = ebt_cfg_pkg::CFG_DUAL,
  parameter  int unsigned           Port    = 0,
  localparam int unsigned           NumFunc = Cfg.num_func,
  localparam int unsigned           NumQ    = Cfg.num_txq,
  localparam int unsigned           QW      = ebt_cfg_pkg::idx_w(NumQ),
  localparam int unsigned           FIdxW   = ebt_cfg_pkg::idx_w(NumFunc)
) (
  input  logic                         core_clk,
  input  logic                         core_rst_n,
  // Configuration (registered push, applied this cycle)
  input  logic                         qc_valid,
  /* verilator lint_off UNUSEDSIGNAL */  // ring and completion fields are not the scheduler's
  input  ebt_qcfg_t                    qc,
  /* verilator lint_on UNUSEDSIGNAL */
  // Function table
  input  ebt_func_cfg_t                fm_all_func_cfg[NumFunc],
  // Availability from dfetch
  input  logic                         avail_valid,
  output logic                         avail_ready,
  input  ebt_tx_avail_t                avail,
  // Charges and context-free pulses from txdma (no ready)
  input  logic                         charge_valid,
  /* verilator lint_off UNUSEDSIGNAL */  // function and bytes are charged by ebt_txsched_func
  input  ebt_tx_charge_t               charge,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                         ctx_free,
  // Function selected for a search
  input  logic                         sel_valid,
  input  logic           [ FUNC_W-1:0] sel_func,
  output logic           [NumFunc-1:0] pk_ok,
  // Job of the grant (stage C)
  output logic                         gr_valid,
  output logic           [  QID_W-1:0] gr_qid,
  output logic           [ FUNC_W-1:0] gr_func,
  output logic           [EPOCH_W-1:0] gr_epoch,
  output logic                         gr_probe,
  output logic                         gr_cont,
  output logic                         miss,
  // Queues with a large send in progress (seg_active or hold), for the drain acknowledgement
  output logic           [   NumQ-1:0] send_map,
  // Selections, searches and grants in flight (range stage, stages A, B and C), for the
  // caller's credit accounting
  output logic           [        2:0] inflight
);

  localparam int unsigned WW = (NumQ < 32) ? NumQ : 32;  // queues per bitmap word
  localparam int unsigned NW = NumQ / WW;  // words
  localparam int unsigned WLg = $clog2(WW);
  localparam int unsigned NWW = ebt_cfg_pkg::idx_w(NW);
  localparam int unsigned CntPack = (NumQ >= 16) ? 8 : NumQ / 2;  // queues per count word
  localparam int unsigned TabW = FIdxW + EPOCH_W;  // function and epoch of a queue
  localparam int unsigned TabPack = (NumQ >= 16) ? 8 : NumQ / 2;  // queues per table word

  if ((NumQ & (NumQ - 1)) != 0 || NumQ < 2) begin : g_bad_q
    $error("ebt_txsched_queue: num_txq must be a power of two");
  end

  // ------------------------------------------------------------------ per-queue arrays
  logic [NumQ-1:0] q_en;  // enabled on this port and not stopped: takes packets
  logic [NumQ-1:0] q_live;  // enabled or stopped: a large send in progress goes on
  logic [NumQ-1:0] elig;
  logic [NumQ-1:0] cnt_nz;  // count not zero, per queue
  logic a_ok;  // availability counted
  logic g_ok;  // grant in stage B
  logic g_probe;  // ... a probe
  logic [TS_CNT_W-1:0] cnt_s;  // count of the availability's or configuration's queue
  logic [TS_CNT_W-1:0] cnt_g;  // ... of the queue in stage C
  logic g_nxt;  // the packet after the one granted in stage C is a large send
  logic [TS_CNT_W-1:0] cnt_h;  // ... of the registered charge's queue
  logic acc;  // availability accepted: registered, applied next cycle
  logic av_valid;
  logic [QW-1:0] av_q;
  logic av_tso;
  logic cfg_rd;  // configuration of a TX queue: its count is read, applied next cycle
  /* verilator lint_off UNUSEDSIGNAL */  // only op, queue, port and function are used
  ebt_qcfg_t qcr;  // the configuration applied this cycle
  /* verilator lint_on UNUSEDSIGNAL */
  logic cfg_en;  // configuration of a TX queue this cycle
  logic cfg_on;  // the configuration enables it on this port
  logic cfg_stop;  // the configuration is an error stop: the queue's send in progress goes on
  logic [QW-1:0] qa;
  logic [QW-1:0] qg;
  logic [QW-1:0] qcq;
  logic [QW-1:0] qr;
  logic gc_valid;  // stage C: the grant of last cycle updates the counts
  logic [QW-1:0] gc_q;
  logic [FUNC_W-1:0] gc_func;  // the searched function, for the in-flight accounting
  logic gu_ok;  // count update not overridden by a configuration of the queue
  logic [FUNC_W-1:0] b_func;
  logic gc_cont;  // the grant in stage C is a continuation: no packet count taken
  logic gc_probe;  // ... a probe
  /* verilator lint_off UNUSEDSIGNAL */  // the epoch of port S's read is not used
  logic [TabW-1:0] tab_s;  // function and epoch of last cycle's port S read
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TabW-1:0] tab_g;  // ... of the queue granted last cycle

  // The configuration and the availability are registered once more so that their reads
  // of the count RAMs (port S, which they share: the availability is not ready in the
  // configuration's read cycle) are issued a cycle before they apply.
  assign cfg_rd      = qc_valid && !qc.rx;
  assign avail_ready = !cfg_rd;
  assign acc         = avail_valid && avail_ready;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cfg_en   <= 1'b0;
      av_valid <= 1'b0;
    end else begin
      cfg_en   <= cfg_rd;
      av_valid <= acc;
    end
  end

  always_ff @(posedge core_clk) begin
    if (cfg_rd) qcr <= qc;
    if (acc) begin
      av_q   <= QW'(avail.qid);
      av_tso <= avail.tso;
    end
  end

  assign cfg_on   = (qcr.op == QOP_ENABLE) && (32'(qcr.port) == Port);
  assign cfg_stop = (qcr.op == QOP_STOP);
  assign qa       = av_q;
  assign qcq      = QW'(qcr.qid);

  // Cached packets per queue: announcements minus packet grants in RAMs (port S for the
  // availability and the configuration, port G for the grant, port H for the charge).
  ebt_txsched_qcnt #(
    .Width(TS_CNT_W),
    .Depth(NumQ),
    .Pack (CntPack)
  ) u_cnt (
    .clk      (core_clk),
    .rst_n    (core_rst_n),
    .s_rd     (cfg_rd || acc),
    .s_rq     (cfg_rd ? QW'(qc.qid) : QW'(avail.qid)),
    .s_cnt    (cnt_s),
    .s_inc    (a_ok),
    .s_tso    (av_tso),
    .s_clr    (cfg_en),
    .g_rd     (g_ok),
    .g_rq     (qg),
    .g_cnt    (cnt_g),
    .g_nxt_tso(g_nxt),
    .g_dec    (gu_ok && !gc_cont),
    .h_rd     (charge_valid),
    .h_rq     (QW'(charge.qid)),
    .h_cnt    (cnt_h),
    .nz       (cnt_nz)
  );

  // Function and epoch: written by an enable of this port in its read cycle; port S is read
  // with the count (the availability's function for its work count, the configuration's the
  // function whose work the queue leaves), port G by the grant in stage B for the job in C.
  ebt_txsched_qtab #(
    .Width(TabW),
    .Depth(NumQ),
    .Pack (TabPack)
  ) u_tab (
    .clk   (core_clk),
    .rst_n (core_rst_n),
    .s_en  (cfg_rd || acc),
    .s_q   (cfg_rd ? QW'(qc.qid) : QW'(avail.qid)),
    .s_data(tab_s),
    .g_en  (g_ok),
    .g_q   (qg),
    .g_data(tab_g),
    .w_en  (cfg_rd && (qc.op == QOP_ENABLE) && (32'(qc.port) == Port)),
    .w_q   (QW'(qc.qid)),
    .w_data({FIdxW'(qc.func), qc.epoch})
  );

  // ------------------------------------------------------------------ events
  logic r1_valid;  // a queue granted one cycle ago
  logic r2_valid;  // a queue granted two cycles ago: its bit is set again if it has packets
  logic [QW-1:0] r1_q;
  logic r_hold;  // the availability's queue is inside its two cycles after a grant

  // The availability of a disabled or stopped queue is dropped (its cache was cleared).
  assign a_ok  = av_valid && q_en[qa];
  // A configuration of the queue in the update cycle clears its count (and subtracts the
  // count, this packet included, from its function): the update is dropped.
  assign gu_ok = gc_valid && !(cfg_en && qcq == gc_q);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      gc_valid <= 1'b0;
    end else begin
      gc_valid <= g_ok;
    end
  end

  always_ff @(posedge core_clk) begin
    if (g_ok) begin
      gc_q     <= qg;
      gc_func  <= b_func;
      gc_probe <= g_probe;
    end
  end


  // A granted queue's bit stays clear for two cycles: the two searches behind the grant
  // started from the function's previous round-robin position and must not find it.
  assign r_hold = (r1_valid && r1_q == qa) || (r2_valid && qr == qa);

  // The bitmaps are written bit by bit from one-hot decodes of the events' queues: one
  // multiplexer per bit between its events and an enable, not an indexed write per event.
  logic [NumQ-1:0] oh_rs;  // re-set two cycles after a grant
  logic [NumQ-1:0] oh_av;  // availability outside its queue's two cycles after a grant
  logic [NumQ-1:0] oh_gr;  // grant clear
  logic [NumQ-1:0] oh_cf;  // configuration
  logic            rs_bit;  // the re-set's value

  assign rs_bit = q_en[qr] && (cnt_nz[qr] || (a_ok && qa == qr));

  ebt_txsched_dec #(
    .N(NumQ)
  ) u_dec_rs (
    .en (r2_valid),
    .idx(qr),
    .oh (oh_rs)
  );

  ebt_txsched_dec #(
    .N(NumQ)
  ) u_dec_av (
    .en (a_ok && !r_hold),
    .idx(qa),
    .oh (oh_av)
  );

  ebt_txsched_dec #(
    .N(NumQ)
  ) u_dec_gr (
    .en (g_ok),
    .idx(qg),
    .oh (oh_gr)
  );

  ebt_txsched_dec #(
    .N(NumQ)
  ) u_dec_cf (
    .en (cfg_en),
    .idx(qcq),
    .oh (oh_cf)
  );

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      q_en     <= '0;
      q_live   <= '0;
      elig     <= '0;
      r1_valid <= 1'b0;
      r2_valid <= 1'b0;
      r1_q     <= '0;
      qr       <= '0;
    end else begin
      r1_valid <= g_ok;
      r2_valid <= r1_valid;
      if (g_ok) r1_q <= qg;
      if (r1_valid) qr <= r1_q;
      // First match wins: configuration, grant clear, availability, re-set.
      for (int q = 0; q < NumQ; q++) begin
        if (oh_cf[q]) begin
          elig[q] <= 1'b0;
        end else if (oh_gr[q]) begin
          elig[q] <= 1'b0;
        end else if (oh_av[q]) begin
          elig[q] <= 1'b1;
        end else if (oh_rs[q]) begin
          elig[q] <= rs_bit;
        end
        // A stop takes the packets away (the count is cleared as by every configuration)
        // and keeps the queue live for the continuations of its send in progress.
        if (oh_cf[q]) begin
          q_en[q]   <= cfg_on;
          q_live[q] <= cfg_on || (cfg_stop && q_live[q]);
        end
      end
    end
  end

  // ------------------------------------------------------------------ range stage
  // The decision of the last cycle (registered) selects its function's range and
  // round-robin start: the decision and these 64:1 multiplexers are in different cycles.
  // The start is read here, immediately before stage A as without this stage, so the
  // searches that start from a function's position before its latest grant are still the
  // two in stages A and B of the grant's cycle (the grant's two-cycle bit clear below).
  logic              s2_valid;
  logic [FUNC_W-1:0] s2_func;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= sel_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (sel_valid) s2_func <= sel_func;
  end

  // ------------------------------------------------------------------ stage A register
  logic                   a_valid;
  ts_search_t             a_s;
  logic                   b_valid;
  logic       [   QW-1:0] last_q    [NumFunc];
  ts_search_t             sel_s;

  // Queue range of every function, [base, end), refreshed by a walk over the functions
  // (one per cycle) from the function table so that the selection only multiplexes
  // registers. The PF changes a range only while the function has no enabled queue.
  logic       [  QID_W:0] rg_base   [NumFunc];
  logic       [  QID_W:0] rg_end    [NumFunc];
  logic       [FIdxW-1:0] rg_walk;
  logic       [  QID_W:0] rg_sum;
  logic       [  QID_W:0] sel_start;

  assign rg_sum = {1'b0, fm_all_func_cfg[rg_walk].txq_base} + fm_all_func_cfg[rg_walk].txq_count;

  // Written entry by entry (an enable per function, no indexed write).
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rg_walk <= '0;
      for (int f = 0; f < NumFunc; f++) begin
        rg_base[f] <= '0;
        rg_end[f]  <= '0;
      end
    end else begin
      rg_walk <= (rg_walk == FIdxW'(NumFunc - 1)) ? '0 : rg_walk + 1'b1;
      for (int f = 0; f < NumFunc; f++) begin
        if (rg_walk == FIdxW'(f)) begin
          rg_base[f] <= {1'b0, fm_all_func_cfg[rg_walk].txq_base};
          rg_end[f]  <= (rg_sum > (QID_W + 1)'(NumQ)) ? (QID_W + 1)'(NumQ) : rg_sum;
        end
      end
    end
  end

  logic [QID_W:0] sel_base;
  logic [QID_W:0] sel_end;
  logic [QID_W:0] sel_prev;
  logic           sel_clamp;  // the start after the last queue is outside the range

  // The range's last queue, the queue before the start and the passes' emptiness are
  // computed here beside the start compare, so that stage A has no add or compare on its
  // word choice. When the start is not clamped to the base, the queue before it is the
  // function's last granted queue; when it is, pass 2 is empty and prev is not used.
  assign sel_start = (QID_W + 1)'(last_q[FIdxW'(s2_func)]) + 1'b1;
  assign sel_base  = rg_base[FIdxW'(s2_func)];
  assign sel_end   = rg_end[FIdxW'(s2_func)];
  assign sel_prev  = (QID_W + 1)'(last_q[FIdxW'(s2_func)]);
  assign sel_clamp = (sel_start < sel_base) || (sel_start >= sel_end);

  always_comb begin
    sel_s.func     = s2_func;
    sel_s.base     = sel_base;
    sel_s.last     = sel_end - 1'b1;
    sel_s.start    = sel_clamp ? sel_base : sel_start;
    sel_s.prev     = sel_prev;
    sel_s.nonempty = sel_end > sel_base;
    sel_s.wrap     = !sel_clamp && (sel_start != sel_base);
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= s2_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (s2_valid) a_s <= sel_s;
  end

  // ------------------------------------------------------------------ large sends
  logic [NumQ-1:0] grantable;
  logic [NumQ-1:0] seg_map;
  logic [NumQ-1:0] tso_map;
  logic            g_cont;

  ebt_txsched_lsend #(
    .Cfg(Cfg)
  ) u_lsend (
    .core_clk    (core_clk),
    .core_rst_n  (core_rst_n),
    .q_en        (q_en),
    .q_live      (q_live),
    .elig        (elig),
    .cnt_nz      (cnt_nz),
    .grantable   (grantable),
    .seg_map     (seg_map),
    .tso_map     (tso_map),
    .send_map    (send_map),
    .cfg_en      (cfg_en),
    .qcq         (qcq),
    .cnt_c       (cnt_s),
    .cfg_on      (cfg_on),
    .cfg_stop    (cfg_stop),
    .cfg_func    (FIdxW'(qcr.func)),
    .a_ok        (a_ok),
    .qa          (qa),
    .a_tso       (av_tso),
    .cnt_a       (cnt_s),
    .fs          (tab_s[TabW-1-:FIdxW]),
    .g_ok        (g_ok),
    .qg          (qg),
    .g_probe     (g_probe),
    .g_cont      (g_cont),
    .gc_valid    (gc_valid),
    .gu_ok       (gu_ok),
    .gc_q        (gc_q),
    .cnt_u       (cnt_g),
    .g_nxt       (g_nxt),
    .fg          (tab_g[TabW-1-:FIdxW]),
    .gc_cont     (gc_cont),
    .charge_valid(charge_valid),
    .charge_qid  (QW'(charge.qid)),
    .charge_func (FIdxW'(charge.func)),
    .charge_hold (charge.hold),
    .charge_more (charge.seg_more),
    .charge_rel  (charge.ctx_rel),
    .ctx_free    (ctx_free),
    .cnt_h       (cnt_h),
    .sel_valid   (sel_valid),
    .sel_func    (FIdxW'(sel_func)),
    .s2_valid    (s2_valid),
    .s2_func     (s2_func),
    .a_valid     (a_valid),
    .a_func      (a_s.func),
    .b_valid     (b_valid),
    .b_func      (b_func),
    .gc_func     (gc_func),
    .pk_ok       (pk_ok)
  );

  assign inflight = 3'(s2_valid) + 3'(a_valid) + 3'(b_valid) + 3'(gc_valid);

  // ------------------------------------------------------------------ stage A: word choice
  logic [ NW-1:0] nz;
  logic           a_nonempty;
  logic           a_wrap;
  logic [NWW-1:0] sw;
  logic [NWW-1:0] bw;
  logic [NWW-1:0] ew;
  logic [NWW-1:0] pw;
  logic [WLg-1:0] sb;
  logic [WLg-1:0] bb;
  logic [WLg-1:0] eb;
  logic [WLg-1:0] pb;
  logic [ WW-1:0] word_s;
  logic [ WW-1:0] word_b;
  logic [ WW-1:0] word_e;
  logic [ WW-1:0] word_p;
  logic [ NW-1:0] c1;
  logic [ NW-1:0] c2;
  logic           f1;
  logic           f2;
  logic [NWW-1:0] w1;
  logic [NWW-1:0] w2;

  function automatic logic [WW-1:0] ge_mask(logic [WLg-1:0] x);
    return ~((WW)'((64'(1) << x) - 1));
  endfunction

  function automatic logic [WW-1:0] le_mask(logic [WLg-1:0] x);
    return (WW)'((64'(2) << x) - 1);
  endfunction

  function automatic logic [WW-1:0] word_of(logic [NWW-1:0] w);
    return grantable[int'(w)*WW+:WW];
  endfunction

  always_comb begin
    for (int w = 0; w < NW; w++) begin
      nz[w] = |grantable[w*WW+:WW];
    end
  end

  assign a_nonempty = a_valid && a_s.nonempty;
  assign a_wrap     = a_nonempty && a_s.wrap;
  assign sw         = NWW'(a_s.start >> WLg);
  assign bw         = NWW'(a_s.base >> WLg);
  assign ew         = NWW'(a_s.last >> WLg);
  assign pw         = NWW'(a_s.prev >> WLg);
  assign sb         = WLg'(a_s.start);
  assign bb         = WLg'(a_s.base);
  assign eb         = WLg'(a_s.last);
  assign pb         = WLg'(a_s.prev);
  assign word_s     = word_of(sw);
  assign word_b     = word_of(bw);
  assign word_e     = word_of(ew);
  assign word_p     = word_of(pw);

  always_comb begin
    // Pass 1: [start, end).
    for (int w = 0; w < NW; w++) begin
      c1[w] = a_nonempty && (w > int'(sw)) && (w < int'(ew)) && nz[w];
    end
    if (a_nonempty) begin
      if (sw == ew) begin
        c1[sw] = |(word_s & ge_mask(sb) & le_mask(eb));
      end else begin
        c1[sw] = |(word_s & ge_mask(sb));
        c1[ew] = |(word_e & le_mask(eb));
      end
    end
    // Pass 2: [base, start), empty when the search starts at the base.
    for (int w = 0; w < NW; w++) begin
      c2[w] = a_wrap && (w > int'(bw)) && (w < int'(pw)) && nz[w];
    end
    if (a_wrap) begin
      if (bw == pw) begin
        c2[bw] = |(word_b & ge_mask(bb) & le_mask(pb));
      end else begin
        c2[bw] = |(word_b & ge_mask(bb));
        c2[pw] = |(word_p & le_mask(pb));
      end
    end
  end

  ebt_txsched_ffs #(
    .N(NW)
  ) u_enc_c1 (
    .req  (c1),
    .found(f1),
    .idx  (w1)
  );

  ebt_txsched_ffs #(
    .N(NW)
  ) u_enc_c2 (
    .req  (c2),
    .found(f2),
    .idx  (w2)
  );

  // Second candidate word in search order: the searches just ahead may empty the first.
  // It is the lowest candidate with another candidate below it, so its search runs beside
  // the first one (a prefix OR) instead of after it (clearing the first one's bit).
  logic [ NW-1:0] c1x;
  logic [ NW-1:0] c2x;
  logic           f1x;
  logic           f2x;
  logic [NWW-1:0] w1x;
  logic [NWW-1:0] w2x;

  // Prefix OR in log2(NW) levels: pre[w] = |c[w:0].
  function automatic logic [NW-1:0] prefix_or(logic [NW-1:0] c);
    logic [NW-1:0] pre;
    pre = c;
    for (int d = 1; d < NW; d = d * 2) begin
      pre = pre | (pre << d);
    end
    return pre;
  endfunction

  if (NW == 1) begin : g_one_word
    assign c1x = '0;
    assign c2x = '0;
  end else begin : g_words
    logic [NW-2:0] pre1;  // candidates at or below each word but the last
    logic [NW-2:0] pre2;
    assign pre1 = (NW - 1)'(prefix_or(c1));
    assign pre2 = (NW - 1)'(prefix_or(c2));
    assign c1x  = c1 & {pre1, 1'b0};
    assign c2x  = c2 & {pre2, 1'b0};
  end

  ebt_txsched_ffs #(
    .N(NW)
  ) u_enc_c1x (
    .req  (c1x),
    .found(f1x),
    .idx  (w1x)
  );

  ebt_txsched_ffs #(
    .N(NW)
  ) u_enc_c2x (
    .req  (c2x),
    .found(f2x),
    .idx  (w2x)
  );

  // ------------------------------------------------------------------ stage B
  // The candidates' bit ranges are not computed from the word encoders' outputs: stage A
  // registers each candidate's word and pass and, from the search record alone, the edge
  // words and the edge words' bit masks; stage B compares its candidate word with the edge
  // words of its pass beside the word read and applies the masks of the edges it is.
  logic           b_found[2];
  logic [NWW-1:0] b_word [2];
  logic           b_pass2[2];
  // Edge words of the search (start, end, base, the queue before the start) and their
  // masks (bits from the start, to the end, from the base, to the queue before the start).
  logic [NWW-1:0] b_sw;
  logic [NWW-1:0] b_ew;
  logic [NWW-1:0] b_bw;
  logic [NWW-1:0] b_pw;
  logic [ WW-1:0] b_ms;
  logic [ WW-1:0] b_me;
  logic [ WW-1:0] b_mb;
  logic [ WW-1:0] b_mp;
  logic           a_found[2];
  logic [NWW-1:0] a_word [2];
  logic           a_pass2[2];

  always_comb begin
    a_found[0] = f1 || f2;
    a_word[0]  = f1 ? w1 : w2;
    a_pass2[0] = !f1;
    if (f1) begin
      a_found[1] = f1x || f2;
      a_word[1]  = f1x ? w1x : w2;
      a_pass2[1] = !f1x;
    end else begin
      a_found[1] = f2x;
      a_word[1]  = w2x;
      a_pass2[1] = 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (a_valid) begin
      b_func <= a_s.func;
      b_sw   <= sw;
      b_ew   <= ew;
      b_bw   <= bw;
      b_pw   <= pw;
      b_ms   <= ge_mask(sb);
      b_me   <= le_mask(eb);
      b_mb   <= ge_mask(bb);
      b_mp   <= le_mask(pb);
      for (int k = 0; k < 2; k++) begin
        b_found[k] <= a_found[k];
        b_word[k]  <= a_word[k];
        b_pass2[k] <= a_pass2[k];
      end
    end
  end

  logic [WW-1:0] b_bits[2];
  logic b_hit[2];
  logic [WLg-1:0] b_bit[2];
  logic b_seg[2];  // the candidate's send is in progress (a continuation)
  logic b_tso[2];  // ... it may be a large send (a probe)
  logic b_sel;  // the second candidate supplies the grant

  // The words are read again: bits cleared since stage A (grants) are not granted. The
  // large-send flags of the found bit are read through the same word, so the late bit index
  // only drives a 32:1 multiplexer.
  for (genvar k = 0; k < 2; k++) begin : g_cand
    logic [WW-1:0] seg_word;
    logic [WW-1:0] tso_word;
    // Bits at or above the pass's first queue and at or below its last, in its edge words.
    logic [WW-1:0] lo_mask;
    logic [WW-1:0] hi_mask;

    // A word that is both edges of its pass (start and end, or base and the queue before
    // the start) takes both masks, as the candidate flags of stage A did.
    always_comb begin
      if (!b_pass2[k]) begin
        lo_mask = (b_word[k] == b_sw) ? b_ms : '1;
        hi_mask = (b_word[k] == b_ew) ? b_me : '1;
      end else begin
        lo_mask = (b_word[k] == b_bw) ? b_mb : '1;
        hi_mask = (b_word[k] == b_pw) ? b_mp : '1;
      end
    end

    assign b_bits[k] = b_found[k] ? (word_of(b_word[k]) & lo_mask & hi_mask) : '0;
    assign seg_word  = seg_map[int'(b_word[k])*WW+:WW];
    assign tso_word  = tso_map[int'(b_word[k])*WW+:WW];

    ebt_txsched_ffs #(
      .N(WW)
    ) u_enc_bit (
      .req  (b_bits[k]),
      .found(b_hit[k]),
      .idx  (b_bit[k])
    );

    assign b_seg[k] = seg_word[b_bit[k]];
    assign b_tso[k] = tso_word[b_bit[k]];
  end

  assign b_sel = !b_hit[0];
  assign qg       = b_sel ? QW'((int'(b_word[1]) << WLg) + int'(b_bit[1]))
                          : QW'((int'(b_word[0]) << WLg) + int'(b_bit[0]));
  assign g_cont = b_sel ? b_seg[1] : b_seg[0];
  assign g_probe = !g_cont && (b_sel ? b_tso[1] : b_tso[0]);
  // Every other condition is in the bitmap (the large-send checker asserts them at each
  // grant); a queue being reconfigured this cycle is not granted.
  // A configuration's read cycle grants nothing, so its clearing of the count finds the
  // count RAMs' grant write port free in the next cycle (the search is a miss).
  assign g_ok = b_valid && (b_hit[0] || b_hit[1]) && !(cfg_en && qcq == qg) && !cfg_rd;
  // The job of stage C: a configuration of the queue in this cycle does not cancel it, as
  // for a job already in the job FIFO: after a disable or scrub its old epoch makes it stale
  // in txdma; a stop leaves it to run, since it was granted before the stop.
  assign gr_valid = gc_valid;
  assign gr_qid = QID_W'(gc_q);
  assign gr_func = FUNC_W'(tab_g[TabW-1-:FIdxW]);
  assign gr_epoch = tab_g[EPOCH_W-1:0];
  assign gr_probe = gc_probe;
  assign gr_cont = gc_cont;
  assign miss = b_valid && !g_ok;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int f = 0; f < NumFunc; f++) begin
        last_q[f] <= '0;
      end
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        if (g_ok && FIdxW'(b_func) == FIdxW'(f)) last_q[f] <= qg;
      end
    end
  end

endmodule
