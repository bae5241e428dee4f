// ebt_scoreboard: compares what the block did with the model's predictions, per queue in
// order. TX frames seen on a port are matched against the head of every TX queue of that port
// (cross-queue order is the scheduler's and is not checked); TX and RX completions are
// compared per queue in ring order; an RX delivery is matched against the head of its queue's
// per-port list (two ports may feed one queue in either order). Counts bytes per function and
// queue for the rate and fairness figures.
class ebt_scoreboard extends ebt_frame_sink;
  ebt_tb_cfg cfg;
  ebt_cov cov;
  ebt_frame tx_exp[int][$];  // abs TX queue -> frames in send order
  int tx_port_of[int];
  ebt_tx_expect txc_exp[int][$];  // abs TX queue -> completions in ring order
  ebt_rx_expect rx_exp[int][2][$];  // abs RX queue, port -> deliveries
  longint unsigned n_tx_frames = 0;
  longint unsigned n_tx_cmpl = 0;
  longint unsigned n_rx_cmpl = 0;
  longint unsigned n_errors = 0;
  longint unsigned tx_bytes_q[int];
  longint unsigned tx_bytes_f[int];
  longint rx_lat_max = 0;  // last beat to completion AW valid, minus the
  longint rx_lat_raw_max = 0;  // payload's write-response wait (raw: with it)
  longint rx_lat_sum = 0;
  longint rx_lat_n = 0;
  int max_errors = 1;
  ebt_frame tolerated[int][$];  // abs TX queue -> frames allowed, not required
  longint tol_deadline[int];  // ... if seen no later than this core cycle
  longint unsigned n_tolerated = 0;
  longint unsigned n_rx_exact = 0;  // optional RX deliveries marked exact that came
  bit allow_drops = 0;  // RX predictions may be skipped (counted as dropped)
  longint unsigned n_rx_dropped = 0;
  ebt_cnt_model cnt;  // counters of every matched completion
  ebt_rx_expect rx_tolerated[int][$];  // abs RX queue -> deliveries allowed, not required
  ebt_rx_expect rx_hist[$];  // the last 4,096 RX deliveries predicted, for mismatch reports
  // A core reset alone (ports running): frames predicted before it may still appear whole,
  // on their port (TX, until old_deadline) or in any RX queue; never in part or joined.
  ebt_frame tx_old[2][$];
  ebt_rx_expect rx_old[$];
  longint old_deadline = 64'h7FFF_FFFF_FFFF_FFFF;
  longint unsigned n_old_tx = 0;
  longint unsigned n_old_rx = 0;

  function new(ebt_tb_cfg c, ebt_cov cv);
    cfg = c;
    cov = cv;
    cnt = new();
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 1;
  endfunction

  function void error(string s);
    n_errors++;
    $display("[%0t] SCOREBOARD ERROR: %s", $time, s);
    if (n_errors >= max_errors) $fatal(1, "scoreboard: %0d error(s)", n_errors);
  endfunction

  function void add_tx(ebt_tx_expect e);
    tx_port_of[e.abs_q] = e.port;
    foreach (e.frames[i]) tx_exp[e.abs_q].push_back(e.frames[i]);
    txc_exp[e.abs_q].push_back(e);
  endfunction

  // Withdraw the last n predicted frames and m completions of a TX queue (a test that knows
  // the queue stops before them).
  function void withdraw_tx(int abs_q, int n, int m);
    repeat (n) if (tx_exp[abs_q].size() > 0) void'(tx_exp[abs_q].pop_back());
    repeat (m) if (txc_exp[abs_q].size() > 0) void'(txc_exp[abs_q].pop_back());
  endfunction

  // Withdraw every delivery still predicted for RX queue abs_q (a test that knows they never
  // complete); returns how many.
  function int withdraw_rx(int abs_q);
    int n;
    n = 0;
    if (!rx_exp.exists(abs_q)) return 0;
    for (int p = 0; p < 2; p++) begin
      n += rx_exp[abs_q][p].size();
      rx_exp[abs_q][p].delete();
    end
    return n;
  endfunction

  // A queue's outstanding predictions become optional (function-level reset, disable):
  // their frames may still appear until the deadline set later; completions are dropped.
  function void abandon_tx(int abs_q);
    if (txc_exp.exists(abs_q) && txc_exp[abs_q].size() > 0)
      for (int i = ebt_cnt_model::C_TX_PKTS; i <= ebt_cnt_model::C_TX_ERRORS; i++)
      cnt.mark_inexact(txc_exp[abs_q][0].func, abs_q, i);
    foreach (tx_exp[abs_q][i]) tolerated[abs_q].push_back(tx_exp[abs_q][i]);
    tx_exp[abs_q].delete();
    txc_exp[abs_q].delete();
    tol_deadline[abs_q] = 64'h7FFF_FFFF_FFFF_FFFF;
  endfunction

  // Everything port p has in flight becomes optional (a reset of the port): its TX frames may
  // still appear until tol_deadline (their completions stay required), its RX deliveries may
  // or may not happen.
  function void port_optional(int p);
    int ql[$];
    foreach (tx_exp[q]) if (tx_port_of[q] == p) ql.push_back(q);
    foreach (ql[k]) begin
      foreach (tx_exp[ql[k]][i]) tolerated[ql[k]].push_back(tx_exp[ql[k]][i]);
      tx_exp[ql[k]].delete();
      tol_deadline[ql[k]] = 64'h7FFF_FFFF_FFFF_FFFF;
    end
    ql = {};
    foreach (rx_exp[q]) ql.push_back(q);
    foreach (ql[k]) begin
      foreach (rx_exp[ql[k]][p][i]) rx_tolerated[ql[k]].push_back(rx_exp[ql[k]][p][i]);
      rx_exp[ql[k]][p].delete();
    end
  endfunction

  function ebt_tx_expect last_tx(int abs_q);
    return txc_exp[abs_q][txc_exp[abs_q].size()-1];
  endfunction

  function void add_rx(ebt_rx_expect x);
    rx_exp[x.abs_q][x.port].push_back(x);
    rx_hist.push_back(x);
    if (rx_hist.size() > 4096) void'(rx_hist.pop_front());
  endfunction

  static function bit same(const ref byte unsigned a[$], const ref byte unsigned b[$]);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  static function string diff(const ref byte unsigned a[$], const ref byte unsigned b[$]);
    int n;
    n = (a.size() < b.size()) ? a.size() : b.size();
    for (int i = 0; i < n; i++)
    if (a[i] != b[i])
      return $sformatf("first difference at byte %0d: got %02x expected %02x", i, a[i], b[i]);
    return $sformatf("lengths %0d (got) and %0d (expected)", a.size(), b.size());
  endfunction

  virtual function void put_tx_frame(ebt_frame f);
    int best;
    best = -1;
    foreach (tx_exp[q]) begin
      if (tx_port_of[q] != f.port || tx_exp[q].size() == 0) continue;
      if (same(f.data, tx_exp[q][0].data)) begin
        void'(tx_exp[q].pop_front());
        n_tx_frames++;
        tx_bytes_q[q] += f.data.size();
        tx_bytes_f[txc_exp[q].size()>0?txc_exp[q][0].func :-1] += f.data.size();
        if (cov != null) cov.sample_frame(0, f.data, 0);
        return;
      end
      if (best < 0) best = q;
    end
    foreach (tolerated[q]) begin
      if (tx_port_of[q] != f.port) continue;
      foreach (tolerated[q][i])
      if (same(f.data, tolerated[q][i].data)) begin
        if (longint'(g_cycle) > tol_deadline[q])
          error($sformatf(
                "port %0d: frame of an abandoned packet of queue %0d at cycle %0d, %s %0d",
                f.port,
                q,
                g_cycle,
                "after its deadline",
                tol_deadline[q]
                ));
        tolerated[q].delete(i);
        n_tolerated++;
        return;
      end
    end
    foreach (tx_old[f.port][i])
    if (same(f.data, tx_old[f.port][i].data)) begin
      if (longint'(g_cycle) > old_deadline)
        error($sformatf(
              "port %0d: frame predicted before the core reset seen at cycle %0d, after %0d",
              f.port,
              g_cycle,
              old_deadline
              ));
      tx_old[f.port].delete(i);
      n_old_tx++;
      $display("[%0d] scoreboard: port %0d: frame of %0d bytes predicted before the core reset",
               g_cycle, f.port, f.data.size());
      return;
    end
    if (best < 0)
      error($sformatf("port %0d: unexpected frame of %0d bytes: %s", f.port, f.data.size(), f.hex()
            ));
    else
      error($sformatf(
            "port %0d: frame matches no queue head; vs queue %0d head: %s\n  got %s",
            f.port,
            best,
            diff(
              f.data, tx_exp[best][0].data
            ),
            f.hex()
            ));
  endfunction

  function void tx_cmpl(int abs_q, bit [127:0] entry);
    ebt_pkg::ebt_tx_cmpl_t c;
    ebt_tx_expect e;
    c = entry;
    n_tx_cmpl++;
    if (!txc_exp.exists(abs_q) || txc_exp[abs_q].size() == 0) begin
      error($sformatf("TX queue %0d: unexpected completion %h", abs_q, entry));
      return;
    end
    e = txc_exp[abs_q].pop_front();
    cnt.tx_done(e);
    if (int'(c.desc_idx) != e.desc_idx || int'(c.desc_count) != e.desc_count ||
        int'(c.status) != e.status)
      error($sformatf(
            "TX queue %0d completion: got idx %0d count %0d status %0d, expected %0d %0d %0d",
            abs_q,
            c.desc_idx,
            c.desc_count,
            c.status,
            e.desc_idx,
            e.desc_count,
            e.status
            ));
    if (cov != null) begin
      cov.sample_tx_status(e.status);
      cov.sample_spread(0, e.func, e.rel_q);
    end
    if (e.tun != null && ebt_cov_tun::inst != null && int'(c.status) == e.status)
      ebt_cov_tun::inst.sample(e);
  endfunction

  // RX completion with the bytes read back from the buffers it names.
  function void rx_cmpl(int abs_q, bit [127:0] entry, const ref byte unsigned data[$],
                        input longint aw_cycle, longint pay_wait, ebt_q_state qs);
    ebt_pkg::ebt_rx_cmpl_t c;
    ebt_rx_expect x;
    int pidx;
    bit optional;
    c        = entry;
    optional = 0;
    n_rx_cmpl++;
    x = null;
    for (int p = 0; p < 2 && x == null; p++) begin
      if (!rx_exp.exists(abs_q) || rx_exp[abs_q][p].size() == 0) continue;
      if (rx_exp[abs_q][p][0].dma_err || same(data, rx_exp[abs_q][p][0].data)) begin
        x    = rx_exp[abs_q][p].pop_front();
        pidx = p;
      end
    end
    // With drops allowed (performance runs), a completion may skip predictions: those
    // frames count as dropped.
    if (x == null && allow_drops) begin
      for (int p = 0; p < 2 && x == null; p++) begin
        if (!rx_exp.exists(abs_q)) continue;
        for (int k = 1; k < rx_exp[abs_q][p].size() && k < 256; k++)
        if (same(data, rx_exp[abs_q][p][k].data)) begin
          repeat (k) void'(rx_exp[abs_q][p].pop_front());
          n_rx_dropped += longint'(k);
          x = rx_exp[abs_q][p].pop_front();
          break;
        end
      end
    end
    // A delivery that may or may not happen (a frame cut by a port reset, say); one marked
    // exact is checked field by field below, as a required one is, when it happens.
    if (x == null && rx_tolerated.exists(abs_q))
      foreach (rx_tolerated[abs_q][i])
      if (same(data, rx_tolerated[abs_q][i].data)) begin
        x = rx_tolerated[abs_q][i];
        rx_tolerated[abs_q].delete(i);
        n_tolerated++;
        if (x.exact) begin
          optional = 1;
          n_rx_exact++;
          break;
        end
        qs.rx_next_idx += int'(c.buf_count);
        cnt.rx_done(x.func, abs_q, int'(c.length), 16'(c.flags));
        return;
      end
    // A frame predicted before a core reset, delivered whole into a queue set up after it.
    if (x == null)
      foreach (rx_old[i])
      if (same(data, rx_old[i].data)) begin
        rx_old.delete(i);
        n_old_rx++;
        qs.rx_next_idx += int'(c.buf_count);
        cnt.rx_done(qs.func, abs_q, int'(c.length), 16'(c.flags));
        return;
      end
    if (x == null) begin
      string s;
      s = "";
      for (int p = 0; p < 2; p++)
      if (rx_exp.exists(abs_q) && rx_exp[abs_q][p].size() > 0)
        s = {
          s,
          $sformatf(
            " port %0d head '%s': %s;",
            p,
            rx_exp[abs_q][p][0].name,
            diff(
              data, rx_exp[abs_q][p][0].data
            )
          )
        };
      foreach (rx_hist[i])
      if (same(data, rx_hist[i].data))
        s = {
          s,
          $sformatf(" it is '%s', predicted for RX queue %0d;", rx_hist[i].name, rx_hist[i].abs_q)
        };
      error($sformatf(
            "RX queue %0d: completion %h with %0d bytes matches no expected frame:%s",
            abs_q,
            entry,
            data.size(),
            s
            ));
      return;
    end
    if (int'(c.desc_idx) != (qs.rx_next_idx & 16'hFFFF))
      error($sformatf(
            "RX queue %0d '%s': desc_idx %0d expected %0d",
            abs_q,
            x.name,
            c.desc_idx,
            qs.rx_next_idx & 16'hFFFF
            ));
    qs.rx_next_idx += int'(c.buf_count);
    cnt.rx_done(x.func, abs_q, int'(c.length), 16'(c.flags));
    if (int'(c.length) != x.length)
      error($sformatf("RX q%0d '%s': length %0d expected %0d", abs_q, x.name, c.length, x.length));
    if (int'(c.buf_count) != x.buf_count)
      error($sformatf(
            "RX q%0d '%s': buf_count %0d expected %0d", abs_q, x.name, c.buf_count, x.buf_count));
    if (int'(c.l3_type) != x.l3_type || int'(c.l4_type) != x.l4_type)
      error($sformatf(
            "RX q%0d '%s': l3/l4 type %0d/%0d expected %0d/%0d",
            abs_q,
            x.name,
            c.l3_type,
            c.l4_type,
            x.l3_type,
            x.l4_type
            ));
    if (16'(c.flags) != x.flags)
      error($sformatf("RX q%0d '%s': flags %04h expected %04h", abs_q, x.name, 16'(c.flags), x.flags
            ));
    if (x.flags[10] && c.vlan_tci != x.vlan_tci)
      error($sformatf(
            "RX q%0d '%s': vlan_tci %04h expected %04h", abs_q, x.name, c.vlan_tci, x.vlan_tci));
    if (int'(c.hash_type) != x.hash_type || c.rss_hash != x.rss_hash)
      error($sformatf(
            "RX q%0d '%s': hash %08h type %0d expected %08h type %0d",
            abs_q,
            x.name,
            c.rss_hash,
            c.hash_type,
            x.rss_hash,
            x.hash_type
            ));
    if (!optional && x.frm != null && aw_cycle > x.frm.last_cycle) begin
      longint lat;
      lat = aw_cycle - x.frm.last_cycle;
      if (lat > rx_lat_raw_max) rx_lat_raw_max = lat;
      lat -= pay_wait;
      if (lat > rx_lat_max) rx_lat_max = lat;
      rx_lat_sum += lat;
      rx_lat_n++;
    end
    if (cov != null) begin
      cov.sample_frame(1, data, 16'(c.flags));
      cov.sample_spread(1, x.func, abs_q - qs.abs_q + qs.rel);
    end
  endfunction

  // Reset hook: every prediction of before a reset of the block is forgotten.
  function void reset();
    tx_exp.delete();
    tx_port_of.delete();
    txc_exp.delete();
    rx_exp.delete();
    tolerated.delete();
    tol_deadline.delete();
    rx_tolerated.delete();
    cnt.reset();
  endfunction

  // Reset hook of a core reset alone: as reset(), but every frame predicted before it (TX
  // frames per port, RX deliveries, tolerated ones included) stays allowed whole, TX ones
  // until old_deadline (set by the test once the reset is over).
  function void core_reset();
    foreach (tx_exp[q]) foreach (tx_exp[q][i]) tx_old[tx_port_of[q]].push_back(tx_exp[q][i]);
    foreach (tolerated[q])
    foreach (tolerated[q][i]) tx_old[tx_port_of[q]].push_back(tolerated[q][i]);
    foreach (rx_exp[q])
    for (int p = 0; p < 2; p++) foreach (rx_exp[q][p][i]) rx_old.push_back(rx_exp[q][p][i]);
    foreach (rx_tolerated[q]) foreach (rx_tolerated[q][i]) rx_old.push_back(rx_tolerated[q][i]);
    old_deadline = 64'h7FFF_FFFF_FFFF_FFFF;
    reset();
  endfunction

  function int pending_tx_frames();
    int n = 0;
    foreach (tx_exp[q]) n += tx_exp[q].size();
    return n;
  endfunction

  function int pending_tx_cmpl();
    int n = 0;
    foreach (txc_exp[q]) n += txc_exp[q].size();
    return n;
  endfunction

  function int pending_rx();
    int n = 0;
    foreach (rx_exp[q]) for (int p = 0; p < 2; p++) n += rx_exp[q][p].size();
    return n;
  endfunction

  function void final_check();
    foreach (tx_exp[q])
    if (tx_exp[q].size() > 0)
      error($sformatf("TX queue %0d: %0d frame(s) never sent", q, tx_exp[q].size()));
    foreach (txc_exp[q])
    if (txc_exp[q].size() > 0)
      error($sformatf("TX queue %0d: %0d completion(s) missing", q, txc_exp[q].size()));
    foreach (rx_exp[q])
    for (int p = 0; p < 2; p++)
    if (rx_exp[q][p].size() > 0)
      error($sformatf(
            "RX queue %0d port %0d: %0d delivery(ies) missing, first '%s'",
            q,
            p,
            rx_exp[q][p].size(),
            rx_exp[q][p][0].name
            ));
    $display("scoreboard: %0d TX frames, %0d TX completions, %0d RX completions, %0d errors",
             n_tx_frames, n_tx_cmpl, n_rx_cmpl, n_errors);
  endfunction
endclass
