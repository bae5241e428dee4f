// ebt_drain_wr_log: AXI listener that logs the write bursts into the address windows a test
// names (one queue's old round: its posted RX buffers and its completion ring), each with
// the cycle its address was accepted and the cycle its response was sent. With the memory
// agent's commit_at_b a write's data reaches the memory at its response, so a response
// logged after the cycle at which the host read Q_STATUS.drained is a write of the old
// round that reached memory after drained. The test clears the log between rounds.
class ebt_drain_wr_log extends ebt_axi_listener;
  bit [63:0] win_lo[$];
  bit [63:0] win_hi[$];
  string win_what[$];
  ebt_axi_txn wr[$];  // bursts into a window, in AW order
  string wr_what[$];
  longint wr_b[$];  // cycle of each burst's response (-1: not yet)

  function void add_window(bit [63:0] lo, bit [63:0] hi, string what);
    win_lo.push_back(lo);
    win_hi.push_back(hi);
    win_what.push_back(what);
  endfunction

  function void clear();
    win_lo.delete();
    win_hi.delete();
    win_what.delete();
    wr.delete();
    wr_what.delete();
    wr_b.delete();
  endfunction

  // The window a burst starting at a falls in ("" for none).
  function string window_of(bit [63:0] a);
    foreach (win_lo[i]) if (a >= win_lo[i] && a < win_hi[i]) return win_what[i];
    return "";
  endfunction

  virtual function void on_aw(ebt_axi_txn t);
    string w;
    w = window_of(t.addr);
    if (w == "") return;
    wr.push_back(t);
    wr_what.push_back(w);
    wr_b.push_back(-1);
  endfunction

  virtual function void on_b(ebt_axi_txn t);
    foreach (wr[i]) if (wr[i] == t) wr_b[i] = t.resp_cycle;
  endfunction

  // Bursts logged into window what ("" for every window), and how many of them have their
  // response.
  function int n_aw(string what = "");
    int n = 0;
    foreach (wr[i]) if (what == "" || wr_what[i] == what) n++;
    return n;
  endfunction

  function int n_b(string what = "");
    int n = 0;
    foreach (wr[i]) if ((what == "" || wr_what[i] == what) && wr_b[i] >= 0) n++;
    return n;
  endfunction

  // The latest address acceptance and response among the bursts into window what (-1: none).
  function longint last_aw(string what);
    longint c = -1;
    foreach (wr[i]) if (wr_what[i] == what && wr[i].hs_cycle > c) c = wr[i].hs_cycle;
    return c;
  endfunction

  function longint last_b(string what);
    longint c = -1;
    foreach (wr_b[i]) if (wr_what[i] == what && wr_b[i] > c) c = wr_b[i];
    return c;
  endfunction

  // Bursts into window what whose address was accepted, or whose response was sent, after
  // cycle t (a burst still unanswered counts as answered after t).
  function int aw_after(string what, longint t);
    int n = 0;
    foreach (wr[i]) if (wr_what[i] == what && wr[i].hs_cycle > t) n++;
    return n;
  endfunction

  function int b_after(string what, longint t);
    int n = 0;
    foreach (wr_b[i]) if (wr_what[i] == what && (wr_b[i] < 0 || wr_b[i] > t)) n++;
    return n;
  endfunction
endclass
