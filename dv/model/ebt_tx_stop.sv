// ebt_tx_stop: the model's rules for a TX queue stopped by an error while one of its large
// sends is in flight, written from the inter-unit interfaces page ("Queue configuration
// push", QOP_STOP; "Error reports"; "Large sends (TSO)"), the host programming model
// ("Descriptor errors", TX completion) and the register map (Q_STATUS). A stop stops new work
// only: txsched grants no further packet of the queue, and every packet whose descriptors
// dfetch gave out before the stop, and every large send whose probe has them, runs to its end
// with its completion; a packet whose descriptor request reaches dfetch after the stop is
// flushed without a completion, and no later packet is sent or completed. While a large send
// is in flight its queue is granted nothing but the send's continuations, so a stop that
// falls before the send's last segment is cut keeps exactly the packets up to and including
// the send. A large send that fails at segment k (payload read error there) sends segments 0
// to k-1 and gets its one completion with status 1; one refused at its first segment sends
// nothing and completes with that segment's status. A descriptor read error stops the queue
// at the first descriptor of the failing beat (ebt_nic_model::desc_fail_index): no packet
// with a descriptor at or past it is fetched. qm records the first error report it takes for
// the queue (cause and index in Q_STATUS). The functions act on the scoreboard's predictions
// of one queue, in ring order, of packets not yet completed.
class ebt_tx_stop;
  // Keep the first n predictions of queue q not yet completed; withdraw the frames and
  // completions of every later one (none of them may have sent a frame yet).
  static function void keep_first(ebt_scoreboard sb, int q, int n);
    int nfr;
    if (!sb.txc_exp.exists(q)) return;
    nfr = 0;
    for (int i = n; i < sb.txc_exp[q].size(); i++) nfr += sb.txc_exp[q][i].frames.size();
    if (nfr > sb.tx_exp[q].size())
      $fatal(
        1, "tx_stop: queue %0d: %0d frames to withdraw, %0d predicted", q, nfr, sb.tx_exp[q].size()
      );
    sb.withdraw_tx(q, nfr, sb.txc_exp[q].size() > n ? sb.txc_exp[q].size() - n : 0);
  endfunction

  // Keep the first n predictions of queue q; the next m may or may not run (their descriptor
  // requests reached dfetch while it was storing the stop): they are taken out of the
  // required predictions and returned, their frames allowed on the wire; every later one is
  // withdrawn. The caller judges the optional packets' completions.
  static function void keep_optional(ebt_scoreboard sb, int q, int n, int m,
                                     ref ebt_tx_expect opt[$]);
    ebt_tx_expect l[$];
    opt = {};
    keep_first(sb, q, n + m);
    if (m == 0) return;
    l = sb.txc_exp[q];
    for (int i = n; i < n + m && i < l.size(); i++) opt.push_back(l[i]);
    begin
      ebt_frame tl[$];
      if (sb.tolerated.exists(q)) tl = sb.tolerated[q];
      foreach (opt[i]) foreach (opt[i].frames[k]) tl.push_back(opt[i].frames[k]);
      sb.tolerated[q] = tl;
    end
    begin
      int nfr;
      nfr = 0;
      foreach (opt[i]) nfr += opt[i].frames.size();
      sb.withdraw_tx(q, nfr, opt.size());
    end
    if (!sb.tol_deadline.exists(q) || sb.tol_deadline[q] < longint'(g_cycle))
      sb.tol_deadline[q] = 64'h7FFF_FFFF_FFFF_FFFF;
  endfunction

  // Frames of prediction e still allowed and not seen on the wire (sb.tolerated, queue q).
  static function bit frames_pending(ebt_scoreboard sb, int q, ebt_tx_expect e);
    if (!sb.tolerated.exists(q)) return 0;
    foreach (e.frames[k])
    foreach (sb.tolerated[q][i])
    if (ebt_scoreboard::same(e.frames[k].data, sb.tolerated[q][i].data)) return 1;
    return 0;
  endfunction

  // The last prediction of queue q, a large send of ns segments, fails at segment k by a
  // payload read error: its segments from k on are never sent, it completes with status 1.
  static function void pay_error(ebt_scoreboard sb, ebt_tx_count cnt, int q, int k);
    ebt_tx_expect e;
    e = sb.last_tx(q);
    if (!e.tso || e.status != ebt_pkg::TXS_OK || k < 0 || k >= e.frames.size())
      $fatal(
        1,
        "tx_stop: queue %0d: segment %0d of a send of %0d segments (status %0d)",
        q,
        k,
        e.frames.size(),
        e.status
      );
    sb.withdraw_tx(q, e.frames.size() - k, 0);
    if (k == 0) e.frames.delete();
    else e.frames = e.frames[0:k-1];
    e.status = ebt_pkg::TXS_RD_ERR;
    cnt.to_error(q);
  endfunction

  // The completion write of the oldest prediction of queue q is answered with an error: the
  // packet was sent and counted, its completion never reaches host memory.
  static function ebt_tx_expect cmpl_lost(ebt_scoreboard sb, int q);
    ebt_tx_expect e;
    ebt_tx_expect l [$];
    l             = sb.txc_exp[q];
    e             = l.pop_front();
    sb.txc_exp[q] = l;
    sb.cnt.tx_done(e);
    return e;
  endfunction

  // Packets of queue q not yet completed whose descriptors all lie before ring index stop
  // (16-bit indices, compared as distances from the oldest packet's first descriptor).
  static function int packets_before(ebt_scoreboard sb, int q, int stop);
    int n;
    int base;
    if (!sb.txc_exp.exists(q) || sb.txc_exp[q].size() == 0) return 0;
    base = sb.txc_exp[q][0].desc_idx;
    n    = 0;
    foreach (sb.txc_exp[q][i]) begin
      ebt_tx_expect e;
      e = sb.txc_exp[q][i];
      if (((e.desc_idx - base) & 16'hFFFF) + e.desc_count > ((stop - base) & 16'hFFFF)) break;
      n++;
    end
    return n;
  endfunction

  // Q_STATUS of a stopped queue (enabled, drained and pending bits aside): error set, the
  // cause and index of the first error qm took.
  static function bit q_status_ok(bit [31:0] st, int cause, int idx);
    return st[2] && int'(st[15:12]) == cause && int'(st[31:16]) == (idx & 16'hFFFF);
  endfunction
endclass
