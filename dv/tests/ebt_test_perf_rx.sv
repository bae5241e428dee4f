// ebt_test_perf_rx: receive throughput. UDP/IPv4 frames of 128 bytes on the wire (124 before
// the MAC's FCS; Compact: 320 before the FCS, the architecture's limit) with random addresses
// and ports, at the line rate on every port, to the MAC addresses of 16 functions (Compact:
// 1), each with 4 RX queues behind RSS (random key, indirection table over its 4 queues): 64
// queues on Dual. Rings of 128 descriptors, 256-byte buffers, completion rings of 256
// entries, moderation count 32 and timer 8 ticks on every queue, vectors masked; reads
// answered after 500 core cycles, writes 200 cycles after their last W beat, in order. The
// driver polls every 128 cycles, posts the used buffers back and writes CQDB with the arm bit
// for each queue that had completions (on a queue still armed the bit does nothing, so the
// queues re-armed are those that fired). Measures the offer at the MACs (first beat of the
// first frame to the last beat of the last, per port) and fails if any port offered less
// than the line rate; counts the frames that never arrive ("drops in N frames") and reads
// every port's RX FIFO drop counter; any drop of either kind fails. Prints the moderation,
// the offer, the completions per core cycle, the writes while offering (completion-ring
// writes and their entries, MSI writes, payload writes, W beats a cycle of each) and the rate
// delivered. +frames=N sets N (default 100000, the requirement's figure). +rx_frame_len=L and
// +rx_buf_log2=B set the length before the FCS and the RX buffer size 2^B. +mod_count=C and
// +mod_timer=T set every queue's moderation count and timer in ticks (default 32 and 8; a
// timer of 0 is no timer).
class ebt_test_perf_rx extends ebt_test_base;
  localparam int QPerFn = 4;  // RX queues of each function
  localparam int MaxFn = 16;  // functions receiving
  localparam int RingLog2 = 7;  // 128 descriptors
  localparam int CqLog2 = 8;  // 256 completions
  localparam int ModCount = 32;
  localparam int ModTimer = 8;  // ticks of 256 core cycles
  localparam int PollGap = 128;  // core cycles between driver sweeps
  localparam int TickCycles = 256;

  function new(ebt_env e, string n = "perf_rx");
    super.new(e, n);
  endfunction

  // Frame length before the MAC's FCS when +rx_frame_len is not given.
  virtual function int default_frame_len();
    return (env.cfg.cfg_sel == 0) ? 124 : 320;
  endfunction

  // Frames per second at the line rate for frames of flen bytes (FCS, preamble and gap added).
  function real line_fps(int flen);
    return real'(env.cfg.line_gbps) * 1.0e9 / (8.0 * real'(flen + 4 + 8 + 12));
  endfunction

  // Functions receiving: 16 with 4 queues each where the configuration has them.
  function int num_rx_fn();
    int n;
    n = MaxFn;
    if (n > int'(env.cfg.num_func) - 1) n = int'(env.cfg.num_func) - 1;
    if (n > (int'(env.cfg.num_rxq) - 1) / QPerFn) n = (int'(env.cfg.num_rxq) - 1) / QPerFn;
    return n;
  endfunction

  virtual task run();
    ebt_q_state qs[$];
    ebt_frame first_f[2];
    ebt_frame last_f[2];
    int n;
    int nfn;
    int flen;
    int buf_log2;
    int mod_count;
    int mod_timer;
    int sent;
    int drops;
    int n_port[2];
    longint unsigned t0;
    longint unsigned t1;
    longint unsigned t_mid;
    longint unsigned c0;
    longint unsigned c_mid;
    longint unsigned c1;
    longint unsigned fifo_drops;
    longint unsigned fn_drops;
    bit [31:0] lo;
    bit [31:0] hi;
    ebt_wr_meter wm;
    longint w0[7];
    longint w1[7];
    real wcyc;
    real offer_port[2];
    real offer_cyc;
    real need_cyc;
    real offered;
    bit short_offer;
    if (!$value$plusargs("frames=%d", n)) n = 100000;
    if (!$value$plusargs("mod_count=%d", mod_count)) mod_count = ModCount;
    if (!$value$plusargs("mod_timer=%d", mod_timer)) mod_timer = ModTimer;
    wm = new();
    env.axi.add_listener(wm);
    env.axi.set_fixed_latency(500, 200);
    env.sb.allow_drops = 1;
    env.host.poll_gap  = PollGap;
    env.host.cq_arm    = 1;
    nfn                = num_rx_fn();
    flen               = default_frame_len();
    buf_log2           = 8;
    void'($value$plusargs("rx_frame_len=%d", flen));
    void'($value$plusargs("rx_buf_log2=%d", buf_log2));
    if (nfn < 1) $fatal(1, "%s: the configuration has no room for %0d RX queues", name, QPerFn);
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    for (int f = 1; f <= nfn; f++)
      env.host.pf_assign(f, f, 1, 1 + QPerFn * (f - 1), QPerFn, stream_of(f));
    begin
      int fl[$];
      for (int f = 1; f <= nfn; f++) fl.push_back(f);
      rx_buffer_split(fl);
    end
    env.host.pf_set_rx_miss(0);
    for (int f = 1; f <= nfn; f++) begin
      env.host.pf_set_defq(f, 0);
      env.host.pf_filter_add(48'h02_00_00_00_00_00 + 48'(f), 0, 0, 64'h1 << f);
      env.host.msi_setup(f, 0, 1);
      wm.add_msi(ebt_host_drv::msi_addr(f, 0));
      for (int q = 0; q < QPerFn; q++) begin
        ebt_q_state s;
        env.host.q_setup(f, q, 1, RingLog2, CqLog2, buf_log2, 0, mod_count, mod_timer, s);
        wm.add_ring(s.cq_base, 16 << s.cq_log2);
        qs.push_back(s);
      end
      rss_spread(f, QPerFn);
    end
    foreach (qs[i]) begin
      env.host.rx_post(qs[i], 1 << qs[i].ring_log2);
      env.host.rx_doorbell(qs[i]);
    end
    $display("%s: moderation count %0d and timer %0d ticks (%0d cycles) on every queue; %0d %s",
             name, mod_count, mod_timer, mod_timer * TickCycles, nfn,
             $sformatf("functions x %0d RX queues = %0d queues, driver poll every %0d cycles",
                       QPerFn, nfn * QPerFn, PollGap));
    fork
      env.host.poll_loop();
    join_none
    sent   = 0;
    n_port = '{0, 0};
    t0     = g_cycle;
    c0     = env.sb.n_rx_cmpl;
    wm.snapshot(w0);
    t_mid = 0;
    c_mid = 0;
    while (sent < n) begin
      for (int p = 0; p < int'(env.cfg.num_ports) && sent < n; p++) begin
        if (env.mac_rx[p].q.size() < 16) begin
          ebt_pkt_build b = new();
          byte unsigned d[$];
          byte unsigned pay[$];
          ebt_frame f = new();
          b.udp   = 1;
          b.dmac  = 48'h02_00_00_00_00_00 + 48'(env.rng.range(1, nfn));
          b.sport = 16'(env.rng.next32());
          b.dport = 16'(env.rng.next32());
          b.src4  = env.rng.next32();
          b.dst4  = env.rng.next32();
          for (int k = 0; k < flen - 42; k++) pay.push_back(8'(k + sent));
          pay[0] = 8'(sent >> 16);
          pay[1] = 8'(sent >> 8);
          pay[2] = 8'(sent);
          b.build(d, pay, env.rng);
          f.data = d;
          f.name = $sformatf("f%0d", sent);
          send_rx(f, p);
          if (n_port[p] == 0) first_f[p] = f;
          last_f[p] = f;
          n_port[p]++;
          sent++;
          if (sent == n / 2) begin
            t_mid = g_cycle;
            c_mid = env.sb.n_rx_cmpl;
          end
        end
      end
      wait_cycles(1);
    end
    // The rate is measured to the last frame's last beat at the MAC.
    for (int p = 0; p < int'(env.cfg.num_ports); p++) while (!env.mac_rx[p].idle()) wait_cycles(1);
    t1 = g_cycle;
    c1 = env.sb.n_rx_cmpl;
    wm.snapshot(w1);
    wait_quiet(20000, drops);
    drops += int'(env.sb.n_rx_dropped);
    // The offer as the MACs made it: frames per core cycle from the first beat of each port's
    // first frame to the last beat of its last frame.
    offer_cyc   = 0.0;
    short_offer = 0;
    need_cyc    = line_fps(flen) * env.cfg.core_period_ns * 1.0e-9;
    for (int p = 0; p < int'(env.cfg.num_ports); p++) begin
      offer_port[p] = real'(n_port[p]) / real'(last_f[p].last_cycle - first_f[p].first_cycle);
      offer_cyc += offer_port[p];
      if (offer_port[p] < need_cyc) short_offer = 1;
      $display("%s: port %0d offered %0d frames in %0d core cycles: %0.5f frames a cycle %s", name,
               p, n_port[p], last_f[p].last_cycle - first_f[p].first_cycle, offer_port[p],
               $sformatf("(line rate %0.5f)", need_cyc));
    end
    offered = offer_cyc / real'(env.cfg.num_ports) / (env.cfg.core_period_ns * 1.0e-9);
    $display("%s: %0d frames of %0d bytes before the FCS (%0d on the wire, %0d-byte buffers) %s",
             name, n, flen, flen + 4, 1 << buf_log2, $sformatf(
                                                       "sent in %0d core cycles (%0d per port)",
                                                       t1 - t0, n / int'(env.cfg.num_ports)));
    $display("%s: offered %0.5f frames a core cycle on all ports (line rate %0.5f), %s", name,
             offer_cyc, need_cyc * real'(env.cfg.num_ports),
             $sformatf("%0.2f M frames/s per port (%0.2f%% of %0.2f M at %0d Gb/s)",
                       offered * 1.0e-6, 100.0 * offered / line_fps(flen), line_fps(flen) * 1.0e-6,
                       env.cfg.line_gbps));
    $display("%s: completions consumed %0.3f a core cycle while offering, %0.3f in its %s", name,
             real'(c1 - c0) / real'(t1 - t0), real'(c1 - c_mid) / real'(t1 - t_mid), "second half");
    wcyc = real'(t1 - t0);
    $display("%s: while offering: %0d completion writes of %0d entries (%0.3f entries a %s", name,
             w1[0] - w0[0], w1[1] - w0[1],
             real'(w1[1] - w0[1]) / real'((w1[0] > w0[0]) ? w1[0] - w0[0] : 1),
             $sformatf("write), %0d MSI writes, %0d payload writes", w1[3] - w0[3], w1[5] - w0[5]));
    $display("%s: W beats a core cycle while offering: payload %0.3f, completion %0.3f, %s", name,
             real'(w1[6] - w0[6]) / wcyc, real'(w1[2] - w0[2]) / wcyc,
             $sformatf("MSI %0.3f, all %0.3f", real'(w1[4] - w0[4]) / wcyc,
                       real'(w1[6] - w0[6] + w1[2] - w0[2] + w1[4] - w0[4]) / wcyc));
    $display("%s: delivered %0.2f M frames/s per port (%0.2f%% of the line)", name,
             offered * real'(n - drops) / real'(n) * 1.0e-6,
             100.0 * offered * real'(n - drops) / real'(n) / line_fps(flen));
    $display("%s: %0d drops in %0d frames (moderation count %0d, timer %0d ticks, %0d queues)",
             name, drops, n, mod_count, mod_timer, nfn * QPerFn);
    port_fifo_drops(fifo_drops);
    fn_drops = 0;
    for (int f = 1; f <= nfn; f++) begin
      env.host.reg_rd(f, int'(ebt_regmap_pkg::REG_STATS_FN_RX_DROPS_LO), lo);
      env.host.reg_rd(f, int'(ebt_regmap_pkg::REG_STATS_FN_RX_DROPS_HI), hi);
      fn_drops += {hi, lo};
    end
    $display("%s: %0d RX FIFO drops on all ports, %0d RX drops of functions 1 to %0d %s", name,
             fifo_drops, fn_drops, nfn, "(STATS_FN_RX_DROPS)");
    if (short_offer)
      $fatal(
        1,
        "%s: the MACs offered %0.5f frames a core cycle, less than the line rate %0.5f",
        name,
        offer_cyc,
        need_cyc * real'(env.cfg.num_ports)
      );
    if (drops != 0 || fifo_drops != 0) begin
      $fatal(1, "%s: %0d of %0d frames were not delivered, %0d dropped by the port RX FIFOs", name,
             drops, n, fifo_drops);
    end
    finish();
  endtask
endclass
