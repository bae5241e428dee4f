// ebt_txsched_lsend: large-send state of one port's queues and the grantable work per function.
// Function: per TX queue three flop bitmaps: head_tso (the queue's oldest cached packet not
//           yet granted is a large send, so its grant is a probe), seg_active (its send has
//           more segments: the next grant is a continuation) and hold (a probe or continuation
//           is granted and its charge is not back); a QOP_STOP clears the queue's packets but
//           keeps seg_active and hold, so a send in progress runs to its end. Context credits
//           start at Cfg.tso_ctx; a probe takes one, a charge with ctx_rel and a ctx_free
//           pulse return one each. The grantable mask is: live, not held, and a continuation,
//           or cached packets (of an enabled queue) that need no credit or find one. Per
//           function it counts the work a search can find: pk (plain packets and
//           continuations) and pt (packets of queues whose head is a large send, usable only
//           with a credit); a held queue counts nothing, a stopped one its continuation only,
//           so a function is selected only when one of its queues can be granted. The
//           queues with a large send in progress (seg_active or hold) are given out as one
//           bitmap, for the drain acknowledgement of a stop.
// Latency:  flags and credits are written the cycle after their event, work counts the cycle
//           after that; charges and ctx_free pulses are registered on entry.
// Handshakes: none (events come from ebt_txsched_queue; charge and ctx_free have no ready).
module ebt_txsched_lsend
  import ebt_pkg::*;
  import ebt_txsched_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg     = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumFunc = Cfg.num_func,
  localparam int unsigned           NumQ    = Cfg.num_txq,
  localparam int unsigned           QW      = ebt_cfg_pkg::idx_w(NumQ),
  localparam int unsigned           FIdxW   = ebt_cfg_pkg::idx_w(NumFunc),
  localparam int unsigned           CtxW    = $clog2(Cfg.tso_ctx + 1)
) (
  input  logic                core_clk,
  input  logic                core_rst_n,
  // Queue state of ebt_txsched_queue
  input  logic [    NumQ-1:0] q_en,          // enabled and not stopped: takes packets
  input  logic [    NumQ-1:0] q_live,        // enabled or stopped: its send in progress goes on
  input  logic [    NumQ-1:0] elig,          // cached packets, not just granted
  input  logic [    NumQ-1:0] cnt_nz,        // cached packet count not zero
  output logic [    NumQ-1:0] grantable,
  output logic [    NumQ-1:0] seg_map,       // seg_active, for the grant's job kind
  output logic [    NumQ-1:0] tso_map,       // head_tso, for the grant's job kind
  output logic [    NumQ-1:0] send_map,      // seg_active or hold: a send in progress
  // Configuration of queue qcq this cycle (any op clears its packets; any but a stop its
  // send in progress)
  input  logic                cfg_en,
  input  logic [      QW-1:0] qcq,
  input  logic [TS_CNT_W-1:0] cnt_c,         // its cached packets
  input  logic                cfg_stop,      // an error stop
  /* verilator lint_off UNUSEDSIGNAL */  // the enable's function, for the checker's shadow
  input  logic                cfg_on,        // an enable of this port
  input  logic [   FIdxW-1:0] cfg_func,
  /* verilator lint_on UNUSEDSIGNAL */
  // Availability accepted for queue qa
  input  logic                a_ok,
  input  logic [      QW-1:0] qa,
  input  logic                a_tso,
  input  logic [TS_CNT_W-1:0] cnt_a,
  // Function of the availability's or the configuration's queue (table read)
  input  logic [   FIdxW-1:0] fs,
  // Grant of queue qg (stage B)
  input  logic                g_ok,
  input  logic [      QW-1:0] qg,
  input  logic                g_probe,       // seg_map and tso_map of qg, read in words
  input  logic                g_cont,
  // Grant of the last cycle (stage C); gu_ok: not overridden by a configuration of gc_q
  input  logic                gc_valid,
  input  logic                gu_ok,
  input  logic [      QW-1:0] gc_q,
  input  logic [TS_CNT_W-1:0] cnt_u,
  input  logic                g_nxt,         // the packet after the one granted is a large send
  input  logic [   FIdxW-1:0] fg,            // function of gc_q (table read)
  output logic                gc_cont,       // no packet count taken
  // Charges (no ready) and context-free pulses from txdma
  input  logic                charge_valid,
  input  logic [      QW-1:0] charge_qid,
  input  logic [   FIdxW-1:0] charge_func,   // the job's function: its queue's while held
  input  logic                charge_hold,
  input  logic                charge_more,   // seg_more
  input  logic                charge_rel,    // ctx_rel
  input  logic                ctx_free,
  input  logic [TS_CNT_W-1:0] cnt_h,
  // Selections and searches claiming work of a function (range stage, stages A, B, C)
  input  logic                sel_valid,     // the decision entering the range stage
  input  logic [   FIdxW-1:0] sel_func,
  /* verilator lint_off UNUSEDSIGNAL */  // the stages' functions, for the checker
  input  logic                s2_valid,
  input  logic [  FUNC_W-1:0] s2_func,
  input  logic                a_valid,
  input  logic [  FUNC_W-1:0] a_func,
  input  logic                b_valid,
  input  logic [  FUNC_W-1:0] b_func,
  input  logic [  FUNC_W-1:0] gc_func,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [ NumFunc-1:0] pk_ok
);

  localparam int unsigned DW = TS_PK_W + 2;  // signed delta of a per-function count

  if (Cfg.tso_ctx < 1 || Cfg.tso_ctx > (1 << TSO_CTX_W)) begin : g_bad_ctx
    $error("ebt_txsched_lsend: tso_ctx must be 1 to 16");
  end

  // ------------------------------------------------------------------ registered inputs
  logic h_valid;
  logic [QW-1:0] h_q;  // queue of the registered charge
  logic h_hold;
  logic h_more;
  logic h_rel;
  logic [FIdxW-1:0] h_func;
  logic free_r;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      h_valid <= 1'b0;
      free_r  <= 1'b0;
    end else begin
      h_valid <= charge_valid;
      free_r  <= ctx_free;
    end
  end

  always_ff @(posedge core_clk) begin
    if (charge_valid) begin
      h_q    <= charge_qid;
      h_hold <= charge_hold;
      h_more <= charge_more;
      h_rel  <= charge_rel;
      h_func <= charge_func;
    end
  end

  // ------------------------------------------------------------------ flags and credits
  logic [    NumQ-1:0] head_tso;
  logic [    NumQ-1:0] seg_act;
  logic [    NumQ-1:0] hold;
  logic [    CtxW-1:0] ctx_cnt;
  logic                ctx_ok;
  logic                unhold;  // the registered charge ends a hold
  logic                h_cf;  // a configuration of the charge's queue in the same cycle
  logic                h_seg;  // ... of a live queue whose send goes on (seg_more)
  logic                h_pkt;  // ... of an enabled queue whose send ended: packets count again
  logic                h_live;  // the charge changes its queue's work (h_seg or h_pkt)
  logic                h_same_a;  // an availability of the charge's queue in the same cycle
  logic [TS_CNT_W-1:0] h_cnt;  // its cached packets after this cycle's availability
  logic                h_tso;  // ... and whether they go to the credit-gated count
  logic                gc_pkt;  // the grant in stage C takes a packet (plain or probe)
  logic                gc_same_a;  // an availability of its queue in the same cycle
  logic                gc_left;  // the queue keeps a packet cached before this cycle's one
  logic                gc_next;  // the head after the grant is a large send
  logic [TS_CNT_W-1:0] cnt_a_pkt;  // qa's packets after this cycle's grant update
  logic                a_head;  // the availability's packet becomes its queue's head

  assign ctx_ok    = (ctx_cnt != '0);
  assign unhold    = h_valid && h_hold && hold[h_q];
  // A stop in the charge's cycle keeps the send going (its charge with seg_more still sets
  // seg_active) but takes the queue's packets: they are not counted again.
  assign h_cf      = cfg_en && (qcq == h_q);
  assign h_seg     = unhold && h_more && q_live[h_q] && !(h_cf && !cfg_stop);
  assign h_pkt     = unhold && !h_more && q_en[h_q] && !h_cf;
  assign h_live    = h_seg || h_pkt;
  assign h_same_a  = a_ok && (qa == h_q);
  assign h_cnt     = cnt_h + TS_CNT_W'(h_same_a);
  assign h_tso     = (cnt_h != '0) ? head_tso[h_q] : (h_same_a && a_tso);
  assign gc_pkt    = gu_ok && !gc_cont;
  assign gc_same_a = a_ok && (qa == gc_q);
  assign gc_left   = (cnt_u != TS_CNT_W'(1));
  assign gc_next   = gc_left ? g_nxt : (gc_same_a && a_tso);
  assign cnt_a_pkt = cnt_a - TS_CNT_W'(gc_pkt && gc_q == qa);
  assign a_head    = a_ok && (cnt_a_pkt == '0);

  // Every condition of a grant is in the bitmap (live, not held, a send in progress or a
  // cached packet that needs no credit or finds one), so the grant takes the first set bit
  // with no per-queue check after the search. A bit of a queue whose count is zero without
  // a send in progress is never set (elig implies a count; cnt_nz keeps the rule in the
  // bitmap rather than in a 1,024:1 read after it). elig implies q_en (it is set only for
  // an enabled queue and cleared by every configuration), so a stopped queue, live but not
  // enabled, is grantable only for its send's continuations; q_live in place of q_en keeps
  // the bitmap's depth.
  assign grantable = ~hold & q_live & (seg_act | (elig & cnt_nz & ~(head_tso &{NumQ{!ctx_ok}})));
  assign seg_map   = seg_act;
  assign tso_map   = head_tso;
  assign send_map  = seg_act | hold;

  // The first matching event below wins. A configuration and an availability never share a
  // cycle; a grant needs a queue without hold and a hold charge needs one with it, so those
  // two never meet on one queue either. The head moves on at a packet grant's count update
  // (stage C): the next cached packet's flag, or with none left the flag of an availability
  // of the queue in the same cycle (the grant's rule covers it); an availability that finds
  // its queue empty makes its packet the head. The queue's eligibility bit is clear in the
  // two cycles after its grant, so no search reads head_tso before stage C has written it.
  // The flags are written bit by bit from one-hot decodes of the events' queues: one
  // multiplexer per flag bit between its events and an enable, instead of an indexed write
  // per event.
  logic [NumQ-1:0] oh_ah;  // availability that makes its packet the head
  logic [NumQ-1:0] oh_gc;  // packet grant's count update
  logic [NumQ-1:0] oh_uh;  // charge ending a hold
  logic [NumQ-1:0] oh_gh;  // probe or continuation granted
  logic [NumQ-1:0] oh_cf;  // configuration

  ebt_txsched_dec #(
    .N(NumQ)
  ) u_dec_ah (
    .en (a_head),
    .idx(qa),
    .oh (oh_ah)
  );

  ebt_txsched_dec #(
    .N(NumQ)
  ) u_dec_gc (
    .en (gc_pkt),
    .idx(gc_q),
    .oh (oh_gc)
  );

  ebt_txsched_dec #(
    .N(NumQ)
  ) u_dec_uh (
    .en (unhold),
    .idx(h_q),
    .oh (oh_uh)
  );

  ebt_txsched_dec #(
    .N(NumQ)
  ) u_dec_gh (
    .en (g_ok && (g_probe || g_cont)),
    .idx(qg),
    .oh (oh_gh)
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
      head_tso <= '0;
      seg_act  <= '0;
      hold     <= '0;
    end else begin
      for (int q = 0; q < NumQ; q++) begin
        // Configuration, then the grant's update, then the availability.
        if (oh_cf[q]) begin
          head_tso[q] <= 1'b0;
        end else if (oh_gc[q]) begin
          head_tso[q] <= gc_next;
        end else if (oh_ah[q]) begin
          head_tso[q] <= a_tso;
        end
        // A probe or continuation granted, then the charge ending the hold.
        if (oh_gh[q]) begin
          hold[q] <= 1'b1;
        end else if (oh_uh[q]) begin
          hold[q] <= 1'b0;
        end
        // Configuration other than a stop, then the charge ending the hold (a stop of its
        // queue in the same cycle leaves it live).
        if (oh_cf[q] && !cfg_stop) begin
          seg_act[q] <= 1'b0;
        end else if (oh_uh[q]) begin
          seg_act[q] <= h_more && q_live[h_q];
        end
      end
    end
  end

  // Credits: a probe takes one; both returns may come in one cycle. They never exceed the
  // contexts (checker), so the sum needs no extra bit.
  logic [CtxW-1:0] ctx_nxt;

  assign ctx_nxt = ctx_cnt - CtxW'(g_ok && g_probe) + CtxW'(h_valid && h_rel) + CtxW'(free_r);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ctx_cnt <= CtxW'(Cfg.tso_ctx);
    end else begin
      ctx_cnt <= ctx_nxt;
    end
  end

  // ------------------------------------------------------------------ stage C kind
  logic gc_probe;

  always_ff @(posedge core_clk) begin
    if (g_ok) begin
      gc_probe <= g_probe;
      gc_cont  <= g_cont;
    end
  end

  // ------------------------------------------------------------------ work per function
  // A queue counts, by its state: held 0; mid-send 1 in pk; head_tso its cached packets in
  // pt; else its cached packets in pk. Each event adds the change of its queue's share.
  typedef logic signed [DW-1:0] delta_t;

  // The availability and the configuration never share a cycle (the availability is not
  // ready in the configuration's read cycle) and both take their function from the table's
  // port S read, so they share one source: three registered changes per cycle, not four.
  localparam int unsigned NumSrc = 3;
  localparam int unsigned SrcS = 0;  // availability or configuration (port S)
  localparam int unsigned SrcC = 1;  // grant count update (stage C)
  localparam int unsigned SrcH = 2;  // charge ending a hold

  logic   [NumSrc-1:0] src_v;
  logic   [ FIdxW-1:0] src_f  [NumSrc];
  delta_t              src_dpk[NumSrc];
  delta_t              src_dpt[NumSrc];

  function automatic delta_t dcnt(logic [TS_CNT_W-1:0] c);
    return delta_t'({1'b0, c});
  endfunction

  logic   a_kind;  // the availability's packet counts in pt (its queue's head is a large send)
  logic   av_v;  // the availability changes its function's work
  logic   cf_v;  // the configuration does
  delta_t cf_dpk;
  delta_t cf_dpt;

  // A counted availability's queue is not held, so a grant of it in the same cycle is plain;
  // after that grant the head is the one the grant moved to.
  assign a_kind = (gc_pkt && gc_q == qa) ? gc_next : (a_head ? a_tso : head_tso[qa]);

  // Configuration: the queue's share leaves; with a grant update of the queue dropped in
  // this cycle the share is the one before that grant. A stop takes the packets only: a
  // queue mid-send between two segments keeps its continuation in pk (a stopped queue has
  // no packets, so its later disable or scrub takes that continuation alone).
  always_comb begin
    cf_v   = cfg_en && q_live[qcq];
    cf_dpk = '0;
    cf_dpt = '0;
    if (gc_valid && gc_q == qcq) begin
      if (gc_cont) begin
        cf_dpk = -delta_t'(1);
      end else if (gc_probe) begin
        cf_dpt = -dcnt(cnt_c);
      end else begin
        cf_dpk = -dcnt(cnt_c);
      end
    end else if (hold[qcq]) begin
      cf_v = 1'b0;
    end else if (seg_act[qcq]) begin
      if (cfg_stop) begin
        cf_v = 1'b0;
      end else begin
        cf_dpk = -delta_t'(1);
      end
    end else if (head_tso[qcq]) begin
      cf_dpt = -dcnt(cnt_c);
    end else begin
      cf_dpk = -dcnt(cnt_c);
    end
  end

  // Availability of a queue that is neither held nor mid-send.
  assign av_v = a_ok && !hold[qa] && !seg_act[qa];

  always_comb begin
    src_v       = '0;
    src_f[SrcS] = fs;
    src_f[SrcC] = fg;
    src_f[SrcH] = h_func;
    for (int s = 0; s < NumSrc; s++) begin
      src_dpk[s] = '0;
      src_dpt[s] = '0;
    end
    // Port S: the configuration's change, else the availability's.
    src_v[SrcS] = av_v || cf_v;
    if (cfg_en) begin
      src_dpk[SrcS] = cf_dpk;
      src_dpt[SrcS] = cf_dpt;
    end else if (a_kind) begin
      src_dpt[SrcS] = delta_t'(1);
    end else begin
      src_dpk[SrcS] = delta_t'(1);
    end
    // Grant: a plain packet leaves its count (the rest move to pt when the next head is a
    // large send), a probe parks the queue, a continuation leaves the mid-send unit.
    src_v[SrcC] = gu_ok;
    if (gc_probe) begin
      src_dpt[SrcC] = -dcnt(cnt_u);
    end else if (gc_cont || !(gc_left && g_nxt)) begin
      src_dpk[SrcC] = -delta_t'(1);
    end else begin
      src_dpk[SrcC] = -dcnt(cnt_u);
      src_dpt[SrcC] = dcnt(cnt_u) - delta_t'(1);
    end
    // Charge ending a hold: mid-send again, or the queue's packets count again.
    src_v[SrcH] = h_live;
    if (h_more) begin
      src_dpk[SrcH] = delta_t'(1);
    end else if (h_tso) begin
      src_dpt[SrcH] = dcnt(h_cnt);
    end else begin
      src_dpk[SrcH] = dcnt(h_cnt);
    end
  end

  // The deltas are registered and added one cycle later: the event's state reads (1,024:1
  // multiplexers behind the availability input) and the per-function sum (a multiplexer and
  // a five-operand add) are in different cycles. A grant's decrement is then still claimed
  // for one cycle after stage C (r_valid below), so the lag never shows a granted packet as
  // unclaimed work; other events only make the count lag, at worst costing a miss.
  logic   [NumSrc-1:0] d_v;
  logic   [ FIdxW-1:0] d_f     [NumSrc];
  delta_t              d_dpk   [NumSrc];
  delta_t              d_dpt   [NumSrc];
  logic                r_valid;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      d_v     <= '0;
      r_valid <= 1'b0;
    end else begin
      d_v     <= src_v;
      r_valid <= gc_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    for (int s = 0; s < NumSrc; s++) begin
      if (src_v[s]) begin
        d_f[s]   <= src_f[s];
        d_dpk[s] <= src_dpk[s];
        d_dpt[s] <= src_dpt[s];
      end
    end
  end

  logic [TS_PK_W-1:0] pk[NumFunc];
  logic [TS_PK_W-1:0] pt[NumFunc];

  // The count of function x after every registered event.
  function automatic logic [TS_PK_W-1:0] upd(logic [FIdxW-1:0] x, logic [TS_PK_W-1:0] v,
                                             logic pick_pt);
    delta_t r;
    r = delta_t'({2'b00, v});
    for (int s = 0; s < NumSrc; s++) begin
      if (d_v[s] && d_f[s] == x) r = r + (pick_pt ? d_dpt[s] : d_dpk[s]);
    end
    return TS_PK_W'(r);
  endfunction

  // Each source's new count includes every change of its function, so sources of the same
  // function write the same value. The counts are written entry by entry (one multiplexer per
  // bit between the sources and an enable), not by an indexed write per source.
  logic [TS_PK_W-1:0] pk_new[NumSrc];
  logic [TS_PK_W-1:0] pt_new[NumSrc];

  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      pk_new[s] = upd(d_f[s], pk[d_f[s]], 1'b0);
      pt_new[s] = upd(d_f[s], pt[d_f[s]], 1'b1);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int f = 0; f < NumFunc; f++) begin
        pk[f] <= '0;
        pt[f] <= '0;
      end
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        for (int s = 0; s < NumSrc; s++) begin
          if (d_v[s] && d_f[s] == FIdxW'(f)) begin
            pk[f] <= pk_new[s];
            pt[f] <= pt_new[s];
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------ selectable functions
  // Work not claimed by the selections and searches in flight and the grants not yet counted
  // (range stage, stages A, B, C and the delta register: at most five); counts saturate at 6
  // so the compare stays small. The claims are kept as one-hot function vectors per stage,
  // moved along with the search (the decision's is decoded on entry to the range stage), so
  // that the next decision starts from flops and not from function compares.
  function automatic logic [2:0] sat6(logic [TS_PK_W-1:0] v);
    return (v > TS_PK_W'(6)) ? 3'd6 : 3'(v);
  endfunction

  logic [NumFunc-1:0] s2_oh;  // function of the selection in the range stage, one-hot
  logic [NumFunc-1:0] a_oh;  // ... of the search in stage A (zero: none)
  logic [NumFunc-1:0] b_oh;  // ... in stage B
  logic [NumFunc-1:0] gc_oh;  // ... of the grant in stage C
  logic [NumFunc-1:0] r_oh;  // ... of the grant whose change is registered

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s2_oh <= '0;
      a_oh  <= '0;
      b_oh  <= '0;
      gc_oh <= '0;
      r_oh  <= '0;
    end else begin
      s2_oh <= sel_valid ? (NumFunc'(1) << sel_func) : '0;
      a_oh  <= s2_oh;
      b_oh  <= a_oh;
      gc_oh <= g_ok ? b_oh : '0;
      r_oh  <= gc_oh;
    end
  end

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      logic [3:0] work;
      logic [2:0] claims;
      work     = 4'(sat6(pk[f])) + (ctx_ok ? 4'(sat6(pt[f])) : 4'd0);
      claims   = 3'(s2_oh[f]) + 3'(a_oh[f]) + 3'(b_oh[f]) + 3'(gc_oh[f]) + 3'(r_oh[f]);
      pk_ok[f] = (work > 4'(claims));
    end
  end

endmodule
