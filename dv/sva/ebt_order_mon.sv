// ebt_order_mon: ordering and tagging monitor on the AXI4 manager port, by address (the
// testbench knows every ring, buffer and vector address).
// Checks:  (1) no RX completion write (its AW valid) before the write responses of every
//              payload write to the buffers that completion names;
//          (2) no MSI write of a queue vector (its AW valid) before the write response of a
//              completion of a queue using that vector, and never more MSIs of a vector than
//              completion entries of its queues answered before them (every firing reports
//              at least one completion of its own: count, timer or re-arm with completions
//              waiting); never more MSIs of a queue vector than armings of its queues before
//              them (a firing disarms the queue; only an enable or a CQDB with the arm bit
//              arms it), for every vector that is not its function's event vector; firing
//              rule: never more MSIs of a queue vector than firings that the re-arm rule
//              allows its queues before them (ebt_irq_chain: one firing per arming, a CQDB
//              arming only a queue that has fired since its last arming, each firing
//              needing its count or timer from completions answered before the MSI), plus
//              the function events taken on that vector (event vectors are checked only
//              where the testbench top taps the events);
//          (3) AxUSER of every request equals the stream ID of the function whose memory it
//              addresses; (4) no request crosses a 4 KB boundary.
// Records the AW-valid cycle of every completion entry for latency measurements.
class ebt_order_mon extends ebt_axi_listener;
  ebt_mem mem;
  int unsigned beat_bytes;
  bit [15:0] stream_id[int];
  int msi_vec[bit [63:0]];  // MSI address -> {func, vector}
  bit queue_vec[int];  // {func, vector} used by a queue
  ebt_q_state cq_q[$];  // queues with their completion rings
  ebt_axi_txn line_owner[bit [57:0]];  // 64-byte line -> last payload write
  longint cq_aw[bit [63:0]];  // completion entry -> AW valid cycle
  longint cq_pay_wait[bit [63:0]];  // completion entry -> payload write-response wait
  longint cq_b[int][$];  // {func, vector} -> completion B cycles
  longint unsigned n_cq_checked = 0;
  longint unsigned n_msi_checked = 0;
  longint unsigned n_req = 0;
  int n_msi[int];  // {func, vector} -> MSIs seen
  bit trace = 0;  // +trace_msi: print armings, completion entries, responses and MSIs
  // Firing rule (host programming model, "Interrupts", re-arm rule): per queue and enable,
  // the armings, completions and write responses that bound its firings (ebt_irq_chain).
  // CQDB arrivals come from the testbench top's tap (ebt_tb_pkg::g_cqdb_tap) where it has
  // one, else from the register writes (no bound on their arrival).
  ebt_irq_chain chain_of[int];  // {func, rx, queue} -> the chain of its current enable
  ebt_irq_chain vec_chains[int][$];  // {func, vector} -> the chains of every enable on it
  ebt_irq_chain cq_chain[bit [63:0]];  // completion entry address -> chain of its last write
  int n_msi_fired[int];  // {func, vector} -> MSIs checked by the firing rule
  bit q_on[int];  // {func, rx, queue} -> enabled by a Q_CTRL write, not disabled since
  bit q_err[int];  // {func, rx, queue} -> its last Q_STATUS read showed the error state
  int cq_top[int];  // {func, rx, queue} -> index after the highest completion entry written
  int cq_idx[bit [63:0]];  // completion entry address -> index of its last write (0 at enable)
  int qirq_of[int];  // {function, rx, relative queue} -> its Q_IRQ word
  longint unsigned n_fire_checked = 0;
  // Arming rule, from the register writes as the AXI4-Lite driver has them accepted.
  int qsel_of[int];  // function -> {rx, relative queue} of its QSEL
  int qvec_of[int];  // {function, rx, relative queue} -> vector of its Q_IRQ
  int arms[int];  // {func, vector} -> queue enables and CQDBs with the arm bit so far
  int n_msi_armed[int];  // {func, vector} -> MSIs checked against arms
  bit ev_set[int];  // function -> FN_EVENT_VEC written nonzero since reset or its last FLR
  bit ev_vec[int];  // {func, vector} -> ever written as the function's event vector
  int fsel = -1;  // the PF's FSEL
  longint unsigned n_arm_checked = 0;

  function new(ebt_mem m, int unsigned bb);
    mem        = m;
    beat_bytes = bb;
    trace      = $test$plusargs("trace_msi");
  endfunction

  // Reset hook: rings, vectors, stream IDs and writes of before a reset are forgotten (the
  // host programs them again).
  function void reset();
    stream_id.delete();
    msi_vec.delete();
    queue_vec.delete();
    cq_q.delete();
    line_owner.delete();
    cq_aw.delete();
    cq_pay_wait.delete();
    cq_b.delete();
    n_msi.delete();
    chain_of.delete();
    vec_chains.delete();
    cq_chain.delete();
    n_msi_fired.delete();
    q_on.delete();
    cq_top.delete();
    cq_idx.delete();
    qirq_of.delete();
    ebt_tb_pkg::g_fn_ev.delete();
    ebt_tb_pkg::g_cqdb.delete();
    qsel_of.delete();
    qvec_of.delete();
    arms.delete();
    n_msi_armed.delete();
    ev_set.delete();
    ev_vec.delete();
  endfunction

  // Register write accepted on the AXI4-Lite port (AW and W in): page f, offset, data.
  // Tracks QSEL and Q_IRQ to know each queue's vector and moderation, counts the armings
  // (Q_CTRL enable, CQDB with the arm bit) per vector, and the vectors that function events
  // may use (FN_EVENT_VEC; vector 0 from reset and after a function-level reset). A
  // function-level reset request ends its queues' enables (the reset scrubs them).
  function void note_reg_wr(bit [31:0] addr, bit [31:0] d);
    int f;
    int off;
    int q;
    pull_cqdb_tap();
    f   = int'(addr >> 12);
    off = int'(addr[11:0]);
    q   = qsel_of.exists(f) ? qsel_of[f] : 0;
    case (off)
      R_QSEL:  qsel_of[f] = (int'(d[16]) << 10) | int'(d[9:0]);
      R_Q_IRQ: begin
        qvec_of[(f<<11)|q] = int'(d[3:0]);
        qirq_of[(f<<11)|q] = int'(d);
      end
      R_Q_CTRL: begin
        if (d[0] && qvec_of.exists((f << 11) | q)) begin
          count_arm(f, qvec_of[(f<<11)|q]);
          enable_arm((f << 11) | q);
        end
        if (!d[0]) begin
          q_on[(f<<11)|q]  = 0;
          q_err[(f<<11)|q] = 0;
        end
      end
      R_CQDB: begin
        q = (int'(d[30]) << 10) | int'(d[25:16]);
        if (d[31] && qvec_of.exists((f << 11) | q)) begin
          count_arm(f, qvec_of[(f<<11)|q]);
          if (!ebt_tb_pkg::g_cqdb_tap) cqdb_arm((f << 11) | q, int'(d[15:0]), longint'(g_cycle));
        end
      end
      R_FN_EVENT_VEC: begin
        ev_vec[(f<<4)|int'(d[3:0])] = 1;
        if (d[3:0] != 0) ev_set[f] = 1;
      end
      R_FN_CTRL:
      if (d[0]) begin
        ev_set[f] = 0;
        flr_off(f);
      end
      R_FN_FLR:
      if (d[0] && f == 0 && fsel >= 0) begin
        ev_set[fsel] = 0;
        flr_off(fsel);
      end
      R_FSEL:  if (f == 0) fsel = int'(d[5:0]);
      default: ;
    endcase
  endfunction

  local function void count_arm(int f, int v);
    arms[(f<<4)|v] = arms.exists((f << 4) | v) ? arms[(f<<4)|v] + 1 : 1;
  endfunction

  // A vector that function events may use: written to FN_EVENT_VEC, or vector 0 while
  // FN_EVENT_VEC holds its reset value.
  local function bit ev_possible(int k);
    return ev_vec.exists(k) || ((k & 15) == 0 && !(ev_set.exists(k >> 4) && ev_set[k>>4]));
  endfunction

  // Register read answered on the AXI4-Lite port: page f, offset, data. A Q_STATUS read
  // records whether the selected queue shows the error state, which only an enable, a
  // disable or a function-level reset ends.
  function void note_reg_rd(bit [31:0] addr, bit [31:0] d);
    int f;
    int q;
    f = int'(addr >> 12);
    if (int'(addr[11:0]) != R_Q_STATUS) return;
    q                = qsel_of.exists(f) ? qsel_of[f] : 0;
    q_err[(f<<11)|q] = d[2];
  endfunction

  // An enable of queue qk (Q_CTRL written 1): a new chain when the queue was off or was read
  // in the error state (its ring restarts at index 0; the old chain keeps bounding the
  // vector's firings), else an arming whatever the queue's state (the queue may be in the
  // error state unread; an enable of an enabled queue does nothing).
  local function void enable_arm(int qk);
    int vk;
    vk = ((qk >> 11) << 4) | qvec_of[qk];
    if (!(q_on.exists(qk) && q_on[qk]) || (q_err.exists(qk) && q_err[qk])) begin
      ebt_irq_chain ch;
      q_err[qk]    = 0;
      q_on[qk]     = 1;
      cq_top[qk]   = 0;
      ch           = new(vk, qirq_of[qk], longint'(g_cycle), ebt_tb_pkg::g_cqdb_tap);
      chain_of[qk] = ch;
      vec_chains[vk].push_back(ch);
    end else if (chain_of.exists(qk)) begin
      chain_of[qk].add_arming(longint'(g_cycle), cq_top[qk], 1);
    end
    if (trace)
      $display(
        "[%0d] order_mon: enable of queue %0d/%0d of function %0d, vector %0d",
        g_cycle,
        (qk >> 10) & 1,
        qk & 1023,
        qk >> 11,
        vk & 15
      );
  endfunction

  // A CQDB with the arm bit for queue qk and consumer index cons (mod 2^16) reaching the
  // completion engine at cycle h (or accepted then, without the tap).
  local function void cqdb_arm(int qk, int cons, longint h);
    int top;
    int u;
    if (!chain_of.exists(qk)) return;
    top = cq_top.exists(qk) ? cq_top[qk] : 0;
    u   = top - ((top - cons) & 'hFFFF);
    chain_of[qk].add_arming(h, u, 0);
    if (trace)
      $display(
        "[%0d] order_mon: CQDB arm of queue %0d/%0d of function %0d, vector %0d, cons %0d",
        h,
        (qk >> 10) & 1,
        qk & 1023,
        qk >> 11,
        chain_of[qk].vk & 15,
        u
      );
  endfunction

  // CQDBs that cmpl took since the last call (testbench top's tap), to their queues.
  local function void pull_cqdb_tap();
    while (ebt_tb_pkg::g_cqdb.size() > 0) begin
      ebt_tb_pkg::cqdb_tap_t e;
      e = ebt_tb_pkg::g_cqdb.pop_front();
      for (int i = cq_q.size() - 1; i >= 0; i--)
      if (cq_q[i].rx == e.rx && cq_q[i].abs_q == e.qid) begin
        cqdb_arm(qkey(cq_q[i]), e.cons, longint'(e.cyc) + 1);
        break;
      end
    end
  endfunction

  // A function-level reset request of f: its queues' enables end (the reset scrubs the
  // queues; the next enable starts a new ring).
  local function void flr_off(int f);
    foreach (q_on[qk]) if ((qk >> 11) == f) q_on[qk] = 0;
  endfunction

  // Write response of the completion entry at a, of queue qk, with index idx, at cycle c.
  local function void cq_answered(bit [63:0] a, int qk, int idx, longint c);
    if (cq_chain.exists(a)) cq_chain[a].add_answer(idx);
    if (trace)
      $display(
        "[%0d] order_mon: B of completion %0d of queue %0d/%0d of function %0d",
        c,
        idx,
        (qk >> 10) & 1,
        qk & 1023,
        qk >> 11
      );
  endfunction

  // Firing rule for an MSI of {func, vector} k seen at AW valid cycle c.
  local function void check_fired(int k, longint c);
    int b;
    int e;
    if (ev_possible(k) && !ebt_tb_pkg::g_fn_ev_tap) return;
    n_fire_checked++;
    n_msi_fired[k] = n_msi_fired.exists(k) ? n_msi_fired[k] + 1 : 1;
    b              = 0;
    if (vec_chains.exists(k)) foreach (vec_chains[k][i]) b += vec_chains[k][i].fires(c);
    e = ebt_tb_pkg::g_fn_ev.exists(k) ? ebt_tb_pkg::g_fn_ev[k] : 0;
    if (trace)
      $display(
        "[%0d] order_mon: MSI %0d of function %0d vector %0d: %0d firings allowed, %0d %s",
        c,
        n_msi_fired[k],
        k >> 4,
        k & 15,
        b,
        e,
        "function events"
      );
    if (n_msi_fired[k] > b + e)
      $fatal(
        1,
        "order_mon: MSI %0d of function %0d vector %0d (AW valid at %0d) but only %0d %s %0d %s",
        n_msi_fired[k],
        k >> 4,
        k & 15,
        c,
        b,
        "firings of its queues that their armings and answered completions allow, and",
        e,
        "function events on the vector, before it (host programming model, re-arm rule)"
      );
  endfunction

  // Arming rule for an MSI of {func, vector} k seen at AW valid cycle c.
  local function void check_armed(int k, longint c);
    int a;
    if (ev_possible(k)) return;
    n_arm_checked++;
    n_msi_armed[k] = n_msi_armed.exists(k) ? n_msi_armed[k] + 1 : 1;
    a              = arms.exists(k) ? arms[k] : 0;
    if (n_msi_armed[k] > a)
      $fatal(
        1,
        "order_mon: MSI %0d of function %0d vector %0d (AW valid at %0d) but only %0d %s",
        n_msi_armed[k],
        k >> 4,
        k & 15,
        c,
        a,
        "armings (queue enables, CQDBs with the arm bit) of its queues before it"
      );
  endfunction

  function void add_queue(ebt_q_state qs);
    int k;
    cq_q.push_back(qs);
    k            = (qs.func << 4) | qs.vector;
    queue_vec[k] = 1;
  endfunction

  function longint pay_wait(bit [63:0] a);
    if (cq_pay_wait.exists(a)) return cq_pay_wait[a];
    return 0;
  endfunction

  function longint cq_aw_cycle(bit [63:0] a);
    if (cq_aw.exists(a)) return cq_aw[a];
    return 0;
  endfunction

  local function ebt_q_state cq_of(bit [63:0] a);
    foreach (cq_q[i])
    if (a >= cq_q[i].cq_base && a < cq_q[i].cq_base + 64'(16 << cq_q[i].cq_log2)) return cq_q[i];
    return null;
  endfunction

  local function void check_req(ebt_axi_txn t, string kind);
    int f;
    bit [63:0] first;
    bit [63:0] last;
    n_req++;
    f = ebt_host_drv::fn_of_addr(t.addr);
    if (f >= 0 && stream_id.exists(f) && t.user != stream_id[f])
      $fatal(
        1,
        "order_mon: %s to %h (function %0d) has AxUSER %h, expected %h",
        kind,
        t.addr,
        f,
        t.user,
        stream_id[f]
      );
    first = t.addr;
    last  = t.beat_addr(int'(t.len), beat_bytes) + 64'(beat_bytes) - 1;
    if (first[63:12] != last[63:12])
      $fatal(1, "order_mon: %s at %h, %0d beats, crosses a 4 KB boundary", kind, t.addr, t.len + 1);
  endfunction

  virtual function void on_ar(ebt_axi_txn t);
    check_req(t, "read");
  endfunction

  virtual function void on_aw(ebt_axi_txn t);
    pull_cqdb_tap();
    check_req(t, "write");
    if (msi_vec.exists(t.addr)) begin
      int k;
      k = msi_vec[t.addr];
      n_msi_checked++;
      if (queue_vec.exists(k)) begin
        bit any;
        any = 0;
        check_armed(k, t.valid_cycle);
        if (cq_b.exists(k)) foreach (cq_b[k][i]) if (cq_b[k][i] <= t.valid_cycle) any = 1;
        // Count rule: the n-th MSI of a vector needs n answered completion entries.
        begin
          int answered;
          answered = 0;
          if (cq_b.exists(k)) foreach (cq_b[k][i]) if (cq_b[k][i] <= t.valid_cycle) answered++;
          n_msi[k] = n_msi.exists(k) ? n_msi[k] + 1 : 1;
          if (n_msi[k] > answered)
            $fatal(
              1,
              "order_mon: MSI %0d of function %0d vector %0d (AW valid at %0d) but only %0d %s",
              n_msi[k],
              k >> 4,
              k & 15,
              t.valid_cycle,
              answered,
              "completion entries of its queues answered before it"
            );
        end
        if (!any)
          $fatal(
            1,
            "order_mon: MSI of function %0d vector %0d (AW valid at %0d) before %s",
            k >> 4,
            k & 15,
            t.valid_cycle,
            "the write response of any completion it could report"
          );
        check_fired(k, t.valid_cycle);
      end
    end
  endfunction

  virtual function void on_w_done(ebt_axi_txn t);
    ebt_q_state qs;
    pull_cqdb_tap();
    qs = cq_of(t.addr);
    if (qs != null) begin
      cq_write(t, qs);
      return;
    end
    if (msi_vec.exists(t.addr)) return;
    // Payload write: it owns every 64-byte line it strobes.
    for (int b = 0; b < t.wdata.size(); b++) begin
      bit [63:0] a;
      a = t.beat_addr(b, beat_bytes);
      for (int l = 0; l < int'(beat_bytes); l += 64)
      if (t.wstrb[b][l+:64] != 0 || (beat_bytes < 64 && t.wstrb[b] != 0))
        line_owner[(a+64'(l))>>6] = t;
    end
  endfunction

  local function void cq_write(ebt_axi_txn t, ebt_q_state qs);
    for (int b = 0; b < t.wdata.size(); b++) begin
      bit [63:0] a;
      a = t.beat_addr(b, beat_bytes);
      for (int e = 0; e < int'(beat_bytes) / 16; e++) begin
        bit [127:0] ent;
        int idx;
        longint lb;
        if (t.wstrb[b][16*e+:16] != 16'hFFFF) continue;
        ent                = t.wdata[b][128*e+:128];
        cq_aw[a+64'(16*e)] = t.valid_cycle;
        idx                = cq_index(qs, a + 64'(16 * e), t.valid_cycle);
        lb                 = qs.rx ? check_rx_cmpl(t, qs, ent, a + 64'(16 * e)) : 0;
        // The firing rule's bound: placed after its payload's write responses (RX).
        if (chain_of.exists(qkey(qs))) begin
          cq_chain[a+64'(16*e)] = chain_of[qkey(qs)];
          chain_of[qkey(qs)].add_cmpl(idx, lb);
        end
      end
    end
  endfunction

  local function int qkey(ebt_q_state qs);
    return (qs.func << 11) | (int'(qs.rx) << 10) | qs.rel;
  endfunction

  // Index of a completion entry written at address a: of the indices that fall on its slot,
  // the one nearest to the queue's highest so far (entries are written in ring order, at
  // most one ring ahead of the consumer), counted from 0 at the queue's enable.
  local function int cq_index(ebt_q_state qs, bit [63:0] a, longint c);
    int qk;
    int ring;
    int slot;
    int top;
    int d;
    int idx;
    qk   = qkey(qs);
    ring = 1 << qs.cq_log2;
    slot = int'((a - qs.cq_base) >> 4);
    top  = cq_top.exists(qk) ? cq_top[qk] : 0;
    d    = (slot - top) & (ring - 1);
    idx  = (d < (ring + 1) / 2) ? top + d : top + d - ring;
    if (idx + 1 > top) cq_top[qk] = idx + 1;
    cq_idx[a] = idx;
    if (trace)
      $display(
        "[%0d] order_mon: AW of completion %0d of queue %0d/%0d of function %0d",
        c,
        idx,
        qs.rx,
        qs.rel,
        qs.func
      );
    return idx;
  endfunction

  // Checks (1) for the RX completion ent at ea; returns the last write response of the
  // payload writes it names (0: none found).
  local function longint check_rx_cmpl(ebt_axi_txn t, ebt_q_state qs, bit [127:0] ent,
                                       bit [63:0] ea);
    ebt_pkg::ebt_rx_cmpl_t c;
    int left;
    int bsz;
    longint wait_max;
    longint b_last;
    c        = ent;
    wait_max = 0;
    b_last   = 0;
    bsz      = 1 << qs.buf_log2;
    left     = int'(c.length);
    n_cq_checked++;
    for (int i = 0; i < int'(c.buf_count) && left > 0; i++) begin
      bit [63:0] b;
      int n;
      b =
        mem.rd_le(qs.ring_base + 64'(8 * ((int'(c.desc_idx) + i) & ((1 << qs.ring_log2) - 1))), 8);
      b[5:0] = 0;
      n = (left > bsz) ? bsz : left;
      for (bit [63:0] l = b >> 6; l <= (b + 64'(n) - 1) >> 6; l++) begin
        ebt_axi_txn w;
        if (!line_owner.exists(l[57:0])) begin
          if (c.flags[9]) continue;  // DMA error: the payload may be incomplete
          $fatal(
            1,
            "order_mon: RX completion of queue %0d names line %h with no payload write before it",
            qs.abs_q, l << 6);
        end
        w = line_owner[l[57:0]];
        if (w.valid_cycle > t.valid_cycle) continue;  // a newer write, not this frame's
        if (w.resp_cycle == 0 || w.resp_cycle > t.valid_cycle)
          $fatal(
            1,
            "%s queue %0d (AW valid at %0d) before the write response of %h (B at %0d)",
            "order_mon: RX completion of",
            qs.abs_q,
            t.valid_cycle,
            w.addr,
            w.resp_cycle
          );
        if (w.resp_cycle - w.wlast_cycle > wait_max) wait_max = w.resp_cycle - w.wlast_cycle;
        if (w.resp_cycle > b_last) b_last = w.resp_cycle;
      end
      left -= n;
    end
    cq_pay_wait[ea] = wait_max;
    return b_last;
  endfunction

  virtual function void on_b(ebt_axi_txn t);
    ebt_q_state qs;
    pull_cqdb_tap();
    qs = cq_of(t.addr);
    // One answered entry per completion written in full by the burst.
    if (qs != null)
      for (int b = 0; b < t.wstrb.size(); b++)
      for (int e = 0; e < int'(beat_bytes) / 16; e++) begin
        bit [63:0] a;
        if (t.wstrb[b][16*e+:16] != 16'hFFFF) continue;
        a = t.beat_addr(b, beat_bytes) + 64'(16 * e);
        cq_b[(qs.func<<4)|qs.vector].push_back(t.resp_cycle);
        if (cq_idx.exists(a)) cq_answered(a, qkey(qs), cq_idx[a], t.resp_cycle);
      end
  endfunction
endclass
