// ebt_old_range_watch: AXI listener that fails every request into host memory that has
// become old: a completion ring or an MSI address (writes), or payload buffers (reads), of a
// queue or function the test has ended. The test names the ranges while they are still in
// use (add_old), then gives the cycle from which they are old (close: the cycle after the
// register read that showed the queue drained or the reset done). A request counts from the
// first cycle its address was valid: one started after that cycle fails, also when it was
// seen before the test closed its ranges (such requests are kept and checked at the close).
// A write is in a range when its address is; a read when any byte from its address to the
// end of its last beat is. Subclasses add rules through more(), called for every request
// live and, at a close, for the requests kept.
class ebt_old_range_watch extends ebt_axi_listener;
  string who;  // prefix of the failure messages
  int unsigned beat_bytes;
  bit [63:0] old_lo[$];  // ranges [lo, hi) old from old_from, of reads or of writes
  bit [63:0] old_hi[$];
  bit old_rd[$];
  string old_what[$];
  longint old_from[$];
  bit [63:0] new_lo[$];  // ranges named, waiting for their close
  bit [63:0] new_hi[$];
  bit new_rd[$];
  string new_what[$];
  ebt_axi_txn seen[$];  // requests started while ranges wait for their close
  int n_bad = 0;
  string first_bad = "";
  longint unsigned n_watched = 0;  // requests checked against at least one old range

  function new(string name, int unsigned bb);
    who        = name;
    beat_bytes = bb;
  endfunction

  // Range [lo, hi) becomes old at the next close: its writes (reads = 0) or reads fail.
  function void add_old(bit [63:0] lo, bit [63:0] hi, string what, bit reads = 0);
    new_lo.push_back(lo);
    new_hi.push_back(hi);
    new_rd.push_back(reads);
    new_what.push_back(what);
  endfunction

  // The ranges named since the last close are old from cycle c on; the requests kept since
  // they were named are checked against them.
  function void close(longint c);
    int first;
    first = old_lo.size();
    foreach (new_lo[i]) begin
      old_lo.push_back(new_lo[i]);
      old_hi.push_back(new_hi[i]);
      old_rd.push_back(new_rd[i]);
      old_what.push_back(new_what[i]);
      old_from.push_back(c);
    end
    new_lo.delete();
    new_hi.delete();
    new_rd.delete();
    new_what.delete();
    foreach (seen[i]) begin
      in_old(seen[i], first);
      more(seen[i], 0);
    end
    seen.delete();
  endfunction

  protected function void bad(string s);
    n_bad++;
    if (first_bad == "") first_bad = s;
    if (n_bad <= 8) $display("%s: FAIL: %s", who, s);
  endfunction

  static function longint start_of(ebt_axi_txn t);
    return (t.valid_cycle >= 0) ? t.valid_cycle : t.hs_cycle;
  endfunction

  // Request t against the old ranges from index first on.
  local function void in_old(ebt_axi_txn t, int first);
    longint c;
    bit [63:0] end_a;
    bit any;
    c     = start_of(t);
    end_a = t.is_write ? t.addr + 1 : t.beat_addr(int'(t.len), int'(beat_bytes)) + 64'(beat_bytes);
    any   = 0;
    for (int i = first; i < old_lo.size(); i++) begin
      if (old_rd[i] == t.is_write || c <= old_from[i]) continue;
      any = 1;
      if (t.addr < old_hi[i] && end_a > old_lo[i])
        bad($sformatf(
            "%s of stream %04h to %h (%s) at cycle %0d, %0d cycles after it became old",
            t.is_write ? "write" : "read",
            t.user,
            t.addr,
            old_what[i],
            c,
            c - old_from[i]
            ));
    end
    if (any) n_watched++;
  endfunction

  // Further rules of a subclass, for request t seen live (live = 1) or kept until a close.
  protected virtual function void more(ebt_axi_txn t, bit live);
  endfunction

  virtual function void on_aw(ebt_axi_txn t);
    if (new_lo.size() != 0) seen.push_back(t);
    in_old(t, 0);
    more(t, 1);
  endfunction

  virtual function void on_ar(ebt_axi_txn t);
    if (new_lo.size() != 0) seen.push_back(t);
    in_old(t, 0);
    more(t, 1);
  endfunction
endclass
