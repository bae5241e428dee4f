// ebt_test_rx_filter: the MAC filter under traffic, checked against the model. Every function
// (64 on Dual, 4 on Compact) has an RX queue with buffers and a unicast entry; the placement
// rule of the receive classifier page (set index = destination MAC folded by XOR, first free
// way by priority, then the first free overflow CAM slot) predicts every FILT_CMD slot.
// Phases: (1) unicast entries and a frame to each function; (2) MACs of one set until the set
// and the CAM are full: every slot checked, the next add answers status 1 (full) and does
// not take effect; frames to a way entry and to CAM entries delivered; (3) while unicast
// traffic runs, a CAM entry and a way entry are deleted (a second delete answers status 2,
// not found), frames to them miss to the PF's default queue, and new adds reuse the freed way
// and then the freed CAM slot; (4) replication: broadcast to every function, multicast to
// three and to one; the last function has no receive space (quota and pool zero), so only
// its replicas are dropped and counted; (5) misses to the PF's queue, then (RX_MISS = 0)
// dropped; FILT_MISSES, the last function's drop counters and RXB_FREE against the model.
class ebt_test_rx_filter extends ebt_test_isol;
  int sets;
  int set_bits;
  int ways;
  int hashed;
  int cam;
  bit way_used[int][int];  // set, way
  bit cam_used[int];
  int slot_of_mac[bit [48:0]];
  longint unsigned n_miss = 0;
  ebt_q_state rq[int];
  bit stop_bg = 0;
  int bg_funcs[$];
  int n_frames = 0;

  function new(ebt_env e);
    ebt_cfg_pkg::ebt_cfg_t k;
    super.new(e, "rx_filter");
    k        = ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(e.cfg.cfg_sel));
    hashed   = int'(k.filt_hashed);
    ways     = int'(k.filt_ways);
    cam      = int'(k.filt_cam);
    sets     = hashed / ways;
    set_bits = $clog2(sets);
  endfunction

  function int set_of(bit [47:0] mac);
    int s;
    s = 0;
    for (int i = 0; i < 48; i++) if (mac[i]) s ^= 1 << (i % set_bits);
    return s;
  endfunction

  function bit [47:0] mac_of(int f);
    return 48'h02_00_00_00_01_00 | 48'(f);
  endfunction

  // MACs that all fold to the set of 02:00:00:AA:00:00 (k times (1 + x^set_bits) at bit 8).
  function bit [47:0] spill_mac(int k);
    return 48'h02_00_00_AA_00_00 ^ (48'(k) << 8) ^ (48'(k) << (8 + set_bits));
  endfunction

  // Predicted placement of an add of a new key: first free way of its set, else first free
  // CAM slot; -1 when full.
  function int place(bit [47:0] mac);
    int s;
    s = set_of(mac);
    for (int w = 0; w < ways; w++)
    if (!way_used[s].exists(w) || !way_used[s][w]) return s * ways + w;
    for (int c = 0; c < cam; c++) if (!cam_used.exists(c) || !cam_used[c]) return hashed + c;
    return -1;
  endfunction

  function void take(int slot, bit v);
    if (slot < hashed) way_used[slot/ways][slot%ways] = v;
    else cam_used[slot-hashed] = v;
  endfunction

  task add(bit [47:0] mac, bit [63:0] map, bit exp_full = 0);
    int st;
    int slot;
    int exp;
    exp = place(mac);
    filt_cmd(1, mac, 0, 0, map, st, slot);
    if (exp_full) begin
      if (exp >= 0) $fatal(1, "%s: test error, %012h should find the table full", name, mac);
      expect_eq($sformatf("FILT_CMD status of an add of %012h to a full table", mac), st, 1);
      return;
    end
    if (exp < 0) $fatal(1, "%s: test error, no room predicted for %012h", name, mac);
    expect_eq($sformatf("FILT_CMD status of an add of %012h", mac), st, 0);
    expect_eq($sformatf("FILT_CMD slot of an add of %012h", mac), slot, exp);
    take(slot, 1);
    slot_of_mac[{1'b0, mac}] = slot;
  endtask

  task del(bit [47:0] mac, bit exp_missing = 0);
    int st;
    int slot;
    filt_cmd(2, mac, 0, 0, 0, st, slot);
    if (exp_missing) begin
      expect_eq($sformatf("FILT_CMD status of a delete of absent %012h", mac), st, 2);
      return;
    end
    expect_eq($sformatf("FILT_CMD status of a delete of %012h", mac), st, 0);
    take(slot_of_mac[{1'b0, mac}], 0);
    slot_of_mac.delete({1'b0, mac});
  endtask

  function bit filt_hit(ebt_frame fr);
    bit [47:0] dmac;
    for (int i = 0; i < 6; i++) dmac = {dmac[39:0], fr.data[i]};
    foreach (env.model.filt[i]) if (env.model.filt[i].mac == dmac) return 1;
    return 0;
  endfunction

  // One frame to dmac on a random port, predicted and admitted by the models.
  function void frame_to(bit [47:0] dmac, int len = 0);
    ebt_frame fr;
    if (len == 0) len = int'(env.rng.range(60, 400));
    fr = mk(dmac, len, 32'h0F00_0000 | 32'(n_frames));
    n_frames++;
    if (!filt_hit(fr)) n_miss++;
    foreach (rq[f]) rx_sync(rq[f]);
    void'(send_rx_adm(fr, int'(env.rng.range(0, env.cfg.num_ports - 1))));
  endfunction

  task background();
    while (!stop_bg) begin
      frame_to(mac_of(bg_funcs[env.rng.range(0, bg_funcs.size()-1)]));
      wait_cycles(int'(env.rng.range(100, 400)));
    end
  endtask

  virtual task run();
    int nf;
    int z;
    int cells;
    int k;
    int n_fill;
    bit [63:0] all;
    bit [31:0] v;
    bit [47:0] cam_victim;
    bit [47:0] way_victim;
    nf                = int'(env.cfg.num_func);
    z                 = nf - 1;
    cells             = rxb.cells_total;
    all               = (nf == 64) ? '1 : ((64'h1 << nf) - 1);
    env.axi.wr_min    = 20;
    env.axi.wr_max    = 200;
    env.host.poll_gap = 32;
    env.host.reg_wr(0, R_RXB_POOL_SIZE, 32'(cells / 2));
    rxb.pool_size = cells / 2;
    for (int f = 0; f < nf; f++) begin
      ebt_q_state q;
      env.host.pf_assign(f, f, 1, f, 1, stream_of(f));
      env.host.reg_wr(0, R_RXB_QUOTA, 0);
      env.host.reg_wr(0, R_RXB_POOL, (f == z) ? 0 : 32'(cells / 2));
      rxb.set_func(f, 0, (f == z) ? 0 : cells / 2);
      env.host.msi_setup(f, 0, 1);
      env.host.q_setup(f, 0, 1, 5, 7, 11, 0, 16, 100, q);
      env.host.rx_post(q, 32);
      env.host.rx_doorbell(q);
      rq[f] = q;
    end
    fork
      env.host.poll_loop();
    join_none
    // (1) A unicast entry per function (not the PF) and a frame to each.
    for (int f = 1; f < nf; f++) add(mac_of(f), 64'h1 << f);
    for (int f = 1; f < z; f++) begin
      frame_to(mac_of(f));
      wait_cycles(30);
    end
    wait_done(200000);
    // (2) One set filled, then the CAM, then full.
    n_fill = 0;
    k      = 1;
    while (place(
      spill_mac(k)
    ) >= 0) begin
      add(spill_mac(k), 64'h1 << (1 + (k % 3)));
      n_fill++;
      k++;
    end
    $display("%s: set %0d and the CAM full after %0d more entries", name, set_of(spill_mac(1)),
             n_fill);
    add(spill_mac(k), 64'h2, 1);
    frame_to(spill_mac(1));
    frame_to(spill_mac(k - 1));  // a CAM entry
    frame_to(spill_mac(k - 2));
    frame_to(spill_mac(k));  // refused add: a miss
    wait_done(200000);
    // (3) Deletes and adds under unicast traffic to functions whose entries stay.
    for (int f = 1; f < z; f++) bg_funcs.push_back(f);
    fork
      background();
    join_none
    wait_cycles(1000);
    cam_victim = spill_mac(k - 1);
    way_victim = '0;
    for (int j = 1; j < k; j++)
      if (slot_of_mac[{1'b0, spill_mac(j)}] < hashed) way_victim = spill_mac(j);
    del(cam_victim);
    del(cam_victim, 1);
    del(way_victim);
    frame_to(cam_victim);
    frame_to(way_victim);
    wait_cycles(1000);
    add(spill_mac(k), 64'h8);  // into the freed way
    add(spill_mac(k + 1), 64'h4);  // into the freed CAM slot
    add(spill_mac(k + 2), 64'h2, 1);
    frame_to(spill_mac(k));
    frame_to(spill_mac(k + 1));
    wait_cycles(2000);
    stop_bg = 1;
    wait_done(200000);
    // (4) Replication: broadcast to all, multicast to three and to one; function z has no
    // space, so only its replicas are dropped. The spill entries go first (room for these).
    for (int j = 1; j <= k + 1; j++)
      if (slot_of_mac.exists({1'b0, spill_mac(j)})) del(spill_mac(j));
    add(48'hFF_FF_FF_FF_FF_FF, all);
    add(48'h01_00_5E_00_00_01, 64'hE);
    add(48'h01_00_5E_00_00_02, 64'h4);
    for (int i = 0; i < 3; i++) begin
      frame_to(48'hFF_FF_FF_FF_FF_FF, 200);
      wait_cycles(3000);
      frame_to(48'h01_00_5E_00_00_01);
      wait_cycles(500);
      frame_to(48'h01_00_5E_00_00_02);
      wait_cycles(500);
    end
    wait_done(400000);
    check_rx_drops("after replication", z, '{0});
    if (rxb.cnt(rxb.drops_f, z) == 0)
      $fatal(1, "%s: test error, no replica of %0d refused", name, z);
    // (5) Misses: to the PF's default queue, then dropped.
    for (int i = 0; i < 4; i++) frame_to(48'h02_00_00_BB_00_00 | 48'(i));
    wait_done(200000);
    env.host.pf_set_rx_miss(0);
    for (int i = 0; i < 4; i++) frame_to(48'h02_00_00_BC_00_00 | 48'(i));
    rx_settle();
    wait_done(200000);
    env.host.reg_rd(0, R_FILT_MISSES, v);
    expect_eq("FILT_MISSES", v, n_miss);
    foreach (rq[f]) rx_sync(rq[f]);
    wait_cycles(1000);
    env.host.reg_rd(0, R_RXB_FREE, v);
    expect_eq("RXB_FREE at the end", v[15:0], cells);
    $display(
      "%s: %0d frames, %0d misses, %0d replicas refused for function %0d; %0d values checked",
      name, n_frames, n_miss, rxb.cnt(rxb.drops_f, z), z, n_checks);
    finish();
  endtask
endclass
