// ebt_test_tx_tso_rand: random large sends. Functions 1 to 3, two TX queues each (one per
// port on Dual), with the source check on for functions 1 and 2. Sends of 1 byte to 64 KB
// of payload over IPv4 (options) and IPv6 (extension headers), TCP options, random MSS
// (odd values, 64 to the largest the frame allows), final segments down to one byte, random
// template flags, identification and sequence number (wrapping), 1 to 16 unaligned buffers,
// VLAN insertion and tags in the packet, interleaved with plain packets; every TSO_BAD case
// (MSS, header length limits, no payload, over 262,143 bytes, UDP, IPv4 and IPv6 fragments,
// not IP, header length not the TCP end, header past the window) on one queue, sends
// denied by the source check on another, and on two queues a payload read error inside a
// middle segment (status 1, the earlier segments sent, the queue stops, the others go on).
// Memory with random latency, out-of-order and interleaved data; MAC back-pressure on
// port 0. Every segment against the model, rechecked in Python from the capture and the
// send file; at the end the TX queue counters against the model.
class ebt_test_tx_tso_rand extends ebt_test_base;
  localparam bit [47:0] MacA = 48'h02_00_00_00_10_01;
  localparam int NumBad = 14;
  int n_flow = 0;
  ebt_q_state qs[$];  // function f (1..3), queue rel r at qs[2 * (f - 1) + r]
  bit stopped[int];  // abs queue -> no more posts (a read error was planted)

  function new(ebt_env e);
    super.new(e, "tx_tso_rand");
  endfunction

  // Header builder of a large send with a flow of its own.
  function ebt_pkt_build new_hdr();
    ebt_pkt_build b = new();
    ebt_rng r;
    r               = env.rng;
    b.v6            = r.chance(40);
    b.v6_ext        = (b.v6 && r.chance(40)) ? int'(r.range(1, 2)) : 0;
    b.ip_opt_words  = (!b.v6 && r.chance(30)) ? int'(r.range(1, 10)) : 0;
    b.tcp_opt_words = r.chance(50) ? int'(r.range(1, 10)) : 0;
    b.nvlan         = r.chance(15) ? 1 : 0;
    b.tci[0]        = 16'h0123;
    b.src4          = 32'h0A0B_0000 | 32'(n_flow);
    b.sport         = 16'h4000 + 16'(n_flow);
    b.dport         = 16'hE000 + 16'(n_flow);
    b.ip_id         = 16'(r.next32());
    b.seq           = r.chance(20) ? (32'hFFFF_FFFF - r.range(0, 20000)) : r.next32();
    b.tcp_flags     = 8'(r.next32());
    b.smac          = MacA;
    n_flow++;
    return b;
  endfunction

  static function int hdr_bytes(ebt_pkt_build b);
    return 14 + 4 * b.nvlan + (b.v6 ? 40 + 8 * b.v6_ext : 20 + 4 * b.ip_opt_words) + 20 +
        4 * b.tcp_opt_words;
  endfunction

  // Fewer TCP options until the header (with an inserted tag) fits the header window.
  function void fit_window(ebt_pkt_build b, bit vins);
    while (hdr_bytes(b) + (vins ? 4 : 0) > ebt_tx_seg::win_bytes(env.cfg) &&
           b.tcp_opt_words > 0) b.tcp_opt_words--;
  endfunction

  // Grow the first IPv6 extension header (hop-by-hop, built 8 bytes long) by 8 * n zero
  // bytes (Pad1 options); lengths follow.
  static function void grow_ext(ref byte unsigned pkt[$], input int l3, int n);
    for (int i = 0; i < 8 * n; i++) pkt.insert(l3 + 48, 8'h00);
    pkt[l3+41] = 8'(n);
    ebt_csum::put16(pkt, l3 + 4, ebt_csum::get16(pkt, l3 + 4) + 16'(8 * n));
  endfunction

  // Payload size: a count of full segments and a final one of 1 byte to mss, bounded.
  function int rand_payload(int mss, int max_pay);
    int ns;
    int r;
    int p;
    case (env.rng.range(
      0, 9
    ))
      0, 1:    ns = 1;
      2, 3, 4: ns = int'(env.rng.range(2, 12));
      default: ns = int'(env.rng.range(2, 200));
    endcase
    r = env.rng.chance(30) ? int'(env.rng.range(1, 3)) :
      env.rng.chance(20) ? mss : int'(env.rng.range(1, mss));
    p = (ns - 1) * mss + r;
    while (p > max_pay) p -= mss;
    if (p < 1) p = 1;
    return p;
  endfunction

  // A good large send on q (random header, MSS, payload, insertion, buffers).
  task good_send(ebt_q_state q, output int pay, output int mss, output int hdr);
    ebt_pkt_build b;
    byte unsigned pkt[$];
    ebt_pkg::ebt_tx_desc_t d0;
    bit vins;
    int maxmss;
    b    = new_hdr();
    vins = env.rng.chance(30);
    fit_window(b, vins);
    hdr    = hdr_bytes(b);
    maxmss = 1522 - hdr - (vins ? 4 : 0);
    case (env.rng.range(
      0, 9
    ))
      0, 1:    mss = int'(env.rng.range(64, 200));
      2:       mss = maxmss;
      3:       mss = (maxmss >= 1460) ? 1460 : maxmss;
      default: mss = int'(env.rng.range(64, maxmss));
    endcase
    pay = rand_payload(mss, 65535 - hdr);
    ebt_tso_pkt::make(b, pay, mss, env.rng, pkt, d0);
    if (!b.v6) d0.ip_csum = env.rng.chance(50);
    d0.l4_csum  = env.rng.chance(50);
    d0.vlan_ins = vins;
    d0.vlan_tci = 16'(env.rng.next32()) & 16'hF000 | 16'h0456;
    env.host.tx_post(q, pkt, d0, env.rng.chance(40) ? int'(env.rng.range(2, 16)) : 1, $sformatf(
                     "send%0d", n_flow - 1));
    check_status(q, ebt_pkg::TXS_OK, "good send");
  endtask

  function void check_status(ebt_q_state q, int exp_status, string what);
    ebt_tx_expect e;
    e = env.sb.last_tx(q.abs_q);
    if (e.status != exp_status)
      $fatal(
        1,
        "%s: model gives status %0d for %s (%s), the test expects %0d",
        name,
        e.status,
        what,
        e.name,
        exp_status
      );
  endfunction

  // TSO_BAD case `kind` (kind NumBad - 1 is the header at the window's end, which passes).
  task bad_send(ebt_q_state q, int kind);
    ebt_pkt_build b;
    byte unsigned pkt[$];
    ebt_pkg::ebt_tx_desc_t d0;
    int pay;
    int mss;
    int exp_status;
    int nb;
    b               = new_hdr();
    b.nvlan         = 0;
    b.ip_opt_words  = 0;
    b.v6_ext        = 0;
    b.tcp_opt_words = 0;
    pay             = 3000;
    mss             = 700;
    nb              = 2;
    exp_status      = ebt_pkg::TXS_TSO_BAD;
    case (kind)
      0:       mss = 63;  // MSS below 64
      2:       mss = 1522 - hdr_bytes(b) + 1;  // header + MSS over the maximum frame
      3:       mss = 1522 - hdr_bytes(b) - 4 + 1;  // ... with the inserted tag
      4:       pay = 0;  // no payload
      5: begin  // more than 262,143 bytes in all
        pay                = 262200 - hdr_bytes(b);
        mss                = 1400;
        env.host.next_cuts = '{52440, 104880, 157320, 209760};
      end
      6: begin  // UDP
        b.v6  = 1;
        b.udp = 1;
      end
      7:       b.v6 = 0;
      8: begin  // IPv6 with a fragment header
        b.v6     = 1;
        b.v6_ext = 1;
      end
      11:      b.tcp_opt_words = 2;  // header length 4 below the TCP header's end
      12, 13: begin  // header at the window's end; with the inserted tag past it
        if (env.cfg.cfg_sel == 1) begin
          b.v6            = 0;
          b.ip_opt_words  = 10;
          b.tcp_opt_words = 8;
        end else begin
          b.v6            = 1;
          b.v6_ext        = 1;
          b.tcp_opt_words = 5;
        end
        if (kind == 13) exp_status = ebt_pkg::TXS_OK;
      end
      default: ;
    endcase
    ebt_tso_pkt::make(b, pay, mss, env.rng, pkt, d0);
    case (kind)
      1:       d0.hdr_len = 8'd40;  // header length below 54
      3:       d0.vlan_ins = 1;
      6:       d0.hdr_len = 8'(b.l4_off + 8);
      7: begin  // IPv4 fragment (MF)
        pkt[b.l3_off+6] = 8'h20;
      end
      8: begin  // the extension header becomes a fragment header (offset 0, M set)
        pkt[b.l3_off+6]  = 8'd44;
        pkt[b.l3_off+41] = 8'h00;
        pkt[b.l3_off+42] = 8'h00;
        pkt[b.l3_off+43] = 8'h01;
      end
      9: begin  // not IP
        pkt[12] = 8'h88;
        pkt[13] = 8'hB5;
      end
      10:      d0.hdr_len = d0.hdr_len + 8'd4;
      11:      d0.hdr_len = d0.hdr_len - 8'd4;
      12, 13: begin
        if (env.cfg.cfg_sel != 1) begin
          grow_ext(pkt, b.l3_off, 19);  // 160 bytes of extension header: 254 in all
          d0.hdr_len = d0.hdr_len + 8'd152;
        end
        d0.vlan_ins = (kind == 12);
        d0.mss      = 16'(1522 - int'(d0.hdr_len) - 4);
      end
      default: ;
    endcase
    if (int'(d0.hdr_len) >= pkt.size() && kind != 4)
      $fatal(1, "%s: bad case %0d built without payload", name, kind);
    env.host.tx_post(q, pkt, d0, (kind == 5) ? 5 : nb, $sformatf("bad%0d", kind));
    check_status(q, exp_status, $sformatf("TSO_BAD case %0d", kind));
  endtask

  // A send from a MAC outside the function's set (status 4, no segment).
  task denied_send(ebt_q_state q);
    ebt_pkt_build b;
    byte unsigned pkt[$];
    ebt_pkg::ebt_tx_desc_t d0;
    b      = new_hdr();
    b.smac = 48'h02_00_00_00_77_77;
    fit_window(b, 0);
    ebt_tso_pkt::make(b, int'(env.rng.range(1, 9000)), int'(env.rng.range(64, 1522 - hdr_bytes(b))),
                      env.rng, pkt, d0);
    env.host.tx_post(q, pkt, d0, int'(env.rng.range(1, 4)), $sformatf("denied%0d", n_flow - 1));
    check_status(q, ebt_pkg::TXS_SRC_DENIED, "denied send");
  endtask

  // A good send whose payload read fails inside segment k (1 <= k < last): a 64-byte line
  // read only for segment k answers SLVERR or DECERR once. Segments before k are sent, the
  // send completes with status 1, and q takes no more work.
  task err_send(ebt_q_state q);
    ebt_pkt_build b;
    byte unsigned pkt[$];
    ebt_pkg::ebt_tx_desc_t d0;
    int pay;
    int mss;
    int hdr;
    int ns;
    int first;
    int k;
    bit [63:0] line;
    bit found;
    b = new_hdr();
    fit_window(b, 0);
    hdr = hdr_bytes(b);
    mss = int'(env.rng.range(128, 1522 - hdr));
    ns  = int'(env.rng.range(4, 30));
    pay = (ns - 1) * mss + int'(env.rng.range(1, mss));
    ebt_tso_pkt::make(b, pay, mss, env.rng, pkt, d0);
    first = q.prod;
    env.host.tx_post(q, pkt, d0, int'(env.rng.range(1, 16)), $sformatf("rderr%0d", n_flow - 1));
    check_status(q, ebt_pkg::TXS_OK, "read-error send before the error");
    found = 0;
    for (int t = 0; t < 8 && !found; t++) begin
      k = int'(env.rng.range(1, ns - 2));
      find_line(q, first, hdr + k * mss, hdr + (k + 1) * mss, line, found);
    end
    if (!found) $fatal(1, "%s: no 64-byte line read by one segment alone", name);
    begin
      ebt_axi_err_rule rule;
      ebt_tx_expect ex;
      rule = new(0, line, line + 64'd64, env.rng.chance(50) ? 2'b10 : 2'b11, -1, 1);
      env.axi.add_rule(rule);
      env.sb.withdraw_tx(q.abs_q, ns - k, 0);
      ex        = env.sb.last_tx(q.abs_q);
      ex.status = ebt_pkg::TXS_RD_ERR;
      env.model.tx_cnt.to_error(q.abs_q);
      env.host.sends_expect(env.host.last_send_id, $sformatf("prefix:%0d", k));
      $display("%s: queue %0d: read error planted at %h, segment %0d of %0d (MSS %0d)", name,
               q.abs_q, line, k, ns, mss);
    end
    stopped[q.abs_q] = 1;
  endtask

  // A 64-byte line whose buffer bytes all lie at packet offsets [lo, hi), from the
  // descriptors of the packet at ring index first.
  task find_line(ebt_q_state q, int first, int lo, int hi, output bit [63:0] line,
                 output bit found);
    int off;
    found = 0;
    off   = 0;
    for (int i = 0; i < 16 && !found; i++) begin
      ebt_pkg::ebt_tx_desc_t d;
      bit [63:0] l;
      d = env.mem.rd128(q.ring_base + 64'(16 * ((first + i) & ((1 << q.ring_log2) - 1))));
      for (l = {d.addr[63:6], 6'h0}; l < d.addr + 64'(d.len) && !found; l += 64) begin
        bit [63:0] s;
        bit [63:0] e;
        s = (l > d.addr) ? l : d.addr;
        e = (l + 64 < d.addr + 64'(d.len)) ? l + 64 : d.addr + 64'(d.len);
        if (off + int'(s - d.addr) >= lo && off + int'(e - d.addr) <= hi) begin
          line  = l;
          found = 1;
        end
      end
      off += int'(d.len);
      if (d.eop) break;
    end
  endtask

  // A plain packet (as tx_basic's random packets) on q.
  task plain(ebt_q_state q, int k);
    ebt_test_tx_basic tb = new(env);
    byte unsigned pkt[$];
    ebt_pkg::ebt_tx_desc_t d0;
    tb.random_packet(pkt, d0, 32'h1000 + k);
    env.host.tx_post(q, pkt, d0, env.rng.chance(30) ? int'(env.rng.range(2, 16)) : 1, $sformatf(
                     "plain%0d", k));
  endtask

  function ebt_q_state pick_open();
    ebt_q_state q;
    do q = qs[env.rng.range(0, qs.size()-1)]; while (stopped.exists(q.abs_q));
    return q;
  endfunction

  virtual task run();
    int nsend;
    int bad_at[NumBad];
    int err_at[2];
    int nbad;
    int nerr;
    int total_pay;
    bit [48:0] macs[$];
    bit [12:0] vids[$];
    ebt_q_state qbad;
    ebt_q_state qden;
    ebt_q_state qerr[2];
    env.axi.interleave = 1;
    env.axi.ooo        = 1;
    env.axi.rd_max     = 600;
    env.mac_tx[0].pace = ebt_mac_tx_mon::PACE_STALL;
    env.mac_tx[1].pace = ebt_mac_tx_mon::PACE_LINE;
    if (!$value$plusargs("sends=%d", nsend)) nsend = (env.cfg.cfg_sel == 1) ? 24 : 48;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    for (int f = 1; f <= 3; f++) env.host.pf_assign(f, 2 * f - 1, 2, f, 1, stream_of(f));
    macs = '{{1'b1, MacA}};
    vids = '{{1'b1, 12'h123}, {1'b1, 12'h456}, {1'b1, 12'h064}, {1'b1, 12'h0C8}};
    env.host.pf_sav(1, 1, 1, macs, vids);
    env.host.pf_sav(2, 1, 1, macs, vids);
    for (int f = 1; f <= 3; f++) begin
      env.host.msi_setup(f, 0);
      env.host.msi_setup(f, 15);
      env.host.reg_wr(f, R_FN_EVENT_VEC, 32'd15);
      for (int r = 0; r < 2; r++) begin
        ebt_q_state s;
        env.host.q_setup(f, r, 0, 8, 8, r % int'(env.cfg.num_ports), 0, 1, 0, s);
        qs.push_back(s);
      end
    end
    qden    = qs[1];  // function 1 queue 1: sends denied by the source check
    qbad    = qs[5];  // function 3 queue 1: every TSO_BAD case
    qerr[0] = qs[4];  // function 3 queue 0 and function 2 queue 1: read errors
    qerr[1] = qs[3];
    foreach (bad_at[i]) bad_at[i] = int'(env.rng.range(0, nsend - 1));
    err_at[0] = nsend / 2;
    err_at[1] = (3 * nsend) / 4;
    fork
      env.host.poll_loop();
    join_none
    nbad      = 0;
    nerr      = 0;
    total_pay = 0;
    for (int k = 0; k < nsend; k++) begin
      int pay;
      int mss;
      int hdr;
      ebt_q_state q;
      foreach (bad_at[i])
      if (bad_at[i] == k) begin
        bad_send(qbad, i);
        nbad++;
      end
      if (k == err_at[0] || k == err_at[1]) begin
        err_send(qerr[nerr]);
        env.host.tx_doorbell(qerr[nerr]);
        nerr++;
      end
      if (env.rng.chance(8)) denied_send(qden);
      q = pick_open();
      good_send(q, pay, mss, hdr);
      total_pay += pay;
      repeat (env.rng.range(0, 3)) plain(pick_open(), int'(env.rng.next32() & 16'hFFFF));
      if (env.rng.chance(60))
        foreach (qs[i]) if (!stopped.exists(qs[i].abs_q)) env.host.tx_doorbell(qs[i]);
      if (env.rng.chance(20)) wait_cycles(int'(env.rng.range(50, 3000)));
    end
    foreach (qs[i]) env.host.tx_doorbell(qs[i]);
    $display("%s: %0d good sends (%0d payload bytes), %0d TSO_BAD cases, %0d read errors", name,
             nsend, total_pay, nbad, nerr);
    wait_done(3000000);
    wait_cycles(200);  // the statistics unit's last updates
    check_counters();
    finish();
  endtask

  // TX queue counters (statistics page) against the model: errors always, packets and bytes
  // where the model knows them exactly.
  task check_counters();
    foreach (qs[i]) begin
      longint unsigned pk;
      longint unsigned by;
      longint unsigned er;
      int a;
      a = qs[i].abs_q;
      env.host.stats_q_tx(qs[i].func, qs[i].rel, pk, by, er);
      $display("%s: queue %0d counters: %0d packets, %0d bytes, %0d errors (model %0d %0d %0d%s)",
               name, a, pk, by, er, env.model.tx_cnt.pkts(a), env.model.tx_cnt.bytes(a),
               env.model.tx_cnt.errs(a), env.model.tx_cnt.exact(a) ? "" : ", inexact");
      if (er != env.model.tx_cnt.errs(a))
        $fatal(1, "%s: queue %0d TX errors %0d, model %0d", name, a, er, env.model.tx_cnt.errs(a));
      if (env.model.tx_cnt.exact(
          a
        ) && (pk != env.model.tx_cnt.pkts(
          a
        ) || by != env.model.tx_cnt.bytes(
          a
        )))
        $fatal(
          1,
          "%s: queue %0d TX packets/bytes %0d/%0d, model %0d/%0d",
          name,
          a,
          pk,
          by,
          env.model.tx_cnt.pkts(
            a
          ),
          env.model.tx_cnt.bytes(
            a
          )
        );
    end
  endtask
endclass
