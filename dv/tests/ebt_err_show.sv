// ebt_err_show: what a queue's descriptor read error must leave when it shows, for a test
// whose driver enables the queue again the moment Q_STATUS shows the error (host interface
// page, "Descriptor errors"; inter-unit interfaces page, "Error reports": when the error
// shows, every packet and frame the queue took before the stop has been sent or written, its
// completion written and answered and its interrupt fired; then the function is notified).
// An AXI listener: until the enable it logs, per slot of the queue's completion ring, the
// response cycle of the first write that covers the slot, the address-valid cycles of the
// writes to the queue's vector, and which of the buffers named old were read or written; all
// along, the address-valid cycles of the writes to the function's event vector. old
// (ebt_old_range_watch) fails every request into those buffers that starts after the enable
// (TX: reads, RX: writes). With the memory agent's commit_at_b a completion is in host memory
// only once answered. Failed checks are printed and counted in n_bad, never fatal here.
class ebt_err_show extends ebt_axi_listener;
  ebt_env env;
  string who;
  ebt_q_state q;  // the queue under test, as first enabled
  bit [63:0] ev_addr;  // the function's event vector
  bit [63:0] qv_addr;  // the queue's vector
  longint cq_b[int];  // completion ring slot -> response cycle of the first write covering it
  longint qv_aw[$];  // address-valid cycles of the writes to the queue's vector
  longint ev_aw[$];  // address-valid cycles of the writes to the event vector
  bit [63:0] buf_lo[$];  // the buffers named old, [lo, hi)
  bit [63:0] buf_hi[$];
  bit buf_used[int];  // old buffer -> read (TX) or written (RX) before the enable
  bit logging = 1;
  ebt_old_range_watch old;
  int n_bad = 0;

  function new(ebt_env e, string name, ebt_q_state qs, int ev_vec);
    env     = e;
    who     = name;
    q       = qs;
    ev_addr = ebt_host_drv::msi_addr(qs.func, ev_vec);
    qv_addr = ebt_host_drv::msi_addr(qs.func, qs.vector);
    old     = new(name, e.cfg.beat_bytes);
    e.axi.add_listener(this);
    e.axi.add_listener(old);
  endfunction

  function void bad(string s);
    n_bad++;
    $display("%s: ERROR: %s", who, s);
  endfunction

  // Old buffers that bytes [a, e) overlap are marked used.
  local function void mark(bit [63:0] a, bit [63:0] e);
    foreach (buf_lo[i]) if (a < buf_hi[i] && e > buf_lo[i]) buf_used[i] = 1;
  endfunction

  virtual function void on_ar(ebt_axi_txn t);
    int bb;
    bb = int'(env.cfg.beat_bytes);
    if (logging && !q.rx) mark(t.addr, t.beat_addr(int'(t.len), bb) + 64'(bb));
  endfunction

  virtual function void on_aw(ebt_axi_txn t);
    if (t.addr >= ev_addr && t.addr < ev_addr + 64'd4)
      ev_aw.push_back(ebt_old_range_watch::start_of(t));
    if (logging && t.addr >= qv_addr && t.addr < qv_addr + 64'd4)
      qv_aw.push_back(ebt_old_range_watch::start_of(t));
    if (logging && q.rx) mark(t.addr, t.addr + 64'd1);
  endfunction

  virtual function void on_b(ebt_axi_txn t);
    bit [63:0] lim;
    int bb;
    if (!logging || t.resp != 2'b00) return;
    lim = q.cq_base + 64'(16 << q.cq_log2);
    if (t.addr < q.cq_base || t.addr >= lim) return;
    bb = int'(env.cfg.beat_bytes);
    foreach (t.wstrb[b])
    for (int e = 0; e < bb / 16; e++) begin
      bit [63:0] a;
      int slot;
      a = t.beat_addr(b, bb) + 64'(16 * e);
      if (t.wstrb[b][16*e+:16] != 16'hFFFF || a < q.cq_base || a >= lim) continue;
      slot = int'((a - q.cq_base) >> 4);
      if (!cq_b.exists(slot)) cq_b[slot] = t.resp_cycle;
    end
  endfunction

  // The buffers of ring slots 0 to n - 1 of q are old from the enable on: TX, the bytes each
  // descriptor names (reads); RX, the buffer each descriptor names (writes).
  function void old_buffers(int n);
    for (int i = 0; i < n; i++) begin
      bit [63:0] a;
      int len;
      if (q.rx) begin
        a      = env.mem.rd_le(q.ring_base + 64'(8 * i), 8);
        a[5:0] = 0;
        len    = 1 << q.buf_log2;
      end else begin
        ebt_pkg::ebt_tx_desc_t d;
        d   = env.mem.rd128(q.ring_base + 64'(16 * i));
        a   = d.addr;
        len = int'(d.len);
      end
      buf_lo.push_back(a);
      buf_hi.push_back(a + 64'(len));
      old.add_old(a, a + 64'(len), $sformatf("buffer of old descriptor %0d", i), !q.rx);
    end
  endfunction

  // Old buffers read (TX) or written (RX) so far.
  function int n_used();
    return buf_used.num();
  endfunction

  // The enable's Q_CTRL write at cycle t: the logs stop, the old buffers are old from t on.
  function void enabled(longint t);
    logging = 0;
    old.close(t);
  endfunction

  // Poll Q_STATUS of q back to back (QSEL written first) until it shows the error, for at
  // most `bound` cycles; every read before it must show the queue enabled with error, cause
  // and index zero (register map, Q_STATUS). st is the value read last and t the cycle at
  // which the read that showed the error returned (-1: none).
  task wait_error(longint unsigned bound, output bit [31:0] st, output longint t);
    longint unsigned t0;
    int n_off;
    t0    = g_cycle;
    t     = -1;
    n_off = 0;
    env.host.reg_wr(q.func, R_QSEL, (32'(q.rx) << 16) | 32'(q.rel));
    forever begin
      env.host.reg_rd(q.func, R_Q_STATUS, st);
      if (st[2]) begin
        t = longint'(g_cycle);
        break;
      end
      if (!st[0] || st[31:12] != 0) n_off++;
      if (g_cycle - t0 > bound) break;
    end
    if (n_off > 0)
      bad($sformatf(
          "%0d Q_STATUS reads before the error not enabled with cause and index zero", n_off));
    if (t < 0) bad($sformatf("Q_STATUS %08h: no error within %0d cycles", st, bound));
  endtask

  // Q_STATUS st shows the error with cause and index.
  function void check_status(bit [31:0] st, int cause, int idx);
    if (!ebt_tx_stop::q_status_ok(st, cause, idx))
      bad($sformatf("Q_STATUS %08h, expected error, cause %0d, index %0d", st, cause, idx));
  endfunction

  // The queue's vector when the error's read returned (cycle t): n writes to it issued.
  function void check_irq(int n, longint t);
    int k;
    k = 0;
    foreach (qv_aw[i]) if (qv_aw[i] <= t) k++;
    if (k != n)
      bad($sformatf(
          "%0d MSI(s) of the queue's vector %0d issued when the error showed, %s %0d",
          k,
          q.vector,
          "expected",
          n
          ));
  endfunction

  // The function event: n_ev writes to the event vector, the first one's address valid only
  // after the write responses of completion slots 0 to n_cmpl - 1.
  function void check_event(int n_ev, int n_cmpl);
    int n_late;
    int n_none;
    int first;
    if (ev_aw.size() != n_ev)
      bad($sformatf("%0d function-event MSI(s), the model has %0d", ev_aw.size(), n_ev));
    if (ev_aw.size() == 0) return;
    n_late = 0;
    n_none = 0;
    first  = -1;
    for (int i = 0; i < n_cmpl; i++) begin
      if (!cq_b.exists(i)) n_none++;
      else if (cq_b[i] >= ev_aw[0]) n_late++;
      else continue;
      if (first < 0) first = i;
    end
    if (n_late + n_none > 0)
      bad($sformatf(
          "function-event MSI (address valid at cycle %0d) before %0d of %0d completions %s %0d",
          ev_aw[0],
          n_late + n_none,
          n_cmpl,
          "were answered (before the enable), the first at slot",
          first
          ));
  endfunction

  // FN_STATUS.error, FN_ERR_CAUSE and FN_ERR_COUNT of q's function as the model has them;
  // FN_ERR_CAUSE is read until it agrees, for at most `bound` cycles (the function is
  // notified once the queue shows the error).
  task check_fn_err(longint unsigned bound);
    ebt_fn_state m;
    bit [31:0] st;
    bit [31:0] cause;
    bit [31:0] cnt;
    longint unsigned t0;
    m  = env.model.fn[q.func];
    t0 = g_cycle;
    do begin
      env.host.reg_rd(q.func, int'(ebt_regmap_pkg::REG_FN_ERR_CAUSE), cause);
    end while (cause[15:0] != m.err_cause && g_cycle - t0 < bound);
    env.host.reg_rd(q.func, R_FN_STATUS, st);
    env.host.reg_rd(q.func, int'(ebt_regmap_pkg::REG_FN_ERR_COUNT), cnt);
    if (st[2] != m.err || cause[15:0] != m.err_cause || int'(cnt) != m.err_count)
      bad($sformatf(
          "FN_STATUS.error %0d, FN_ERR_CAUSE %04h, FN_ERR_COUNT %0d; the model has %0d %04h %0d",
          st[2],
          cause[15:0],
          cnt,
          m.err,
          m.err_cause,
          m.err_count
          ));
  endtask

  // The old-range watch: every request into an old buffer started before the enable.
  function void check_old();
    if (old.n_bad > 0)
      bad(
        $sformatf(
        "%0d request(s) into old buffers after the enable, the first: %s", old.n_bad, old.first_bad
        ));
  endfunction
endclass
