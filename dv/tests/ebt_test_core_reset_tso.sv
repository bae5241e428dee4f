// ebt_test_core_reset_tso: a core reset alone during a large send (integration page,
// "Resets", "Core reset alone"; interface page, "Large sends (TSO)"). reset_traffic's
// traffic runs (function 1: random packets from four TX queues over every port, random
// frames received on every port) beside function 2's 64 KB IPv4 TCP send (65,536 bytes at
// MSS 1460, 45 segments) from a queue of port 0. Once a random number of its segments have
// left, core_rst_n goes low for 2 to 40 cycles with every port_rst_n high, at one of three
// moments on port 0's wire (+moment=mid|header|boundary, else by seed: 1 mid, 2 header,
// 3 boundary, 4 mid, ...): mid, the MAC inside a segment of the send with at least two
// beats taken and at least eight to come; header, the MAC has taken the first beat of a
// segment (its header's start) and no other; boundary, the MAC has just taken a segment's
// last beat and is inside no frame. The moment must be reached, and at mid and header the
// segment must be ended by a closing beat with tuser. The send's segments seen must be its
// first ones in order, and none may end after the reset: a segment is at least 20 beats
// long, and at these moments its last beat cannot be offered before the port sees the
// reset. The recheck is told that the send shows exactly the segments seen. After the
// release function 1's registers read their reset values, the block is set up again, and a
// new large send (IPv6 TCP with an extension header, 65,000 payload bytes at MSS 1400 with
// VLAN insertion, 47 segments, a short last one) and a second burst of plain traffic both
// ways pass every check. Plusargs: +pkts=N (second burst, default 150), +moment=.
class ebt_test_core_reset_tso extends ebt_test_core_reset_base;
  typedef enum int {
    MOMENT_MID      = 0,
    MOMENT_HEADER   = 1,
    MOMENT_BOUNDARY = 2
  } moment_e;
  localparam int WAIT_LIMIT = 400000;  // core cycles to reach a step of the send
  ebt_q_state tsoq;

  function new(ebt_env e);
    super.new(e, "core_reset_tso");
  endfunction

  // Function 2: one TX queue on port 0, MSI vector 0.
  task setup_send_fn();
    env.host.pf_assign(2, 2 + NQ, 1, 2 + NQ, 1, stream_of(2));
    env.host.msi_setup(2, 0);
    env.host.q_setup(2, 0, 0, 6, 6, 0, 0, 1, 4, tsoq);
  endtask

  // A large send on function 2's queue: TCP with CWR, PSH and FIN in the template (so the
  // per-segment flag rules show), its own addresses and ports; returns the model's segments.
  task post_send(bit v6, int payload, int mss, bit vlan, bit [31:0] src, string nm,
                 output ebt_frame segs[$], output int send_id);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    ebt_pkg::ebt_tx_desc_t d0;
    b.v6        = v6;
    b.v6_ext    = v6 ? 1 : 0;
    b.tcp_flags = 8'h80 | 8'h10 | 8'h08 | 8'h01;
    b.src4      = src;
    b.dst4      = 32'h0A05_0007;
    b.sport     = 16'(env.rng.next32());
    b.dport     = 16'(env.rng.next32());
    b.seq       = env.rng.next32();
    b.ip_id     = 16'(env.rng.next32());
    ebt_tso_pkt::make(b, payload, mss, env.rng, pkt, d0);
    d0.vlan_ins = vlan;
    d0.vlan_tci = 16'h2345;
    env.host.tx_post(tsoq, pkt, d0, 3, nm);
    segs    = env.sb.last_tx(tsoq.abs_q).frames;
    send_id = env.host.last_send_id;
    env.host.tx_doorbell(tsoq);
    $display("%s: large send '%s' posted: %0d bytes, MSS %0d, %0d segments", name, nm, pkt.size(),
             mss, segs.size());
  endtask

  // Wait at falling core clock edges for the moment on port 0's wire.
  task wait_moment(moment_e mode, ebt_send_watch w);
    int target;
    int target_seg;
    int last_seen;
    int t;
    int bb;
    bb         = int'(env.cfg.beat_bytes);
    target_seg = -1;
    target     = 0;
    last_seen  = w.n_seen;
    t          = 0;
    forever begin
      ebt_frame c;
      @(negedge env.rst.clk);
      if (++t > WAIT_LIMIT || w.n_seen >= w.segs.size() - 1)
        $fatal(
          1,
          "%s: the send has %0d of %0d segments out and the moment never came",
          name,
          w.n_seen,
          w.segs.size()
        );
      c = env.mac_tx[0].cur;
      case (mode)
        MOMENT_MID:
        if (w.in_segment(c)) begin
          if (target_seg != w.n_seen) begin
            target_seg = w.n_seen;
            target = bb * int'(env.rng.range(2, (w.segs[w.n_seen].data.size() + bb - 1) / bb - 9));
          end
          if (c.data.size() >= target) return;
        end
        MOMENT_HEADER: if (w.in_segment(c) && c.data.size() == bb) return;
        default: if (w.n_seen != last_seen && c == null) return;
      endcase
      last_seen = w.n_seen;
    end
  endtask

  virtual task run();
    int npk;
    int seed;
    int t;
    int m;
    int old_id;
    int new_id;  // the new send's id in the sends file (shown whole: its default)
    int k_min;
    int cut_seg;
    string ms;
    string where;
    moment_e mode;
    ebt_frame segs[$];
    ebt_send_watch w;
    if (!$value$plusargs("pkts=%d", npk)) npk = 150;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("moment=%s", ms)) ms = "";
    case (ms)
      "mid":      mode = MOMENT_MID;
      "header":   mode = MOMENT_HEADER;
      "boundary": mode = MOMENT_BOUNDARY;
      "":         mode = moment_e'((seed - 1) % 3);
      default:    $fatal(1, "%s: +moment=%s is not mid, header or boundary", name, ms);
    endcase
    ms = (mode == MOMENT_MID) ? "mid" : ((mode == MOMENT_HEADER) ? "header" : "boundary");
    env.axi.interleave = 1;
    env.axi.ooo = 1;
    env.axi.wr_max = 300;
    env.mac_tx[0].pace = ebt_mac_tx_mon::PACE_LINE;
    env.mac_tx[1].pace = ebt_mac_tx_mon::PACE_STALL;
    // First setup: more plain work than fits before the reset, and the send beside it.
    setup();
    setup_send_fn();
    start_traffic(1000, 1000, 0);
    post_send(0, 65536 - 54, 1460, 0, 32'h0A05_0001, "old64k", segs, old_id);
    if (segs.size() != 45)
      $fatal(1, "%s: the model cuts the 64 KB send into %0d segments, not 45", name, segs.size());
    w = new("old64k", 0, segs);
    env.mac_tx[0].add_sink(w);
    // Registers away from their reset values, once some plain packets have completed.
    t = 0;
    while (env.sb.n_tx_cmpl < 8 || w.n_seen < 1) begin
      wait_cycles(10);
      if (++t > WAIT_LIMIT / 10) $fatal(1, "%s: no segment or completions before the reset", name);
    end
    wait_cycles(200);
    check_regs(1, 0);
    k_min = int'(env.rng.range(1, segs.size() - 12));
    t     = 0;
    while (w.n_seen < k_min) begin
      wait_cycles(1);
      if (++t > WAIT_LIMIT) $fatal(1, "%s: segment %0d never left", name, k_min);
    end
    wait_moment(mode, w);
    cut_seg = w.n_seen;
    where   = "between frames";
    if (env.mac_tx[0].in_frame())
      where = $sformatf(
        "inside segment %0d after %0d bytes", cut_seg, env.mac_tx[0].cur.data.size()
      );
    $display("%s: moment %s: %0d of the send's %0d segments seen, port 0's MAC %s", name, ms,
             w.n_seen, segs.size(), where);
    if (env.sb.n_errors != 0) $fatal(1, "%s: %0d scoreboard errors", name, env.sb.n_errors);
    w.armed = 1;
    core_reset_now(int'(env.rng.range(2, 40)));
    // The case happened: mid and header cut a segment of the send with a closing beat, a
    // boundary came between frames.
    if (mode == MOMENT_BOUNDARY ? tx_mid_at_reset[0] : !tx_mid_at_reset[0])
      $fatal(
        1,
        "%s: moment %s, but port 0's MAC inside a frame at the reset: %0d",
        name,
        ms,
        tx_mid_at_reset[0]
      );
    if (mode != MOMENT_BOUNDARY && aborted_at_reset[0] != 1)
      $fatal(
        1,
        "%s: segment %0d cut at the reset after %0d bytes ended without tuser",
        name,
        cut_seg,
        bytes_at_reset[0]
      );
    // Set up again from the reset state.
    begin
      longint unsigned tx0;
      longint unsigned rx0;
      longint unsigned old_rx0;
      ebt_frame nsegs[$];
      tx0     = env.sb.n_tx_cmpl;
      rx0     = env.sb.n_rx_cmpl;
      old_rx0 = env.sb.n_old_rx;
      check_regs(1, 1);
      setup();
      setup_send_fn();
      // Frames in flight at the reset (old ones dropped before the setup, say) are not
      // predicted by the drop counters.
      env.sb.cnt.drops_unknown  = 1;
      env.sb.cnt.nodest_unknown = 1;
      start_traffic(npk, npk, 100000);
      post_send(1, 65000, 1400, 1, 32'h0A05_0002, "new64k", nsegs, new_id);
      if (nsegs.size() != 47)
        $fatal(1, "%s: the model cuts the new send into %0d segments, not 47", name, nsegs.size());
      while (n_done < 2) wait_cycles(50);
      wait_done();
      wait_cycles(500);
      m = 0;
      for (int v = 0; v < 2 * NQ; v++) m += env.host.msi_total(1, v);
      m += env.host.msi_total(2, 0);
      $display("%s: after the reset %0d TX and %0d RX completions checked, %0d MSIs", name,
               env.sb.n_tx_cmpl - tx0, env.sb.n_rx_cmpl - rx0, m);
      $display("%s: send %0d: %0d of %0d segments on the wire, all before the reset; send %0d %s",
               name, old_id, w.n_seen, segs.size(), new_id, "whole after it");
      if (env.sb.n_tx_cmpl - tx0 != longint'(npk) + 1 ||
          env.sb.n_rx_cmpl - rx0 - (env.sb.n_old_rx - old_rx0) != longint'(npk))
        $fatal(1, "%s: expected %0d TX and %0d RX completions after the reset", name, npk + 1, npk);
      if (m == 0) $fatal(1, "%s: no MSI after the reset", name);
    end
    if (w.n_bad != 0 || w.n_after != 0)
      $fatal(
        1,
        "%s: old send: %0d segments out of order, %0d seen after the reset",
        name,
        w.n_bad,
        w.n_after
      );
    if (w.n_seen != cut_seg || w.n_seen == 0 || w.n_seen >= segs.size())
      $fatal(
        1,
        "%s: old send: %0d segments seen, %0d at the reset (of %0d)",
        name,
        w.n_seen,
        cut_seg,
        segs.size()
      );
    env.host.sends_expect(old_id, $sformatf("prefix:%0d", w.n_seen));
    for (int p = 0; p < int'(env.cfg.num_ports); p++)
      if (env.mac_tx[p].in_frame())
        $fatal(
          1,
          "%s: port %0d's MAC is left inside a frame of %0d bytes",
          name,
          p,
          env.mac_tx[p].cur.data.size()
        );
    finish();
  endtask
endclass
