// ebt_txsched_lsend_chk: concurrent assertions of ebt_txsched_lsend, bound to every instance.
// Function: context credits stay within 0..Cfg.tso_ctx; a packet grant is a probe exactly
//           when its packet was announced as a large send, and head_tso of an enabled queue
//           with packets is the flag of its oldest one (shadow flags); a continuation only
//           for a send in progress; a held queue is not granted before its charge; a hold
//           charge only for a held queue, not in its grant's count-update cycle; a grant is
//           of an enabled queue with a cached packet or of a live (enabled or stopped) queue
//           with a send in progress; a stop keeps the queue's seg_active and hold, leaves it
//           no packet, and its continuation stays grantable. Against a shadow count per
//           queue: the eligibility bit is set for every enabled queue with packets outside
//           its two cycles after a grant, and, whenever no work-count change is in flight,
//           each function's pk and pt equal the sum of its queues' shares, and a function
//           with a grantable queue is selectable; the counts read for the availability,
//           configuration, grant and charge equal it. Against a shadow function per queue:
//           the functions read from the table and the charge's at the end of a hold. The
//           one-hot claims of the decision and search stages match their functions.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_txsched_lsend_chk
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
  input logic                core_clk,
  input logic                core_rst_n,
  input logic [    NumQ-1:0] q_en,
  input logic [    NumQ-1:0] q_live,
  input logic [    NumQ-1:0] elig,
  input logic [    NumQ-1:0] cnt_nz,
  input logic [    NumQ-1:0] grantable,
  input logic [    CtxW-1:0] ctx_cnt,
  input logic                cfg_en,
  input logic                cfg_on,
  input logic                cfg_stop,
  input logic [   FIdxW-1:0] cfg_func,
  input logic [      QW-1:0] qcq,
  input logic                a_ok,
  input logic [      QW-1:0] qa,
  input logic                a_tso,
  input logic [   FIdxW-1:0] fs,
  input logic [   FIdxW-1:0] fg,
  input logic [   FIdxW-1:0] h_func,
  input logic                h_live,
  input logic [TS_CNT_W-1:0] cnt_a,
  input logic [TS_CNT_W-1:0] cnt_c,
  input logic [TS_CNT_W-1:0] cnt_u,
  input logic [TS_CNT_W-1:0] cnt_h,
  input logic                g_ok,
  input logic                g_probe,
  input logic                g_cont,
  input logic [      QW-1:0] qg,
  input logic [    NumQ-1:0] hold,
  input logic [    NumQ-1:0] seg_act,
  input logic [    NumQ-1:0] head_tso,
  input logic                h_valid,
  input logic                h_hold,
  input logic                h_more,
  input logic                h_rel,
  input logic [      QW-1:0] h_q,
  input logic                free_r,
  input logic                gc_valid,
  input logic                gu_ok,
  input logic                gc_cont,
  input logic [      QW-1:0] gc_q,
  input logic                s2_valid,
  input logic                a_valid,
  input logic                b_valid,
  input logic                r_valid,
  input logic [  FUNC_W-1:0] s2_func,
  input logic [  FUNC_W-1:0] a_func,
  input logic [  FUNC_W-1:0] b_func,
  input logic [  FUNC_W-1:0] gc_func,
  input logic [ NumFunc-1:0] s2_oh,
  input logic [ NumFunc-1:0] a_oh,
  input logic [ NumFunc-1:0] b_oh,
  input logic [ NumFunc-1:0] gc_oh,
  input logic [ NumFunc-1:0] r_oh,
  input logic [         2:0] d_v,
  input logic [ TS_PK_W-1:0] pk        [NumFunc],
  input logic [ TS_PK_W-1:0] pt        [NumFunc],
  input logic [ NumFunc-1:0] pk_ok
);

  localparam int unsigned MaxWork = NumQ * 16;

  int unsigned ret_n;
  int unsigned take_n;

  assign ret_n  = 32'(h_valid && h_rel) + 32'(free_r);
  assign take_n = 32'(g_ok && g_probe);

  a_ctx_max :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) 32'(ctx_cnt) <= Cfg.tso_ctx);
  a_ctx_ret :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    32'(ctx_cnt) + ret_n <= Cfg.tso_ctx + take_n);
  a_probe_credit :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) g_ok && g_probe |-> ctx_cnt != '0);
  a_cont_active :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    g_ok && g_cont |-> seg_act[qg] && !g_probe);
  a_grant_live :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) g_ok |-> q_live[qg]);
  // No packet or probe of a stopped queue: only its send's continuations.
  a_grant_enabled :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) g_ok && !g_cont |-> q_en[qg]);
  a_grant_count :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) g_ok && !g_cont |-> cnt_nz[qg]);
  a_grant_kind :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    g_ok |-> g_cont == seg_act[qg] && g_probe == (!seg_act[qg] && head_tso[qg]));
  a_no_grant_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) g_ok |-> !hold[qg]);
  a_hold_charge :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) h_valid && h_hold |-> hold[h_q]);
  a_hold_charge_late :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    h_valid && h_hold |-> !(gc_valid && gc_q == h_q));

  // A wrapped count reads as more work than every queue can hold.
  logic work_wrap;

  always_comb begin
    work_wrap = 1'b0;
    for (int f = 0; f < NumFunc; f++) begin
      if (32'(pk[f]) > MaxWork || 32'(pt[f]) > MaxWork) work_wrap = 1'b1;
    end
  end

  a_work_range :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !work_wrap);

  // ------------------------------------------------------------------ stopped queues
  // Live covers enabled; a send in progress only on a live queue; a stopped queue (live,
  // not enabled) has no packet, eligibility or large-send head (no availability counted
  // after the stop), and its send's next continuation is grantable once its charge is back.
  logic [NumQ-1:0] stopped;

  assign stopped = q_live & ~q_en;

  a_live_covers_en :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) (q_en & ~q_live) == '0);
  a_seg_live :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) (seg_act & ~q_live) == '0);
  a_stopped_no_pkt :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (stopped & (cnt_nz | elig | head_tso)) == '0);
  a_stopped_cont :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (stopped & seg_act & ~hold & ~grantable) == '0);

  // A stop of a live queue keeps its send in progress: the cycle after, the queue is live
  // and not enabled, with hold and seg_active as before the stop, or, when the queue's
  // hold charge came in the stop's cycle, released with seg_active from the charge.
  logic          st_v;
  logic [QW-1:0] st_q;
  logic          st_seg;
  logic          st_hold;
  logic          st_chg;
  logic          st_more;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      st_v <= 1'b0;
    end else begin
      st_v <= cfg_en && cfg_stop && q_live[qcq];
    end
  end

  always_ff @(posedge core_clk) begin
    st_q    <= qcq;
    st_seg  <= seg_act[qcq];
    st_hold <= hold[qcq];
    st_chg  <= h_valid && h_hold && hold[h_q] && (h_q == qcq);
    st_more <= h_more;
  end

  a_stop_keeps_send :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    st_v |-> q_live[st_q] && !q_en[st_q] &&
    (st_chg ? (!hold[st_q] && (seg_act[st_q] == st_more)) :
              ((hold[st_q] == st_hold) && (seg_act[st_q] == st_seg))));

  // ------------------------------------------------------------------ shadow counts
  // Packets announced minus packets granted (a continuation takes none), cleared by every
  // configuration of the queue; the function is the one of the queue's last enable.
  int unsigned sh_cnt [NumQ];
  int unsigned sh_func[NumQ];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int q = 0; q < NumQ; q++) begin
        sh_cnt[q]  <= 0;
        sh_func[q] <= 0;
      end
    end else begin
      if (cfg_en) begin
        sh_cnt[qcq] <= 0;
        if (cfg_on) sh_func[qcq] <= 32'(cfg_func);
      end else if (a_ok && !(gu_ok && !gc_cont && gc_q == qa)) begin
        sh_cnt[qa] <= sh_cnt[qa] + 1;
      end
      if (gu_ok && !gc_cont) begin
        sh_cnt[gc_q] <= sh_cnt[gc_q] - ((a_ok && qa == gc_q) ? 0 : 1);
      end
    end
  end

  // Large-send flag of each announced packet, by announcement number (sh_a) modulo the
  // ring; sh_d counts packet grants. The head (the packet granted next) is entry sh_d.
  localparam int unsigned FlagN = 16;

  int unsigned sh_a [NumQ];
  int unsigned sh_d [NumQ];
  bit          sh_fl[NumQ] [FlagN];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int q = 0; q < NumQ; q++) begin
        sh_a[q] <= 0;
        sh_d[q] <= 0;
      end
    end else begin
      if (cfg_en) begin
        sh_a[qcq] <= 0;
        sh_d[qcq] <= 0;
      end
      if (a_ok) begin
        sh_fl[qa][sh_a[qa]%FlagN] <= a_tso;
        sh_a[qa]                  <= sh_a[qa] + 1;
      end
      if (gu_ok && !gc_cont) sh_d[gc_q] <= sh_d[gc_q] + 1;
    end
  end

  // A packet grant is a probe exactly when its packet was announced as a large send.
  a_grant_large :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    g_ok && !g_cont |-> g_probe == sh_fl[qg][sh_d[qg]%FlagN]);

  logic head_bad;

  always_comb begin
    head_bad = 1'b0;
    for (int q = 0; q < NumQ; q++) begin
      if (q_en[q] && sh_a[q] != sh_d[q] && head_tso[q] != sh_fl[q][sh_d[q]%FlagN]) begin
        head_bad = 1'b1;
      end
    end
  end

  a_head_flag :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !head_bad);

  // Counts read from the count RAMs (before this cycle's updates) against the shadow.
  a_cnt_avail :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) a_ok |-> 32'(cnt_a) == sh_cnt[qa]);
  a_cnt_cfg :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    cfg_en && q_live[qcq] |-> 32'(cnt_c) == sh_cnt[qcq]);
  a_cnt_grant :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    gu_ok |-> 32'(cnt_u) == sh_cnt[gc_q]);
  a_cnt_charge :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    h_live |-> 32'(cnt_h) == sh_cnt[h_q]);

  // The one-hot claims of the stages against their valid bits and functions.
  logic [FUNC_W-1:0] r_func_sh;

  always_ff @(posedge core_clk) begin
    if (gc_valid) r_func_sh <= gc_func;
  end

  function automatic logic [NumFunc-1:0] oh(logic v, logic [FUNC_W-1:0] f);
    return v ? (NumFunc'(1) << f) : '0;
  endfunction

  // The range stage carries the decision of the cycle before into stage A unchanged.
  logic              s2_valid_d;
  logic [FUNC_W-1:0] s2_func_d;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s2_valid_d <= 1'b0;
      s2_func_d  <= '0;
    end else begin
      s2_valid_d <= s2_valid;
      s2_func_d  <= s2_func;
    end
  end

  a_range_stage :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    a_valid == s2_valid_d && (a_valid -> a_func == s2_func_d));
  a_claim_s2 :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) s2_oh == oh(s2_valid, s2_func));
  a_claim_a :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) a_oh == oh(a_valid, a_func));
  a_claim_b :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) b_oh == oh(b_valid, b_func));
  a_claim_c :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) gc_oh == oh(gc_valid, gc_func));
  a_claim_r :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) r_oh == oh(r_valid, r_func_sh));

  // Functions read from the table and the held job's function.
  a_func_avail :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) a_ok |-> 32'(fs) == sh_func[qa]);
  a_func_cfg :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    cfg_en && q_live[qcq] && !cfg_on |-> 32'(fs) == sh_func[qcq]);
  a_func_grant :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    gc_valid |-> 32'(fg) == sh_func[gc_q]);
  a_func_charge :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    h_live |-> 32'(h_func) == sh_func[h_q]);

  // Queues granted one and two cycles ago: their eligibility bit is clear until the re-set.
  logic          g1_v;
  logic          g2_v;
  logic [QW-1:0] g1_q;
  logic [QW-1:0] g2_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      g1_v <= 1'b0;
      g2_v <= 1'b0;
      g1_q <= '0;
      g2_q <= '0;
    end else begin
      g1_v <= g_ok;
      g2_v <= g1_v;
      g1_q <= qg;
      g2_q <= g1_q;
    end
  end

  // The design's zero flags and eligibility bits against the shadow counts. A queue with
  // packets whose bit stays clear is never granted again; a count that disagrees with the
  // announcements grants too many packets or strands them.
  logic cnt_bad;
  logic elig_lost;
  logic elig_extra;

  always_comb begin
    cnt_bad    = 1'b0;
    elig_lost  = 1'b0;
    elig_extra = 1'b0;
    for (int q = 0; q < NumQ; q++) begin
      // (A queue never configured holds its initial count; only enabled ones are used.)
      if (q_en[q] && (cnt_nz[q] != (sh_cnt[q] != 0) || sh_cnt[q] > 16)) cnt_bad = 1'b1;
      if (q_en[q] && sh_cnt[q] != 0 && !elig[q] && !(g1_v && g1_q == QW'(q)) &&
          !(g2_v && g2_q == QW'(q)))
        elig_lost = 1'b1;
      if (elig[q] && (!q_en[q] || sh_cnt[q] == 0)) elig_extra = 1'b1;
    end
  end

  a_count_shadow :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !cnt_bad);
  a_elig_kept :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !elig_lost);
  a_elig_count :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !elig_extra);

  // ------------------------------------------------------------------ work per function
  // With no work-count change registered (d_v) and no grant in its count-update cycle (a
  // probe or continuation sets hold at the grant, its change follows a cycle later), the
  // counts must equal the sum of the queues' shares: held 0; mid-send 1 in pk; head_tso its
  // packets in pt; else its packets in pk. With no search or grant in flight either, every
  // function with a grantable queue must be selectable. Evaluated every fourth such cycle.
  logic [1:0] samp;
  logic       quiet;
  logic       idle;
  logic       work_drift;
  logic       work_hidden;

  assign quiet = (d_v == '0) && !gc_valid;
  assign idle  = quiet && !s2_valid && !a_valid && !b_valid && !r_valid;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      samp        <= '0;
      work_drift  <= 1'b0;
      work_hidden <= 1'b0;
    end else begin
      samp        <= samp + 1'b1;
      work_drift  <= 1'b0;
      work_hidden <= 1'b0;
      if (quiet && samp == '0) begin
        int unsigned exp_pk[NumFunc];
        int unsigned exp_pt[NumFunc];
        bit          has_g [NumFunc];
        for (int f = 0; f < NumFunc; f++) begin
          exp_pk[f] = 0;
          exp_pt[f] = 0;
          has_g[f]  = 1'b0;
        end
        for (int q = 0; q < NumQ; q++) begin
          if (sh_func[q] < NumFunc) begin
            if (hold[q]) begin
              // counts nothing
            end else if (seg_act[q]) begin
              exp_pk[sh_func[q]] += 1;
            end else if (sh_cnt[q] != 0 && sh_fl[q][sh_d[q]%FlagN]) begin
              exp_pt[sh_func[q]] += sh_cnt[q];
            end else begin
              exp_pk[sh_func[q]] += sh_cnt[q];
            end
            if (grantable[q]) has_g[sh_func[q]] = 1'b1;
          end
        end
        for (int f = 0; f < NumFunc; f++) begin
          if (32'(pk[f]) != exp_pk[f] || 32'(pt[f]) != exp_pt[f]) begin
            work_drift <= 1'b1;
            $display("%m: function %0d work pk %0d pt %0d, its queues' shares %0d and %0d", f,
                     pk[f], pt[f], exp_pk[f], exp_pt[f]);
          end
          if (idle && has_g[f] && !pk_ok[f]) begin
            work_hidden <= 1'b1;
            $display("%m: function %0d has a grantable queue but is not selectable", f);
          end
        end
      end
    end
  end

  a_work_shares :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !work_drift);
  a_work_visible :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !work_hidden);

endmodule
