// ebt_test_tx_tso_wait: wait of small packets behind continuous large sends on one port.
// Memory answers reads after 500 and writes after 200 core cycles; the MAC of port 0 runs at
// line rate. Function 1 sends 64 KB IPv4 TCP sends (54-byte header, MSS 1460, 45 segments)
// from two queues of port 0, each queue kept three sends ahead; function 2 sends 60-byte
// packets (64 bytes on the wire with FCS) from one queue of port 0, one at a time: the next
// one is posted a random time after the previous one's first beat. Both functions have the
// reset weight (2,048 bytes). The latency of a small packet is its doorbell (AXI4-Lite write
// with address and data in) to its frame's first beat at the MAC, the frame found by its
// content (the model's prediction). Its wait is the latency under the sends less the
// largest of several idle-port latencies. The longest wait must be at most
// tx_jobs_port + 2 segment times (scheduler page, "Other traffic behind large sends"), and
// function 1's wire bytes over the measurement must be at least 98% of the line rate, so
// the sends really kept the port full. Every segment, frame and completion against the
// model; the Python recheck of the capture and the send file runs after the test.
class ebt_test_tx_tso_wait extends ebt_test_base;
  localparam int FnA = 1;  // the large sends
  localparam int FnB = 2;  // the small packets
  localparam int Mss = 1460;
  localparam int HdrBytes = 54;
  localparam int SendBytes = 65536;
  localparam int SendSegs = 45;
  localparam int SmallBytes = 60;
  localparam int WireOverhead = 8 + 4 + 12;  // preamble, FCS, inter-frame gap
  localparam real BusyMin = 0.98;

  ebt_rate_meter meter;
  ebt_frame_clock fclk;
  ebt_q_state qa[2];
  ebt_q_state qb;
  bit feed_on = 0;
  int n_sends = 0;
  int n_small = 0;
  int ahead = 3;  // sends posted and not completed, per queue of function 1

  function new(ebt_env e);
    super.new(e, "tx_tso_wait");
  endfunction

  function int pending_sends(ebt_q_state q);
    if (!env.sb.txc_exp.exists(q.abs_q)) return 0;
    return env.sb.txc_exp[q.abs_q].size();
  endfunction

  // One 64 KB send on q: a flow of its own (source port), random payload, 2 to 4 buffers.
  task post_send(ebt_q_state q);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    ebt_pkg::ebt_tx_desc_t d0;
    ebt_tx_expect e;
    b.src4      = 32'h0A0D_0000 | (32'(FnA) << 8) | 32'(q.rel);
    b.sport     = 16'h2000 + 16'(n_sends);
    b.dport     = 16'h5000 + 16'(q.rel);
    b.ip_id     = 16'(env.rng.next32());
    b.seq       = env.rng.next32();
    b.tcp_flags = 8'h18;
    ebt_tso_pkt::make(b, SendBytes - HdrBytes, Mss, env.rng, pkt, d0);
    if (pkt.size() != SendBytes || int'(d0.hdr_len) != HdrBytes)
      $fatal(1, "%s: send built as %0d bytes, header %0d", name, pkt.size(), d0.hdr_len);
    env.host.tx_post(q, pkt, d0, int'(env.rng.range(2, 4)), $sformatf("send%0d", n_sends));
    e = env.sb.last_tx(q.abs_q);
    if (e.status != int'(ebt_pkg::TXS_OK) || e.frames.size() != SendSegs)
      $fatal(
        1,
        "%s: model gives status %0d and %0d segments for a 64 KB send",
        name,
        e.status,
        e.frames.size()
      );
    n_sends++;
  endtask

  // Keeps each queue of function 1 `ahead` sends deep while feed_on is set.
  task feed_loop();
    while (feed_on) begin
      foreach (qa[i]) begin
        int n;
        n = 0;
        while (feed_on && pending_sends(
          qa[i]
        ) < ahead) begin
          post_send(qa[i]);
          n++;
        end
        if (n > 0) env.host.tx_doorbell(qa[i]);
      end
      wait_cycles(16);
    end
  endtask

  // One small packet of function 2: posted, its frame awaited at the MAC; returns the
  // doorbell-to-first-beat latency and the doorbell cycle.
  task small_latency(output longint lat, output longint db);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    byte unsigned pay[$];
    ebt_pkg::ebt_tx_desc_t d0;
    ebt_tx_expect e;
    b.udp   = 1;
    b.src4  = 32'h0A0D_0000 | (32'(FnB) << 8);
    b.sport = 16'h3000 + 16'(n_small);
    b.dport = 16'd9;
    for (int i = 0; i < SmallBytes - 42; i++) pay.push_back(8'(i + n_small));
    b.build(pkt, pay, env.rng);
    if (pkt.size() != SmallBytes) $fatal(1, "%s: small packet is %0d bytes", name, pkt.size());
    d0 = '0;
    env.host.tx_post(qb, pkt, d0, 1, $sformatf("small%0d", n_small));
    e = env.sb.last_tx(qb.abs_q);
    if (e.status != int'(ebt_pkg::TXS_OK) || e.frames.size() != 1)
      $fatal(
        1,
        "%s: model gives status %0d, %0d frames for a small packet",
        name,
        e.status,
        e.frames.size()
      );
    fclk.expect_frame(e.frames[0].data);
    env.host.tx_doorbell(qb);
    db = longint'(env.axil.last_wr_cycle);
    while (fclk.waiting && longint'(g_cycle) - db < 100000) wait_cycles(1);
    if (fclk.waiting)
      $fatal(
        1, "%s: small packet %0d not at the MAC 100,000 cycles after its doorbell", name, n_small
      );
    lat = fclk.seen_first - db;
    n_small++;
  endtask

  virtual task run();
    int n_idle;
    int n_load;
    int gap_hi;
    int jobs;
    longint idle_max;
    longint idle_min;
    longint w_max;
    longint w_sum;
    int w_at;
    int w_ahead;
    longint w_gap;
    real bpc;
    real seg_t;
    real bound;
    real busy;
    longint unsigned a_wire;
    jobs  = int'(ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(env.cfg.cfg_sel)).tx_jobs_port);
    // Line bytes per core cycle (25 Dual, 6.25 Compact); a segment time is the wire time of
    // one full segment: 1,460 + 54 bytes, FCS, preamble and gap.
    bpc   = real'(env.cfg.line_gbps) * env.cfg.core_period_ns / 8.0;
    seg_t = real'(Mss + HdrBytes + WireOverhead) / bpc;
    bound = real'(jobs + 2) * seg_t;
    if (!$value$plusargs("small_pkts=%d", n_load)) n_load = 100;
    if (!$value$plusargs("idle_pkts=%d", n_idle)) n_idle = 8;
    gap_hi = int'(32.0 * seg_t);
    env.axi.set_fixed_latency(500, 200);
    env.axi.interleave = 0;
    env.mac_tx[0].pace = ebt_mac_tx_mon::PACE_LINE;
    meter              = new();
    fclk               = new(0);
    env.mac_tx[0].add_sink(meter);
    env.mac_tx[0].add_sink(fclk);
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(FnA, 1, 2, 1, 1, stream_of(FnA));
    env.host.pf_assign(FnB, 3, 1, 2, 1, stream_of(FnB));
    env.host.msi_setup(FnA, 0);
    env.host.msi_setup(FnB, 0);
    for (int r = 0; r < 2; r++) env.host.q_setup(FnA, r, 0, 6, 6, 0, 0, 1, 0, qa[r]);
    env.host.q_setup(FnB, 0, 0, 6, 6, 0, 0, 1, 0, qb);
    fork
      env.host.poll_loop();
    join_none
    wait_cycles(200);
    // Idle port: the largest of n_idle latencies, each after the block has gone quiet.
    idle_max = 0;
    idle_min = 64'h7FFF_FFFF_FFFF_FFFF;
    for (int k = 0; k < n_idle; k++) begin
      longint lat;
      longint db;
      wait_done(100000);
      wait_cycles(1000);
      small_latency(lat, db);
      if (lat > idle_max) idle_max = lat;
      if (lat < idle_min) idle_min = lat;
    end
    $display("%s: idle latency of a 60-byte packet, doorbell to first beat: %0d to %0d cycles %s",
             name, idle_min, idle_max, $sformatf("over %0d packets", n_idle));
    // Under the large sends: the port full before the first small packet.
    wait_done(100000);
    feed_on = 1;
    fork
      feed_loop();
    join_none
    while (env.mac_tx[0].n_frames < longint'(n_idle) + longint'(2 * SendSegs)) wait_cycles(50);
    meter.start();
    w_max   = -1;
    w_sum   = 0;
    w_at    = -1;
    w_ahead = 0;
    w_gap   = 0;
    for (int k = 0; k < n_load; k++) begin
      longint lat;
      longint db;
      longint w;
      wait_cycles(int'(env.rng.range(1, gap_hi)));
      foreach (qa[i])
      if (pending_sends(qa[i]) < 2)
        $fatal(
          1,
          "%s: queue %0d has %0d sends open at small packet %0d (the feed fell behind)",
          name,
          qa[i].abs_q,
          pending_sends(
            qa[i]
          ),
          k
        );
      small_latency(lat, db);
      w = lat - idle_max;
      w_sum += w;
      if (w > w_max) begin
        w_max = w;
        w_at  = k;
        fclk.between(db, fclk.seen_first, w_ahead, w_gap);
      end
    end
    meter.stop();
    a_wire  = meter.get(0, FnA) + longint'(WireOverhead) * meter.get_frames(0, FnA);
    busy    = real'(a_wire) / (real'(meter.t1 - meter.t0) * bpc);
    feed_on = 0;
    $display("%s: segment time %0.2f core cycles; bound %0d segment times = %0.1f cycles", name,
             seg_t, jobs + 2, bound);
    $display("%s: longest wait %0d cycles = %0.2f segment times (bound %0d), small packet %0d",
             name, w_max, real'(w_max) / seg_t, jobs + 2, w_at);
    $display("%s: mean wait %0.1f cycles = %0.2f segment times over %0d packets", name,
             real'(w_sum) / real'(n_load), real'(w_sum) / real'(n_load) / seg_t, n_load);
    $display("%s: longest wait: %0d frames of other queues started between its doorbell %s %0d",
             name, w_ahead, "and its first beat; longest idle gap at the MAC there", w_gap);
    $display("%s: function %0d wire bytes %0.2f%% of %0d Gb/s over %0d cycles (%0d segments), %s",
             name, FnA, 100.0 * busy, env.cfg.line_gbps, meter.t1 - meter.t0, meter.get_frames(
             0, FnA), $sformatf("bound %0.0f%%", 100.0 * BusyMin));
    $display("%s: %0d large sends posted, %0d small packets", name, n_sends, n_small);
    wait_done(1000000);
    if (busy < BusyMin)
      $fatal(
        1,
        "%s: the sends kept the port only %0.2f%% busy (< %0.0f%%)",
        name,
        100.0 * busy,
        100.0 * BusyMin
      );
    if (real'(w_max) > bound)
      $fatal(
        1,
        "%s: longest wait %0d cycles (%0.2f segment times) over the bound of %0d",
        name,
        w_max,
        real'(w_max) / seg_t,
        jobs + 2
      );
    finish();
  endtask
endclass
