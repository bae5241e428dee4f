// ebt_flr_late_watch: AXI listener of one function's old incarnations across its resets
// (requirements: late data must never reach a reused queue; architecture, "Isolation"). The
// test gives it, before each reset, the function's completion rings and MSI addresses of the
// incarnation being reset (add_old), then the cycle at which it saw the reset done (done);
// those ranges are old from that done on (ebt_old_range_watch: no write may start into them).
// From a done on, besides:
//   - while the function has no queue set up again (from done until quiet_off), no request
//     of its stream ID may start at all;
//   - no write of its stream ID may address memory outside the function's window (an MSI
//     of the old incarnation through a cleared vector would).
// It also tells when every buffer of a frame the test follows (the frame's own posted RX
// buffers, by address) has had a write of the function's stream answered, for timing the
// reset, and counts the writes started into a probe range (a ring the test follows).
class ebt_flr_late_watch extends ebt_old_range_watch;
  int f;
  bit [15:0] sid;
  longint done_at = -1;  // the reset's done seen at this cycle (-1: none yet)
  bit quiet = 0;  // between done and the function's new setup
  bit [63:0] buf_lo[$];  // the followed frame's buffers [lo, hi), and whether a write of the
  bit [63:0] buf_hi[$];  // function's stream into each has been answered since follow()
  bit buf_done[$];
  int n_seen = 0;  // requests of the function checked after a done
  bit [63:0] probe_lo = 0;  // writes started into [probe_lo, probe_hi) are counted
  bit [63:0] probe_hi = 0;
  int probe_n = 0;

  function new(int func, bit [15:0] stream_id, int unsigned bb);
    super.new("flr_late_watch", bb);
    f   = func;
    sid = stream_id;
  endfunction

  // Follow a frame whose buffers are [lo[i], hi[i]): writes answered from now on count.
  function void follow(bit [63:0] lo[$], bit [63:0] hi[$]);
    buf_lo = lo;
    buf_hi = hi;
    buf_done.delete();
    foreach (lo[i]) buf_done.push_back(0);
  endfunction

  // Every buffer of the followed frame has had a write answered.
  function bit followed_written();
    if (buf_lo.size() == 0) return 0;
    foreach (buf_done[i]) if (!buf_done[i]) return 0;
    return 1;
  endfunction

  // The reset was done at cycle c: its ranges become old, and the requests started after c
  // and already seen are checked.
  function void done(longint c);
    done_at = c;
    quiet   = 1;
    close(c);
  endfunction

  // The rules of the last done for request t: live as it starts, or seen before its done
  // was given (the other rules were applied live).
  protected virtual function void more(ebt_axi_txn t, bit live);
    longint c;
    c = start_of(t);
    if (done_at < 0 || c <= done_at) return;
    if (live && t.user == sid) n_seen++;
    if (quiet && t.user == sid)
      bad($sformatf(
          "%s of function %0d (stream %04h) to %h at cycle %0d, %0d cycles after %s",
          t.is_write ? "write" : "read",
          f,
          sid,
          t.addr,
          c,
          c - done_at,
          "its reset was done, before its setup"
          ));
    if (live && t.is_write && t.user == sid && ebt_host_drv::fn_of_addr(t.addr) != f)
      bad(
        $sformatf(
        "write of stream %04h to %h, outside function %0d's memory, at cycle %0d", sid, t.addr, f, c
        ));
  endfunction

  virtual function void on_aw(ebt_axi_txn t);
    if (t.addr >= probe_lo && t.addr < probe_hi) probe_n++;
    super.on_aw(t);
  endfunction

  virtual function void on_b(ebt_axi_txn t);
    if (t.user != sid) return;
    foreach (buf_lo[i]) if (t.addr >= buf_lo[i] && t.addr < buf_hi[i]) buf_done[i] = 1;
  endfunction
endclass
