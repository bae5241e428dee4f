// ebt_stop_log: reads the queue-stop tap of the testbench top (ebt_tb_pkg::g_stop_tap, one TX
// queue's grants, charges, metas taken by txoff, descriptor requests taken by dfetch, queue
// operations and error reports taken by qm) to place a stop among a large send's jobs.
// Every time is a core cycle (-1: none). Observation only: expected outcomes come from the
// model (ebt_tx_stop).
class ebt_stop_log;
  // Start logging queue q (absolute TX queue), forgetting what was logged before.
  static function void start(int q);
    g_stop_tap.delete();
    g_stop_tap_q = q;
  endfunction

  static function void stop();
    g_stop_tap_q = -1;
  endfunction

  // First event of a kind after cycle `after` whose flags masked by mask equal want, and
  // whose value equals val when val >= 0.
  static function longint first(int kind, int mask, int want, longint after = -1, longint val = -1);
    foreach (g_stop_tap[i])
    if (int'(g_stop_tap[i].kind) == kind && longint'(g_stop_tap[i].cyc) > after &&
        (int'(g_stop_tap[i].flags) & mask) == want &&
        (val < 0 || longint'(g_stop_tap[i].val) == val))
      return longint'(g_stop_tap[i].cyc);
    return -1;
  endfunction

  // Events of a kind in cycles (lo, hi] whose flags masked by mask equal want.
  static function int count(int kind, int mask, int want, longint lo, longint hi);
    int n = 0;
    foreach (g_stop_tap[i])
    if (int'(g_stop_tap[i].kind) == kind && longint'(g_stop_tap[i].cyc) > lo &&
        longint'(g_stop_tap[i].cyc) <= hi && (int'(g_stop_tap[i].flags) & mask) == want)
      n++;
    return n;
  endfunction

  // qm's first QOP_STOP push for the queue.
  static function longint stop_push();
    return first(TAP_QOP, 0, 0, -1, longint'(ebt_pkg::QOP_STOP));
  endfunction

  // Packet and probe grants (not continuations) in cycles (lo, hi].
  static function int packet_grants(longint lo, longint hi);
    return count(TAP_GRANT, 2, 0, lo, hi);
  endfunction

  static function int cont_grants(longint lo, longint hi);
    return count(TAP_GRANT, 2, 2, lo, hi);
  endfunction

  // The first probe grant.
  static function longint probe_grant();
    return first(TAP_GRANT, 3, 1);
  endfunction

  // A large send's end is its last job: the end job of a failed send (a meta with seg_end,
  // no data), or its last segment when every segment was cut before the failure was known.
  // The charge that cuts it after cycle `after`: hold, ctx_rel, no seg_more.
  static function longint send_end_charge(longint after);
    return first(TAP_CHARGE, 7, 5, after);
  endfunction

  // txoff takes the meta of a send's last job (seg_last) after cycle `after`.
  static function longint send_end_take(longint after);
    return first(TAP_META, 4, 4, after);
  endfunction

  // Descriptor requests dfetch took in cycles (lo, hi] (txdma asks once per packet grant).
  static function int desc_reqs(longint lo, longint hi);
    return count(TAP_DREQ, 0, 0, lo, hi);
  endfunction

  // Cycles of the descriptor requests dfetch took, in order (txdma asks for the queue's
  // packets in ring order, one request per packet or probe grant).
  static function void desc_req_times(ref longint t[$]);
    t = {};
    foreach (g_stop_tap[i])
    if (int'(g_stop_tap[i].kind) == TAP_DREQ) t.push_back(longint'(g_stop_tap[i].cyc));
  endfunction

  // The first error report qm took for the queue: source (TAP_SRC_*), cause and index.
  static function longint first_qerr(output int src, output int cause, output int idx);
    src   = -1;
    cause = -1;
    idx   = -1;
    foreach (g_stop_tap[i])
    if (int'(g_stop_tap[i].kind) == TAP_QERR) begin
      src   = int'(g_stop_tap[i].flags);
      cause = int'(g_stop_tap[i].val[19:16]);
      idx   = int'(g_stop_tap[i].val[15:0]);
      return longint'(g_stop_tap[i].cyc);
    end
    return -1;
  endfunction

  static function string src_name(int s);
    case (s)
      TAP_SRC_DFETCH: return "dfetch";
      TAP_SRC_TXDMA:  return "txdma";
      TAP_SRC_CMPL:   return "cmpl";
      default:        return "none";
    endcase
  endfunction

  // Print the log (for a failing round).
  static function void dump(string who);
    foreach (g_stop_tap[i])
    $display(
      "%s: tap cycle %0d kind %0d flags %02h value %08h",
      who,
      g_stop_tap[i].cyc,
      g_stop_tap[i].kind,
      g_stop_tap[i].flags,
      g_stop_tap[i].val
    );
  endfunction
endclass
