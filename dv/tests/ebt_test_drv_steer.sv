// ebt_test_drv_steer: the C driver's steering, buffer, scheduler, source-check and offload
// calls against the block, through DPI-C; every frame and completion is checked by the
// model and scoreboard. The driver sets up the PF and function 1 (a TX queue per port, four
// RX queues, the PF one RX queue), the receive buffer (pool, quotas, pool limits) and a
// filter entry for function 1's MAC. Filter: entries of one set added by the driver until
// the table answers full, an update in place, a delete, a delete not found and a re-add,
// every status and slot against the placement rule of the classifier page. Receive buffer:
// frames to function 1's default queue, which has no buffers yet, are held; RXB_USED and
// RXB_FREE read through the driver must equal the admission model's cells, then the frames
// are delivered. RSS: key and table set by the driver, frames spread over three queues as
// the model predicts; a second key and table; RSS off (default queue). Miss: the entry
// deleted by the driver, a frame to the MAC goes to the PF's default queue, then with the
// miss policy set to drop it is dropped (FILT_MISSES counts both). Scheduler: function 1
// limited by the driver to a fifth of port 0's line; the rate measured at the MAC must be
// within 2% of TXS_RATE / TXS_PERIOD (window +window=N cycles). Source check: allowed MACs
// and a VLAN set by the driver; frames with other sources or VLAN IDs refused. Offloads: TSO
// sends (IPv4 with VLAN insertion, IPv6) posted by the driver, rechecked in Python.
class ebt_test_drv_steer extends ebt_test_drv;
  localparam bit [47:0] MAC_F1 = 48'h02_00_00_00_01_01;
  localparam bit [47:0] MAC_FILL = 48'h02_00_00_AB_00_00;
  localparam int NRXQ = 4;  // RX queues of function 1; the last is its default queue
  localparam int R_FILT_MISSES = 'h924;

  ebt_rxb_model rxb;
  int rx1_h[NRXQ];  // driver handles of function 1's RX queues
  int pf_h;  // the PF's RX queue
  // Filter placement (classifier page, "Filter"): set index by XOR fold of the MAC, ways of
  // the set first, then the CAM.
  int set_bits;
  int ways;
  int cam;
  int hashed;
  int slot_of[string];
  bit slot_used[int];
  int n_rx = 0;
  ebt_rate_meter meter;
  bit rate_done;

  function new(ebt_env e);
    ebt_cfg_pkg::ebt_cfg_t k;
    super.new(e, "drv_steer");
    rxb      = new(e.cfg);
    k        = ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(e.cfg.cfg_sel));
    ways     = int'(k.filt_ways);
    cam      = int'(k.filt_cam);
    hashed   = int'(k.filt_hashed);
    set_bits = $clog2(hashed / ways);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Filter
  // ---------------------------------------------------------------------------------------
  function int set_of(bit [47:0] mac);
    int s;
    s = 0;
    for (int i = 0; i < 48; i++) if (mac[i]) s ^= 1 << (i % set_bits);
    return s;
  endfunction

  // MAC j of the fill set: base with bit pairs (k, k + set_bits) flipped, k in every other
  // block of set_bits bits below bit 32, so every MAC folds to the set of the base.
  function bit [47:0] fill_mac(int j);
    bit [47:0] m;
    m = MAC_FILL;
    for (int k = 0; k + set_bits < 32 && j != 0; k++) begin
      if ((k / set_bits) % 2 == 1) continue;
      if (j % 2 == 1) begin
        m[k]          = !m[k];
        m[k+set_bits] = !m[k+set_bits];
      end
      j = j / 2;
    end
    return m;
  endfunction

  function string key_of(bit [47:0] mac, bit mv, bit [11:0] vid);
    return $sformatf("%012h/%0d/%03h", mac, mv, mv ? vid : 12'h0);
  endfunction

  // Status (0 done, 1 full, 2 not found) and slot of a command; the placement is updated.
  function void filt_predict(bit del, bit [47:0] mac, bit mv, bit [11:0] vid, output int st,
                             output int slot);
    string k;
    int s;
    k    = key_of(mac, mv, vid);
    st   = 0;
    slot = -1;
    if (slot_of.exists(k)) begin
      slot = slot_of[k];
      if (del) begin
        slot_used.delete(slot);
        slot_of.delete(k);
      end
      return;
    end
    if (del) begin
      st = 2;
      return;
    end
    s = set_of(mac);
    for (int w = 0; w < ways && slot < 0; w++)
    if (!slot_used.exists(s * ways + w)) slot = s * ways + w;
    for (int c = 0; c < cam && slot < 0; c++) if (!slot_used.exists(hashed + c)) slot = hashed + c;
    if (slot < 0) begin
      st = 1;
      return;
    end
    slot_used[slot] = 1;
    slot_of[k]      = slot;
  endfunction

  // A filter add or delete through the driver, its return code and slot against the
  // placement rule; the model's filter follows a command answered done. Returns the status.
  task drv_filt(bit del, bit [47:0] mac, bit mv, bit [11:0] vid, bit [63:0] map, output int st);
    int ret;
    int slot;
    int want;
    filt_predict(del, mac, mv, vid, st, slot);
    if (del) drv.run_op(ebt_drv_port::OP_FILT_DEL, '{mac, mv, vid}, ret);
    else drv.run_op(ebt_drv_port::OP_FILT_ADD, '{mac, mv, vid, map}, ret);
    want = (st == 0) ? ebt_drv_port::E_OK : (st == 1) ? ebt_drv_port::E_FULL :
        ebt_drv_port::E_NOENT;
    if (ret != want)
      $fatal(
        1,
        "%s: filter %s of %s returned %0d, expected %0d",
        name,
        del ? "delete" : "add",
        key_of(
          mac, mv, vid
        ),
        ret,
        want
      );
    if (st == 0 && int'(drv.result(0)) != slot)
      $fatal(
        1,
        "%s: filter %s of %s in slot %0d, expected %0d",
        name,
        del ? "delete" : "add",
        key_of(
          mac, mv, vid
        ),
        drv.result(
          0
        ),
        slot
      );
    if (st == 0 && del) env.model.filt_del(mac, mv, vid);
    if (st == 0 && !del) env.model.filt_add(mac, mv, vid, map);
  endtask

  task filt_must(bit del, bit [47:0] mac, bit mv, bit [11:0] vid, bit [63:0] map, int st_exp);
    int st;
    drv_filt(del, mac, mv, vid, map, st);
    if (st != st_exp)
      $fatal(
        1,
        "%s: filter %s of %s: placement rule gives status %0d, the test expects %0d",
        name,
        del ? "delete" : "add",
        key_of(
          mac, mv, vid
        ),
        st,
        st_exp
      );
  endtask

  // Entries of one set until full: ways + CAM slots left, then status full; an update in
  // place keeps its slot; a delete, a second delete (not found) and a re-add into the freed
  // slot; then every fill entry deleted.
  task filter_table();
    int n;
    int st;
    n = 0;
    forever begin
      drv_filt(0, fill_mac(n / 2), 1'(n % 2), 12'(16 + n), 64'h2, st);
      if (st == 1) break;
      if (++n > ways + cam + 2) $fatal(1, "%s: %0d entries of one set and never full", name, n);
    end
    if (n < ways) $fatal(1, "%s: full after %0d entries of one set (%0d ways)", name, n, ways);
    $display("%s: filter: %0d entries of set %0d placed, the next answered full", name, n, set_of(
             MAC_FILL));
    filt_must(0, fill_mac(0), 0, 12'(16), 64'h3, 0);  // update in place
    filt_must(1, fill_mac(0), 1, 12'(17), 0, 0);
    filt_must(1, fill_mac(0), 1, 12'(17), 0, 2);
    filt_must(0, fill_mac(0), 1, 12'(17), 64'h2, 0);
    filt_must(0, fill_mac(n / 2), 1'(n % 2), 12'(16 + n), 64'h2, 1);
    for (int k = 0; k < n; k++) filt_must(1, fill_mac(k / 2), 1'(k % 2), 12'(16 + k), 0, 0);
    $display("%s: filter: update in place, delete, not found, re-add and %0d deletes passed", name,
             n);
  endtask

  // ---------------------------------------------------------------------------------------
  // Receive
  // ---------------------------------------------------------------------------------------
  // A UDP or TCP frame over IPv4 or IPv6 to dmac with a flow of its own; len 0 draws the
  // size, else a UDP/IPv4 frame of exactly len bytes.
  function ebt_frame rx_frame(bit [47:0] dmac, int len);
    ebt_pkt_build b = new();
    byte unsigned d[$];
    byte unsigned pay[$];
    ebt_frame fr = new();
    int np;
    b.dmac  = dmac;
    b.udp   = (len > 0) || env.rng.chance(50);
    b.v6    = (len == 0) && env.rng.chance(30);
    b.src4  = env.rng.next32();
    b.dst4  = env.rng.next32();
    b.sport = 16'(env.rng.next32());
    b.dport = 16'(env.rng.next32());
    np      = (len > 0) ? len - 42 : int'(env.rng.range(10, 1400));
    for (int i = 0; i < np; i++) pay.push_back(8'(env.rng.next32()));
    b.build(d, pay, env.rng);
    fr.data = d;
    fr.name = $sformatf("steer_rx%0d", n_rx++);
    return fr;
  endfunction

  // Predict a frame (through the admission model when adm is set), count its deliveries per
  // absolute queue, and queue it on a random port.
  function void rx_send(ebt_frame fr, bit adm, ref int hist[int]);
    ebt_rx_expect xs[$];
    int p;
    p       = int'(env.rng.range(0, env.cfg.num_ports - 1));
    fr.port = p;
    env.model.predict_rx(fr, xs);
    foreach (xs[i]) begin
      if (adm && !rxb.admit(xs[i].func, xs[i].abs_q, xs[i].length))
        $fatal(1, "%s: the admission model refuses frame %s", name, fr.name);
      env.sb.add_rx(xs[i]);
      hist[xs[i].abs_q] = hist.exists(xs[i].abs_q) ? hist[xs[i].abs_q] + 1 : 1;
    end
    env.mac_rx[p].send(fr);
  endfunction

  task rx_idle();
    while (!env.mac_rx[0].idle() || !env.mac_rx[1].idle()) wait_cycles(10);
    wait_cycles(600);
  endtask

  task drain(string what);
    longint unsigned t0;
    int n;
    t0 = g_cycle;
    while (env.sb.pending_tx_frames() + env.sb.pending_tx_cmpl() + env.sb.pending_rx() > 0) begin
      for (int h = 0; h < qs.size(); h++) poll(h, n);
      wait_cycles(20);
      if (g_cycle - t0 > 400000) begin
        env.sb.final_check();
        $fatal(1, "%s: traffic %s did not finish", name, what);
      end
    end
  endtask

  task rxb_expect(string when, int f, int q_exp, int p_exp);
    drv.run_ok(ebt_drv_port::OP_RXB_USE, '{f}, "rxb_use");
    $display("%s: RXB_USED of function %0d %s: %0d quota, %0d pool cells (model %0d, %0d)", name,
             f, when, drv.result(0), drv.result(1), q_exp, p_exp);
    if (int'(drv.result(0)) != q_exp || int'(drv.result(1)) != p_exp)
      $fatal(1, "%s: RXB_USED of function %0d %s differs from the admission model", name, f, when);
  endtask

  task rxb_totals(string when);
    drv.run_ok(ebt_drv_port::OP_RXB_TOTALS, '{}, "rxb_totals");
    $display("%s: RXB_FREE %0d, RXB_POOL_USED %0d %s (model %0d, %0d)", name, drv.result(0),
             drv.result(1), when, rxb.free_cells(), rxb.pool_used);
    if (int'(drv.result(0)) != rxb.free_cells() || int'(drv.result(1)) != rxb.pool_used)
      $fatal(1, "%s: RXB_FREE or RXB_POOL_USED %s differs from the admission model", name, when);
  endtask

  task drv_rxb(int f, int quota, int pool);
    drv.run_ok(ebt_drv_port::OP_RXB_SET, '{f, quota, pool}, "rxb_set");
    rxb.set_func(f, quota, pool);
  endtask

  // Frames to function 1's default queue (no buffers) are held; the use registers must show
  // the admission model's buckets; then the queue gets buffers and the use returns to zero.
  task hold_phase();
    int hist[int];
    int h;
    h = rx1_h[NRXQ-1];
    for (int k = 0; k < 5; k++) rx_send(rx_frame(MAC_F1, 1518), 1, hist);
    rx_idle();
    rxb_expect("with 5 maximum frames held", 1, rxb.get(rxb.used_q, 1), rxb.get(rxb.used_p, 1));
    rxb_totals("with the frames held");
    if (rxb.get(rxb.used_q, 1) == 0 || rxb.get(rxb.used_p, 1) == 0)
      $fatal(1, "%s: the held frames do not fill both buckets", name);
    rx_post(h, 16);
    drain("to the default queue");
    void'(rxb.release_queue(qs[h].abs_q));
    wait_cycles(200);
    rxb_expect("after delivery", 1, 0, 0);
    rxb_totals("after delivery");
  endtask

  // Function 1's RSS through the driver: key and table of n entries over queues lo..hi.
  task drv_rss(int lo, int hi, bit en);
    longint args[$];
    byte unsigned key[40];
    int ind[128];
    int n;
    n = int'(env.cfg.rss_table);
    random_key(key);
    for (int i = 0; i < 128; i++) ind[i] = 0;
    for (int i = 0; i < n; i++)
      ind[i] = lo + (i % (hi - lo + 1));  // every queue in a third of the entries
    for (int i = n - 1; i > 0; i--) begin  // shuffled
      int j;
      int t;
      j      = int'(env.rng.range(0, i));
      t      = ind[i];
      ind[i] = ind[j];
      ind[j] = t;
    end
    args = {1, en, n};
    for (int w = 0; w < 10; w++) args.push_back({key[4*w], key[4*w+1], key[4*w+2], key[4*w+3]});
    for (int i = 0; i < n; i++) args.push_back(ind[i]);
    drv.run_ok(ebt_drv_port::OP_RSS_SET, args, "rss_set");
    env.model.fn[1].rss_key = key;
    env.model.fn[1].rss_ind = ind;
    env.model.fn[1].rss_en  = en;
  endtask

  // n frames to function 1; the queues the model chose must number at least `want`.
  task rss_round(string what, int n, int want);
    int hist[int];
    for (int k = 0; k < n; k++) rx_send(rx_frame(MAC_F1, 0), 0, hist);
    drain(what);
    $display("%s: %s: %0d frames to %0d queues of function 1", name, what, n, hist.num());
    foreach (hist[q]) $display("%s:   absolute RX queue %0d: %0d frames", name, q, hist[q]);
    if (hist.num() < want)
      $fatal(
        1, "%s: %s: frames reached %0d queues, expected at least %0d", name, what, hist.num(), want
      );
  endtask

  task miss_phase();
    int hist[int];
    bit [31:0] m0;
    bit [31:0] m1;
    int st;
    env.host.reg_rd(0, R_FILT_MISSES, m0);
    drv_filt(1, MAC_F1, 0, 0, 0, st);
    if (st != 0) $fatal(1, "%s: function 1's entry was not found", name);
    drv.run_ok(ebt_drv_port::OP_RX_MISS, '{1}, "rx_miss");
    env.model.rx_miss_pf = 1;
    rx_send(rx_frame(MAC_F1, 0), 0, hist);
    drain("after the delete");
    if (!hist.exists(qs[pf_h].abs_q) || hist.num() != 1)
      $fatal(1, "%s: the model does not send the missed frame to the PF's queue", name);
    drv.run_ok(ebt_drv_port::OP_RX_MISS, '{0}, "rx_miss");
    env.model.rx_miss_pf = 0;
    hist.delete();
    rx_send(rx_frame(MAC_F1, 0), 0, hist);
    if (hist.num() != 0) $fatal(1, "%s: the model delivers a missed frame under drop", name);
    rx_idle();
    drain("after the drop");
    env.host.reg_rd(0, R_FILT_MISSES, m1);
    $display("%s: FILT_MISSES %0d to %0d, 2 misses sent", name, m0, m1);
    if (m1 - m0 != 2) $fatal(1, "%s: FILT_MISSES rose by %0d, expected 2", name, m1 - m0);
  endtask

  // ---------------------------------------------------------------------------------------
  // Transmit
  // ---------------------------------------------------------------------------------------
  task drv_txs(int f, int p, bit unl, int rate, int burst, int weight);
    drv.run_ok(ebt_drv_port::OP_TXS_SET, '{f, p, unl, rate, burst, weight}, "txs_set");
    env.model.txs.unlimited[p][f] = unl;
    env.model.txs.rate[p][f]      = rate;
    env.model.txs.burst[p][f]     = burst;
    env.model.txs.weight[p][f]    = weight;
  endtask

  // A UDP/IPv4 frame of function 1 for the rate meter (source 10.13.1.0), len bytes.
  task rate_packet(int h, int len, int k);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    byte unsigned pay[$];
    ebt_pkg::ebt_tx_desc_t d0;
    b.udp   = 1;
    b.src4  = 32'h0A0D_0100;
    b.sport = 16'(k);
    for (int i = 0; i < len - 42; i++) pay.push_back(8'(i + k));
    b.build(pkt, pay, env.rng);
    d0 = '0;
    drv_tx_post(h, pkt, d0, 1, $sformatf("rate%0d", k));
  endtask

  task rate_phase(int h);
    longint unsigned len;
    longint unsigned warm;
    int period;
    int rate;
    int k;
    int n;
    real got;
    real want;
    real err;
    if (!$value$plusargs("window=%d", len)) len = (env.cfg.num_ports > 1) ? 100000 : 200000;
    warm  = len / 5;
    meter = new();
    env.mac_tx[0].add_sink(meter);
    // A fifth of the line: Dual 5 bytes per cycle (2,560 per 512 cycles), Compact 1.25
    // (1,280 per 1,024).
    period = (env.cfg.num_ports > 1) ? 512 : 1024;
    rate   = (env.cfg.num_ports > 1) ? 2560 : 1280;
    drv.run_ok(ebt_drv_port::OP_TXS_PERIOD, '{0, period}, "txs_period");
    env.model.txs.period[0] = period;
    drv_txs(1, 0, 0, rate, 2 * rate, 2048);
    rate_done = 0;
    fork
      begin
        wait_cycles(int'(warm));
        meter.start();
        wait_cycles(int'(len));
        meter.stop();
        rate_done = 1;
      end
    join_none
    k = 0;
    while (!rate_done) begin
      int m;
      m = 0;
      while (((qs[h].prod - qs[h].desc_cons) & 16'hFFFF) < (1 << qs[h].ring_log2) - 1) begin
        rate_packet(h, int'(env.rng.range(400, 1000)), k++);
        m++;
      end
      if (m > 0) drv.run_ok(ebt_drv_port::OP_TX_DOORBELL, '{h}, "tx_doorbell");
      for (int h2 = 0; h2 < qs.size(); h2++) poll(h2, n);
      wait_cycles(20);
    end
    got  = meter.rate(0, 1);
    want = env.model.txs.limit_rate(0, 1);
    err  = (got - want) / want;
    $display("%s: function 1 rate set by the driver: %0.4f bytes per cycle, expected %0.4f %s",
             name, got, want, "within 2%");
    $display("%s: tx_rate_drv %0.4f bound %0.4f +- 2%% (%0.2f%%, %0d packets posted)", name, got,
             want, 100.0 * err, k);
    drv_txs(1, 0, 1, 0, 0, 2048);
    drain("of the rate phase");
    if (err > 0.02 || err < -0.02)
      $fatal(1, "%s: function 1's rate is %0.2f%% off TXS_RATE / TXS_PERIOD", name, 100.0 * err);
  endtask

  // Source check of function 1 through the driver, mirrored in the model.
  task drv_sav(bit check, bit untagged, bit [47:0] macs[$], bit [11:0] vids[$]);
    longint args[$];
    ebt_sav_set s;
    args = {1, check, untagged, macs.size(), vids.size()};
    for (int i = 0; i < 4; i++) args.push_back((i < macs.size()) ? longint'(macs[i]) : 0);
    for (int i = 0; i < 4; i++) args.push_back((i < vids.size()) ? longint'(vids[i]) : 0);
    drv.run_ok(ebt_drv_port::OP_SAV_SET, args, "sav_set");
    s             = env.model.fn[1].sav;
    s.enable      = check;
    s.untagged_ok = untagged;
    for (int i = 0; i < 4; i++) begin
      s.mac_valid[i] = (i < macs.size());
      s.mac[i]       = (i < macs.size()) ? macs[i] : '0;
      s.vid_valid[i] = (i < vids.size());
      s.vid[i]       = (i < vids.size()) ? vids[i] : '0;
    end
  endtask

  // One UDP/IPv4 packet from smac with the given VLAN insertion (tci 0: none).
  task sav_packet(int h, bit [47:0] smac, bit [15:0] tci, string nm);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    byte unsigned pay[$];
    ebt_pkg::ebt_tx_desc_t d0;
    b.udp          = 1;
    b.smac         = smac;
    b.src4         = 32'h0A06_0000 | 32'(tci);
    b.good_l4_csum = 0;
    b.good_ip_csum = 0;
    for (int i = 0; i < 200; i++) pay.push_back(8'(env.rng.next32()));
    b.build(pkt, pay, env.rng);
    d0          = '0;
    d0.ip_csum  = 1;
    d0.l4_csum  = 1;
    d0.vlan_ins = (tci != 0);
    d0.vlan_tci = tci;
    drv_tx_post(h, pkt, d0, 1, nm);
  endtask

  // Large sends through the driver (the first with VLAN insertion), with the source check on.
  task tso_sends(int h);
    ebt_pkt_build b = new();
    ebt_pkt_build b6 = new();
    byte unsigned pkt[$];
    ebt_pkg::ebt_tx_desc_t d0;
    b.src4  = 32'h0A07_0001;
    b.sport = 16'd4001;
    ebt_tso_pkt::make(b, 8000, 1448, env.rng, pkt, d0);
    d0.vlan_ins = 1;
    d0.vlan_tci = 16'h2123;
    drv_tx_post(h, pkt, d0, 3, "drv_tso_v4_vlan");
    pkt.delete();
    b6.v6    = 1;
    b6.sport = 16'd4002;
    ebt_tso_pkt::make(b6, 5001, 1000, env.rng, pkt, d0);
    drv_tx_post(h, pkt, d0, 2, "drv_tso_v6");
  endtask

  task sav_phase(int h);
    bit [47:0] smac;
    smac = 48'h02_00_00_00_10_01;  // the packet builder's source MAC
    drv_sav(1, 1, '{48'h02_00_00_00_10_07, smac}, '{12'h123});
    sav_packet(h, smac, 0, "sav_ok_untagged");
    sav_packet(h, 48'h02_00_00_00_10_66, 0, "sav_bad_mac");
    sav_packet(h, smac, 16'h2123, "sav_ok_vlan");
    sav_packet(h, smac, 16'h2124, "sav_bad_vlan");
    tso_sends(h);
    drv.run_ok(ebt_drv_port::OP_TX_DOORBELL, '{h}, "tx_doorbell");
    drain("of the source check");
    begin
      bit [47:0] no_mac[$];
      bit [11:0] no_vid[$];
      drv_sav(0, 0, no_mac, no_vid);
    end
    $display("%s: source check and large sends through the driver passed", name);
  endtask

  // ---------------------------------------------------------------------------------------
  virtual task run();
    int ntxq;
    int r;
    int cells;
    int st;
    drv = new(env.axil, env.mem);
    drv.run_ok(ebt_drv_port::OP_INIT, '{}, "init");
    if (drv.result(0) != longint'(env.cfg.num_func) || drv.result(1) != longint'(env.cfg.num_ports))
      $fatal(1, "%s: driver found %0d functions, %0d ports", name, drv.result(0), drv.result(1));
    ntxq = int'(env.cfg.num_ports);
    drv_fn_setup(0, 0, 1, 0, 1);
    drv_fn_setup(1, 1, ntxq, 1, NRXQ);
    drv_msi(0, 2);
    drv_msi(1, 0);
    for (int p = 0; p < ntxq; p++) drv_q_setup(mirror(1, p, 0, 6, 6, p, 0, 2, 2));
    for (int q = 0; q < NRXQ; q++) begin
      rx1_h[q] = qs.size();
      drv_q_setup(mirror(1, q, 1, 5, 5, 11, 0, 1, 0));
    end
    pf_h = qs.size();
    drv_q_setup(mirror(0, 0, 1, 5, 5, 11, 2, 1, 0));
    // Receive buffer: half the cells are the pool; quotas of one and two maximum frames.
    r     = rxb.r_cells;
    cells = rxb.cells_total;
    drv.run_ok(ebt_drv_port::OP_RXB_POOL_SIZE, '{cells / 2}, "rxb_pool_size");
    rxb.pool_size = cells / 2;
    drv_rxb(0, r, cells / 2);
    drv_rxb(1, 2 * r, cells / 2);
    rxb_expect("at the start", 0, 0, 0);
    rxb_totals("at the start");
    // Steering: default queues, function 1's MAC.
    drv.run_ok(ebt_drv_port::OP_RX_DEFQ, '{0, 0}, "rx_defq");
    drv.run_ok(ebt_drv_port::OP_RX_DEFQ, '{1, NRXQ - 1}, "rx_defq");
    env.model.fn[0].def_rxq = 0;
    env.model.fn[1].def_rxq = NRXQ - 1;
    drv_filt(0, MAC_F1, 0, 0, 64'h2, st);
    if (st != 0) $fatal(1, "%s: function 1's entry was not added", name);
    for (int q = 0; q < NRXQ - 1; q++) rx_post(rx1_h[q], 32);
    rx_post(pf_h, 32);
    filter_table();
    hold_phase();
    // RSS: queues 0..2, then 1..3, then off (default queue only).
    drv_rss(0, NRXQ - 2, 1);
    rss_round("RSS over queues 0 to 2", 48, 3);
    drv_rss(1, NRXQ - 1, 1);
    rss_round("RSS over queues 1 to 3", 48, 3);
    drv.run_ok(ebt_drv_port::OP_RSS_ENABLE, '{1, 0}, "rss_enable");
    env.model.fn[1].rss_en = 0;
    rss_round("RSS off", 6, 1);
    miss_phase();
    rate_phase(0);
    sav_phase(ntxq - 1);
    drain("at the end");
    wait_cycles(200);
    rxb_expect("at the end", 0, 0, 0);
    rxb_expect("at the end", 1, 0, 0);
    rxb_totals("at the end");
    $display("%s: %0d driver operations, %0d register and %0d memory accesses", name, drv.n_ops,
             drv.n_reg, drv.n_mem);
    finish();
  endtask
endclass
