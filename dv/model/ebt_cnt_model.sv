// ebt_cnt_model: the reference model of the statistics counters (statistics unit page, "What
// is counted"), fed by the scoreboard with every TX and RX completion it matched and by the
// tests with the drops they predict. Seven counters per absolute queue and per function, in
// the register window's order: TX packets, TX bytes, TX errors, RX packets, RX bytes, RX
// drops, RX errors. A TX packet counts one packet of its host bytes (one per segment of a
// large send, header included), and an error when its status is not OK; an RX completion
// counts one packet of its length, and an error when it carries ip_bad, l4_bad, runt,
// fcs_err, bad_len, oversize or dma_err. A counter a test cannot predict exactly (drops under
// a flood, a refused large send) is marked inexact and is then only printed.
// A frame for which the classifier finds no destination (a filter miss with RX_MISS = 0 or
// with the PF's RX_DEFQ outside its RX range, a hit naming no enabled function, or a single
// destination that falls to an RX_DEFQ outside its RX range) counts in its port's
// no-destination counter only (statistics page, "What is counted"), predicted
// here from the model's classification; a miss with RX_MISS = 1 while the PF is disabled is
// an RX drop of function 0 and its default queue (refused by the receive buffer), and a
// replica whose RX_DEFQ is outside its function's range an RX drop of that function and of
// no queue. A no-buffer completion (flag no_buf) counts as an RX drop of its function and
// queue, not as an RX packet.
class ebt_cnt_model;
  localparam int NCNT = 7;
  localparam int C_TX_PKTS = 0;
  localparam int C_TX_BYTES = 1;
  localparam int C_TX_ERRORS = 2;
  localparam int C_RX_PKTS = 3;
  localparam int C_RX_BYTES = 4;
  localparam int C_RX_DROPS = 5;
  localparam int C_RX_ERRORS = 6;
  localparam bit [15:0] RX_ERR_FLAGS = 16'h03EA;  // ip_bad l4_bad runt fcs bad_len oversize dma

  longint unsigned q_cnt[int][NCNT];  // absolute TX queue (TX counters) or RX queue (RX)
  longint unsigned fn_cnt[int][NCNT];
  bit q_inexact[int][NCNT];
  bit fn_inexact[int][NCNT];
  bit drops_unknown = 0;  // a test cannot predict RX drops (port reset, flood)
  longint unsigned port_nodest[2] = '{0, 0};  // frames with no destination, per port
  bit nodest_unknown = 0;  // a test cannot predict them (frames into an unconfigured block)
  localparam bit [15:0] RX_FLAG_NO_BUF = 16'h0800;

  static function string cnt_name(int i);
    case (i)
      C_TX_PKTS:   return "TX packets";
      C_TX_BYTES:  return "TX bytes";
      C_TX_ERRORS: return "TX errors";
      C_RX_PKTS:   return "RX packets";
      C_RX_BYTES:  return "RX bytes";
      C_RX_DROPS:  return "RX drops";
      default:     return "RX errors";
    endcase
  endfunction

  function void add(int f, int q, int i, longint unsigned v);
    if (!fn_cnt.exists(f)) for (int k = 0; k < NCNT; k++) fn_cnt[f][k] = 0;
    fn_cnt[f][i] += v;
    if (q < 0) return;
    if (!q_cnt.exists(q)) for (int k = 0; k < NCNT; k++) q_cnt[q][k] = 0;
    q_cnt[q][i] += v;
  endfunction

  function longint unsigned q_get(int q, int i);
    return q_cnt.exists(q) ? q_cnt[q][i] : 0;
  endfunction

  function longint unsigned fn_get(int f, int i);
    return fn_cnt.exists(f) ? fn_cnt[f][i] : 0;
  endfunction

  function void mark_inexact(int f, int q, int i);
    if (!fn_inexact.exists(f)) for (int k = 0; k < NCNT; k++) fn_inexact[f][k] = 0;
    fn_inexact[f][i] = 1;
    if (q < 0) return;
    if (!q_inexact.exists(q)) for (int k = 0; k < NCNT; k++) q_inexact[q][k] = 0;
    q_inexact[q][i] = 1;
  endfunction

  function bit q_exact(int q, int i);
    return !(q_inexact.exists(q) && q_inexact[q][i]);
  endfunction

  function bit fn_exact(int f, int i);
    return !(fn_inexact.exists(f) && fn_inexact[f][i]);
  endfunction

  // A TX completion matched by the scoreboard.
  function void tx_done(ebt_tx_expect e);
    int nseg;
    int h;
    int pay;
    if (!e.tso) begin
      add(e.func, e.abs_q, C_TX_PKTS, 1);
      add(e.func, e.abs_q, C_TX_BYTES, longint'(e.host_len));
    end else if (e.status == ebt_pkg::TXS_OK && e.mss > 0) begin
      h    = e.hdr_len;
      pay  = e.host_len - h;
      nseg = (pay + e.mss - 1) / e.mss;
      add(e.func, e.abs_q, C_TX_PKTS, longint'(nseg));
      add(e.func, e.abs_q, C_TX_BYTES, longint'(e.host_len + (nseg - 1) * h));
    end else begin
      // A refused or failed large send: how many segments were cut is not predicted.
      mark_inexact(e.func, e.abs_q, C_TX_PKTS);
      mark_inexact(e.func, e.abs_q, C_TX_BYTES);
    end
    if (e.status != ebt_pkg::TXS_OK) add(e.func, e.abs_q, C_TX_ERRORS, 1);
  endfunction

  // An RX completion matched by the scoreboard (flags as written by the block, compared).
  function void rx_done(int f, int abs_q, int length, bit [15:0] flags);
    if ((flags & RX_FLAG_NO_BUF) != 0) begin
      add(f, abs_q, C_RX_DROPS, 1);
      return;
    end
    add(f, abs_q, C_RX_PKTS, 1);
    add(f, abs_q, C_RX_BYTES, longint'(length));
    if ((flags & RX_ERR_FLAGS) != 0) add(f, abs_q, C_RX_ERRORS, 1);
  endfunction

  // A predicted RX drop of function f (queue -1: counted for the function only).
  function void rx_drop(int f, int abs_q);
    add(f, abs_q, C_RX_DROPS, 1);
  endfunction

  // A frame of port p with no destination (predicted by the model's classification).
  function void nodest(int p);
    port_nodest[p]++;
  endfunction

  // Function-level reset: the function's counters and those of its queues are scrubbed
  // (statistics page, "Function-level reset scrub"): every event of the old incarnation is
  // discarded, so the counts restart from zero and are exact again (a caller that cannot
  // know the new incarnation's counts marks them inexact afterwards).
  function void clear_func(int f, ebt_fn_state s);
    fn_cnt.delete(f);
    fn_inexact.delete(f);
    for (int q = s.txq_base; q < s.txq_base + s.txq_count; q++)
    for (int i = C_TX_PKTS; i <= C_TX_ERRORS; i++) begin
      if (q_cnt.exists(q)) q_cnt[q][i] = 0;
      if (q_inexact.exists(q)) q_inexact[q][i] = 0;
    end
    for (int q = s.rxq_base; q < s.rxq_base + s.rxq_count; q++)
    for (int i = C_RX_PKTS; i <= C_RX_ERRORS; i++) begin
      if (q_cnt.exists(q)) q_cnt[q][i] = 0;
      if (q_inexact.exists(q)) q_inexact[q][i] = 0;
    end
  endfunction

  // Reset of the block: every counter restarts from zero.
  function void reset();
    q_cnt.delete();
    fn_cnt.delete();
    q_inexact.delete();
    fn_inexact.delete();
    drops_unknown  = 0;
    nodest_unknown = 0;
    port_nodest[0] = 0;
    port_nodest[1] = 0;
  endfunction
endclass
