// ebt_flr_late_watch: AXI listener of one function's old incarnations across its resets
// (requirements: late data must never reach a reused queue; architecture, "Isolation"). The
// test gives it, before each reset, the function's completion rings and MSI addresses of the
// incarnation being reset, then the cycle at which it saw the reset done; those ranges apply
// from that done on (requests started after it but before it is given are checked then).
// From a done on:
//   - no write may start (AW valid) into an old completion ring or to an old MSI address;
//   - while the function has no queue set up again (from done until quiet_off), no request
//     of its stream ID may start at all;
//   - no write of its stream ID may address memory outside the function's window (an MSI
//     of the old incarnation through a cleared vector would).
// It also tells when every buffer of a frame the test follows (the frame's own posted RX
// buffers, by address) has had a write of the function's stream answered, for timing the
// reset, and counts the writes started into a probe range (a ring the test follows).
class ebt_flr_late_watch extends ebt_axi_listener;
  int f;
  bit [15:0] sid;
  bit [63:0] old_lo[$];  // old completion rings [lo, hi), and old MSI addresses [lo, lo + 4)
  bit [63:0] old_hi[$];
  string old_what[$];
  bit [63:0] new_lo[$];  // ranges of the incarnation being reset, old from its done on
  bit [63:0] new_hi[$];
  string new_what[$];
  ebt_axi_txn seen[$];  // requests started while ranges wait for their done
  longint done_at = -1;  // the reset's done seen at this cycle (-1: none yet)
  bit quiet = 0;  // between done and the function's new setup
  bit [63:0] buf_lo[$];  // the followed frame's buffers [lo, hi), and whether a write of the
  bit [63:0] buf_hi[$];  // function's stream into each has been answered since follow()
  bit buf_done[$];
  int n_bad = 0;
  int n_seen = 0;  // requests of the function checked after a done
  bit [63:0] probe_lo = 0;  // writes started into [probe_lo, probe_hi) are counted
  bit [63:0] probe_hi = 0;
  int probe_n = 0;
  string first_bad = "";

  function new(int func, bit [15:0] stream_id);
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

  function void add_old(bit [63:0] lo, bit [63:0] hi, string what);
    new_lo.push_back(lo);
    new_hi.push_back(hi);
    new_what.push_back(what);
  endfunction

  // The reset was done at cycle c: its ranges become old, and the requests started after c
  // and already seen are checked.
  function void done(longint c);
    int first;
    done_at = c;
    quiet   = 1;
    first   = old_lo.size();
    foreach (new_lo[i]) begin
      old_lo.push_back(new_lo[i]);
      old_hi.push_back(new_hi[i]);
      old_what.push_back(new_what[i]);
    end
    new_lo.delete();
    new_hi.delete();
    new_what.delete();
    foreach (seen[i]) check(seen[i], seen[i].is_write ? "write" : "read", first, 0);
    seen.delete();
  endfunction

  local function void bad(string s);
    n_bad++;
    if (first_bad == "") first_bad = s;
    if (n_bad <= 8) $display("flr_late_watch: FAIL: %s", s);
  endfunction

  // A request against the rules of the last done, from old range `first` on. Live: as it
  // starts; otherwise seen before its done was given (the other rules were applied live).
  local function void check(ebt_axi_txn t, string kind, int first, bit live);
    longint c;
    c = (t.valid_cycle >= 0) ? t.valid_cycle : t.hs_cycle;
    if (done_at < 0 || c <= done_at) return;
    if (live && t.user == sid) n_seen++;
    if (quiet && t.user == sid)
      bad($sformatf(
          "%s of function %0d (stream %04h) to %h at cycle %0d, %0d cycles after %s",
          kind,
          f,
          sid,
          t.addr,
          c,
          c - done_at,
          "its reset was done, before its setup"
          ));
    if (!t.is_write) return;
    for (int i = first; i < old_lo.size(); i++)
    if (t.addr >= old_lo[i] && t.addr < old_hi[i])
      bad($sformatf(
          "write to function %0d's %s (%h) at cycle %0d, %0d cycles after %s",
          f,
          old_what[i],
          t.addr,
          c,
          c - done_at,
          "the reset was done"
          ));
    if (live && t.user == sid && ebt_host_drv::fn_of_addr(t.addr) != f)
      bad(
        $sformatf(
        "write of stream %04h to %h, outside function %0d's memory, at cycle %0d", sid, t.addr, f, c
        ));
  endfunction

  virtual function void on_aw(ebt_axi_txn t);
    if (t.addr >= probe_lo && t.addr < probe_hi) probe_n++;
    if (new_lo.size() != 0) seen.push_back(t);
    check(t, "write", 0, 1);
  endfunction

  virtual function void on_ar(ebt_axi_txn t);
    if (new_lo.size() != 0) seen.push_back(t);
    check(t, "read", 0, 1);
  endfunction

  virtual function void on_b(ebt_axi_txn t);
    if (t.user != sid) return;
    foreach (buf_lo[i]) if (t.addr >= buf_lo[i] && t.addr < buf_hi[i]) buf_done[i] = 1;
  endfunction
endclass
