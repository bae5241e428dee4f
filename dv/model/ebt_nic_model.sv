// ebt_nic_model: transaction-level reference model of ebt_nic, written from the host
// programming model, register map and architecture pages of the specification.
// Function: holds the configuration the host driver programmed (functions, queues, RSS,
//           filter, source checks) and predicts (1) for a TX packet its frames on the wire
//           (VLAN insertion, IPv4 header and TCP/UDP checksum insertion, zero UDP result sent
//           as FFFF, padding to 60 bytes, segmentation: ebt_tx_seg) or its drop status
//           (source check: ebt_sav_set), its TX completion and TX counters (ebt_tx_count);
//           (2) for a received frame, each delivery (function, queue, buffer bytes) with its
//           RX completion fields (flags, L3/L4 types, VLAN, Toeplitz hash and hash type,
//           length, buffer count), or its drop; an oversize frame is predicted
//           cut to the receive buffer's reservation of a maximum frame (1,536 bytes).
//           A TX packet whose first descriptor carries a tunnel type (VXLAN, GENEVE) is
//           predicted by predict_tun (ebt_tun_hdr, ebt_tx_seg: both checksum layers and
//           tunneled segmentation). A single-destination IPv4 or IPv6 frame is looked up in
//           the exact-match table (em, ebt_em_entry) after the filter and before RSS: queue,
//           drop, mark (hash type 7) or queue and mark, completion flag 12, hit counts.
//           A descriptor read error (desc_fail_index, tx_desc_error) stops a TX queue at
//           the failing index: the packets it keeps from the wire are withdrawn, the
//           queue's and function's error state and the function event (desc_error, also
//           of an RX queue) are predicted.
//           A function in function-level reset (in_reset) stays a destination: its frame is
//           predicted as a delivery (on RX_DEFQ when alone), which the admission model refuses.
//           Queue range check (classifier page, "Lookup pipeline"; receive buffer page,
//           "Replication"): a single destination's indirection entry (or exact-match queue)
//           not below the function's RX queue count falls back to RX_DEFQ, the hash still
//           reported; an RX_DEFQ outside the range then makes the frame a port
//           no-destination drop. A replica whose RX_DEFQ is outside its function's range is
//           refused (QUEUE_OFF): an RX drop of that function and of no queue, while the
//           frame's other replicas are delivered.
//           A filter miss with RX_MISS = 1 while the PF is disabled is predicted as an RX drop
//           of function 0 and its RX_DEFQ (refused by the receive buffer as FUNC_OFF).
class ebt_nic_model;
  ebt_tb_cfg cfg;
  ebt_fn_state fn[];
  ebt_q_state txq[int];
  ebt_q_state rxq[int];
  ebt_filt_entry filt[$];
  ebt_em_entry em[$];  // exact-match entries the block answered done for
  bit rx_miss_pf = 1;
  longint unsigned n_rx_drop_pred = 0;
  ebt_tx_count tx_cnt;
  ebt_txs_model txs;
  ebt_cnt_model cnt;  // counter model: no-destination and disabled-PF drops (may be null)

  function new(ebt_tb_cfg c);
    cfg    = c;
    fn     = new[c.num_func];
    tx_cnt = new();
    txs    = new(c.num_func);
    foreach (fn[i]) begin
      fn[i]           = new();
      fn[i].event_vec = 0;
      fn[i].sav       = new();
    end
    if (!ebt_toeplitz::self_test()) $fatal(1, "model: Toeplitz known-answer test failed");
    if (ebt_csum::incr_update(16'h1200, 16'h4006, 16'h3006) != 16'h2200)
      $fatal(1, "model: incremental checksum update does not give 2200");
  endfunction

  // The completion of a frame dropped for want of buffers after a descriptor-read error
  // (host interface page, "Completion entry": flag no_buf): the frame's prediction x made
  // into it: no bytes, length 0, buf_count the nbuf descriptors it took, every other field
  // and flag zero.
  static function void to_no_buf(ebt_rx_expect x, int nbuf);
    x.data      = {};
    x.length    = 0;
    x.buf_count = nbuf;
    x.l3_type   = 0;
    x.l4_type   = 0;
    x.vlan_tci  = 0;
    x.flags     = ebt_cnt_model::RX_FLAG_NO_BUF;
    x.rss_hash  = 0;
    x.hash_type = ebt_pkg::HASH_NONE;
  endfunction

  // Reset hook: the block's configuration returns to its reset state (functions disabled,
  // no queue, no filter entry); the host driver programs it again.
  function void reset();
    fn = new[cfg.num_func];
    foreach (fn[i]) begin
      fn[i]           = new();
      fn[i].event_vec = 0;
      fn[i].sav       = new();
    end
    tx_cnt.reset();
    txs = new(cfg.num_func);
    txq.delete();
    rxq.delete();
    filt.delete();
    em.delete();
    rx_miss_pf = 1;
  endfunction

  // Index in filt of the entry with this key (MAC, VLAN flag and, when flagged, VLAN ID), or
  // -1 when there is none.
  function int filt_find(bit [47:0] mac, bit match_vlan, bit [11:0] vid);
    foreach (filt[i])
    if (filt[i].mac == mac && filt[i].match_vlan == match_vlan &&
        (!match_vlan || filt[i].vid == vid))
      return i;
    return -1;
  endfunction

  // A filter add the block answered done: an entry with the same key gets the new function
  // map in place, else the entry is added.
  function void filt_add(bit [47:0] mac, bit match_vlan, bit [11:0] vid, bit [63:0] map);
    ebt_filt_entry e;
    int i;
    i = filt_find(mac, match_vlan, vid);
    if (i >= 0) begin
      filt[i].func_map = map;
      return;
    end
    e            = new();
    e.mac        = mac;
    e.match_vlan = match_vlan;
    e.vid        = vid;
    e.func_map   = map;
    filt.push_back(e);
  endfunction

  // A filter delete the block answered done.
  function void filt_del(bit [47:0] mac, bit match_vlan, bit [11:0] vid);
    int i;
    i = filt_find(mac, match_vlan, vid);
    if (i >= 0) filt.delete(i);
  endfunction

  // Index in em of the entry with k's key, or -1.
  function int em_find(ebt_em_entry k);
    foreach (em[i]) if (em[i].same_key(k)) return i;
    return -1;
  endfunction

  // An exact-match add the block answered done: a new entry whose count starts from zero.
  function void em_add(ebt_em_entry e);
    if (em_find(e) >= 0) $fatal(1, "model: exact-match add of a key already held");
    e.hits = 0;
    em.push_back(e);
  endfunction

  // An exact-match delete the block answered done; a function-level reset deletes every
  // entry of its function (em_flr).
  function void em_del(ebt_em_entry k);
    int i;
    i = em_find(k);
    if (i >= 0) em.delete(i);
  endfunction

  function void em_flr(int f);
    for (int i = em.size() - 1; i >= 0; i--) if (em[i].func == f) em.delete(i);
  endfunction

  function int em_used(int f);
    int n;
    n = 0;
    foreach (em[i]) if (em[i].func == f) n++;
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Transmit
  // ---------------------------------------------------------------------------------------
  // Insert the IPv4 header checksum at l3 (IHL from the header).
  static function void put_ip_csum(ref byte unsigned d[$], input int l3);
    int hl;
    hl = 4 * int'(d[l3][3:0]);
    ebt_csum::put16(d, l3 + 10, 16'h0);
    ebt_csum::put16(d, l3 + 10, ~ebt_csum::sum(d, l3, hl));
  endfunction

  // Insert the TCP or UDP checksum over the pseudo-header and l4_len bytes at l4, as the
  // originating node computes it (over IPv6 with a Routing header, the final destination).
  static function void put_l4_csum(ref byte unsigned d[$], input int l3, input bit v6, input int l4,
                                   input int l4_len, input bit udp);
    int co;
    bit [15:0] s;
    bit [15:0] c;
    co = l4 + (udp ? 6 : 16);
    ebt_csum::put16(d, co, 16'h0);
    s = ebt_csum::pseudo(d, l3, v6, udp ? 8'd17 : 8'd6, l4_len, 1);
    s = ebt_csum::add16(s, ebt_csum::sum(d, l4, l4_len));
    c = ~s;
    if (udp && c == 16'h0) c = 16'hFFFF;
    ebt_csum::put16(d, co, c);
  endfunction

  static function void insert_vlan(ref byte unsigned d[$], input bit [15:0] tci);
    d.insert(12, tci[7:0]);
    d.insert(12, tci[15:8]);
    d.insert(12, 8'h00);
    d.insert(12, 8'h81);
  endfunction

  static function void pad(ref byte unsigned d[$]);
    while (d.size() < 60) d.push_back(8'h00);
  endfunction

  // Status of a packet without TSO, in the order of precedence too long, malformed,
  // source denied.
  local function int plain_status(int f, const ref byte unsigned pkt[$], input ebt_pkt_info p,
                                  ebt_pkg::ebt_tx_desc_t d0);
    bit offl;
    offl = d0.ip_csum || d0.l4_csum;
    if (pkt.size() + (d0.vlan_ins ? 4 : 0) > cfg.max_frame) return ebt_pkg::TXS_TOO_LONG;
    if (offl && (p.malformed || p.bad_len)) return ebt_pkg::TXS_MALFORMED;
    if (d0.ip_csum && p.l3_type != 1) return ebt_pkg::TXS_MALFORMED;
    if (d0.l4_csum && (p.l4_type == 0 || p.fragment)) return ebt_pkg::TXS_MALFORMED;
    if (!fn[f].sav.allowed(pkt, p, d0)) return ebt_pkg::TXS_SRC_DENIED;
    return ebt_pkg::TXS_OK;
  endfunction

  function ebt_tx_expect predict_tx(int f, int abs_q, const ref byte unsigned pkt[$],
                                    input ebt_pkg::ebt_tx_desc_t d0, int ndesc, int first_idx);
    ebt_tx_expect e = new();
    ebt_pkt_info  p;
    if (ebt_tun_hdr::is_tun(128'(d0))) return predict_tun(f, abs_q, pkt, d0, ndesc, first_idx);
    e.abs_q      = abs_q;
    e.func       = f;
    e.port       = txq[abs_q].port;
    e.desc_idx   = first_idx & 16'hFFFF;
    e.desc_count = ndesc;
    e.status     = ebt_pkg::TXS_OK;
    e.host_len   = pkt.size();
    e.tso        = d0.tso;
    e.hdr_len    = int'(d0.hdr_len);
    e.mss        = int'(d0.mss);
    p            = ebt_pkt_info::parse(pkt);
    // A large send: the specification's limits and header checks (TSO_BAD), then the source
    // check of the whole send on its first segment; nothing is sent when either refuses it.
    if (d0.tso) begin
      e.status = ebt_tx_seg::check(pkt, p, d0, cfg);
      if (e.status == ebt_pkg::TXS_OK && !fn[f].sav.allowed(pkt, p, d0))
        e.status = ebt_pkg::TXS_SRC_DENIED;
      if (e.status == ebt_pkg::TXS_OK) ebt_tx_seg::segments(e, pkt, p, d0);
      tx_cnt.account(abs_q, pkt.size(), 1, int'(d0.hdr_len), e.frames.size(), e.status);
      return e;
    end
    e.status = plain_status(f, pkt, p, d0);
    tx_cnt.account(abs_q, pkt.size(), 0, 0, 0, e.status);
    if (e.status != ebt_pkg::TXS_OK) return e;
    begin
      ebt_frame fr = new(e.port);
      int sh;
      fr.data = pkt;
      sh      = 0;
      if (d0.vlan_ins) begin
        insert_vlan(fr.data, d0.vlan_tci);
        sh = 4;
      end
      if (d0.ip_csum) put_ip_csum(fr.data, p.l3_off + sh);
      if (d0.l4_csum)
        put_l4_csum(fr.data, p.l3_off + sh, p.l3_type == 2, p.l4_off + sh, p.l4_len,
                    p.l4_type == 2);
      pad(fr.data);
      e.frames.push_back(fr);
    end
    return e;
  endfunction

  // A tunneled packet (host interface page, "Tunnel offload fields"): a large send checked
  // and cut by ebt_tx_seg (status TSO_BAD when refused, then the source check of the outer
  // header); a packet: too long, malformed (ebt_tun_hdr), source denied on the outer
  // source MAC and VLAN as for a plain packet, then the tag inserted and the four
  // checksums as requested; with no checksum request the frame is sent as written.
  local function ebt_tx_expect predict_tun(int f, int abs_q, const ref byte unsigned pkt[$],
                                           input ebt_pkg::ebt_tx_desc_t d0, int ndesc,
                                           int first_idx);
    ebt_tx_expect e = new();
    ebt_pkt_info  p;
    ebt_tun_hdr   t;
    int           win;
    t            = ebt_tun_hdr::decode(128'(d0));
    win          = ebt_tun_hdr::window(cfg);
    e.abs_q      = abs_q;
    e.func       = f;
    e.port       = txq[abs_q].port;
    e.desc_idx   = first_idx & 16'hFFFF;
    e.desc_count = ndesc;
    e.host_len   = pkt.size();
    e.tso        = t.tso;
    e.hdr_len    = t.hlen;
    e.mss        = t.mss;
    e.tun        = t;
    p            = ebt_pkt_info::parse(pkt);
    if (t.tso && t.tun != 3) begin
      e.status = ebt_tx_seg::check_tun(pkt, t, cfg);
      if (e.status == ebt_pkg::TXS_OK && !fn[f].sav.allowed(pkt, p, d0))
        e.status = ebt_pkg::TXS_SRC_DENIED;
      if (e.status == ebt_pkg::TXS_OK) ebt_tx_seg::segments_tun(e, pkt, t);
      tx_cnt.account(abs_q, pkt.size(), 1, t.hlen, e.frames.size(), e.status);
      return e;
    end
    begin
      ebt_frame fr = new(e.port);
      fr.data = pkt;
      if (t.vlan_ins) insert_vlan(fr.data, t.tci);
      e.status = t.packet_status(fr.data, win, int'(cfg.max_frame));
      if (e.status == ebt_pkg::TXS_OK && !fn[f].sav.allowed(pkt, p, d0))
        e.status = ebt_pkg::TXS_SRC_DENIED;
      tx_cnt.account(abs_q, pkt.size(), 0, 0, 0, e.status);
      if (e.status != ebt_pkg::TXS_OK) return e;
      t.put_csums(fr.data);
      pad(fr.data);
      e.frames.push_back(fr);
    end
    return e;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Descriptor errors (host programming model, "Descriptor errors"; architecture, errors)
  // ---------------------------------------------------------------------------------------
  // The failing index of a descriptor read of queue q answered with an error on the beat
  // that holds ring index bad: descriptors of the beats before the error are kept, so the
  // queue stops at the first descriptor of that beat, or at `first` when the read began
  // inside the beat at ring index first (the caller knows where the read began).
  function int desc_fail_index(ebt_q_state q, int first, int bad);
    int dsz;
    int slot;
    int in_beat;
    int idx;
    dsz     = q.rx ? 8 : 16;
    slot    = bad & ((1 << q.ring_log2) - 1);
    in_beat = int'((q.ring_base + 64'(dsz * slot)) & (64'(cfg.beat_bytes) - 1)) / dsz;
    idx     = bad - in_beat;
    if (((bad - first) & 16'hFFFF) < ((bad - idx) & 16'hFFFF)) idx = first;
    return idx & 16'hFFFF;
  endfunction

  // The state a descriptor read error leaves once it shows (TX or RX queue q stopped at ring
  // index idx): Q_STATUS shows the error, cause descriptor read and the index, the function's
  // error status, cause bit and error count are set and one function event is raised on its
  // event vector.
  function void desc_error(ebt_q_state q, int idx);
    q.error                                     = 1;
    q.err_cause                                 = ebt_pkg::QERR_DESC_RD;
    q.err_idx                                   = idx & 16'hFFFF;
    fn[q.func].err                              = 1;
    fn[q.func].err_cause[ebt_pkg::QERR_DESC_RD] = 1'b1;
    fn[q.func].err_count++;
    fn[q.func].n_events++;
  endfunction

  // A descriptor read error stops TX queue q at ring index idx (cause descriptor read):
  // the whole packets before idx are sent, each with its TX completion, large sends among
  // them with every segment; a packet at idx or left incomplete by it (descriptors on both
  // sides) sends nothing and gets no completion, and neither does any later one. Then the
  // error shows (desc_error). The queue's predictions still open in sb are taken in ring
  // order from the oldest, whose first descriptor must not lie after idx; those that are not
  // sent are withdrawn.
  function void tx_desc_error(ebt_q_state q, int idx, ebt_scoreboard sb);
    ebt_tx_expect ps[$];
    int base;
    int lim;
    int n_frames;
    int n_cmpl;
    desc_error(q, idx);
    if (!sb.txc_exp.exists(q.abs_q) || sb.txc_exp[q.abs_q].size() == 0) return;
    ps       = sb.txc_exp[q.abs_q];
    base     = ps[0].desc_idx;
    lim      = (idx - base) & 16'hFFFF;
    n_frames = 0;
    n_cmpl   = 0;
    if (lim >= (1 << q.ring_log2))
      $fatal(
        1, "model: queue %0d stops at %0d, behind its oldest open packet at %0d", q.abs_q, idx, base
      );
    foreach (ps[i]) begin
      int d;
      d = (ps[i].desc_idx - base) & 16'hFFFF;
      if (n_cmpl == 0 && d + ps[i].desc_count <= lim) continue;
      n_cmpl++;
      n_frames += ps[i].frames.size();
      tx_cnt.withdraw(q.abs_q, ps[i].host_len, ps[i].tso, ps[i].hdr_len, ps[i].frames.size(),
                      ps[i].status);
    end
    sb.withdraw_tx(q.abs_q, n_frames, n_cmpl);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Receive
  // ---------------------------------------------------------------------------------------
  static function bit [15:0] rx_flags(const ref byte unsigned d[$], input bit mac_err,
                                      ebt_pkt_info p, int max_frame);
    ebt_pkg::ebt_rx_flags_t fl;
    fl          = '0;
    fl.vlan     = (p.nvlan > 0);
    fl.runt     = (d.size() < 60);
    fl.oversize = (d.size() > max_frame);
    fl.fcs_err  = mac_err;
    fl.fragment = p.fragment;
    fl.bad_len  = p.bad_len;
    if (p.l3_type == 1 && p.l3_off + p.ip_hlen <= d.size() && p.ip_hlen >= 20) begin
      if (ebt_csum::sum(d, p.l3_off, p.ip_hlen) == 16'hFFFF) fl.ip_good = 1;
      else fl.ip_bad = 1;
    end
    // An oversize frame is delivered truncated: its L4 checksum is neither good nor bad.
    if (p.l4_type != 0 && !p.fragment && !p.bad_len && !p.malformed && !fl.oversize) begin
      bit udp;
      bit [15:0] s;
      udp = (p.l4_type == 2);
      if (udp && p.l3_type == 1 && ebt_csum::get16(d, p.l4_off + 6) == 16'h0) begin
        // IPv4 UDP checksum zero: not computed, not checked.
      end else if (udp && ebt_csum::get16(d, p.l4_off + 6) == 16'h0) begin
        // UDP over IPv6 with a zero field: checked and bad whatever the sum, as that value
        // is not allowed there (RFC 8200, section 8.1).
        fl.l4_bad = 1;
      end else begin
        s = ebt_csum::pseudo(d, p.l3_off, p.l3_type == 2, udp ? 8'd17 : 8'd6, p.l4_len);
        s = ebt_csum::add16(s, ebt_csum::sum(d, p.l4_off, p.l4_len));
        if (s == 16'hFFFF) fl.l4_good = 1;
        else fl.l4_bad = 1;
      end
    end
    return 16'(fl);
  endfunction

  static function void rss_input(ebt_pkt_info p, ref byte unsigned in[$], output int ht);
    in = {};
    ht = ebt_pkg::HASH_NONE;
    if (p.l3_type == 0 || p.src_ip.size() == 0) return;
    foreach (p.src_ip[i]) in.push_back(p.src_ip[i]);
    foreach (p.dst_ip[i]) in.push_back(p.dst_ip[i]);
    if (p.l4_type != 0 && !p.fragment) begin
      in.push_back(p.sport[15:8]);
      in.push_back(p.sport[7:0]);
      in.push_back(p.dport[15:8]);
      in.push_back(p.dport[7:0]);
      if (p.l3_type == 1) ht = (p.l4_type == 1) ? ebt_pkg::HASH_IPV4_TCP : ebt_pkg::HASH_IPV4_UDP;
      else ht = (p.l4_type == 1) ? ebt_pkg::HASH_IPV6_TCP : ebt_pkg::HASH_IPV6_UDP;
    end else begin
      ht = (p.l3_type == 1) ? ebt_pkg::HASH_IPV4 : ebt_pkg::HASH_IPV6;
    end
  endfunction

  local function ebt_rx_expect new_rx(ebt_frame fr, int f, int rel_q, ebt_pkt_info p,
                                      bit [15:0] flags);
    ebt_rx_expect x = new();
    int bl;
    x.func  = f;
    x.abs_q = fn[f].rxq_base + rel_q;
    x.port  = fr.port;
    x.data  = fr.data;
    // A frame longer than the maximum frame is delivered cut to cfg.rx_trunc bytes.
    if (x.data.size() > int'(cfg.max_frame))
      while (x.data.size() > int'(cfg.rx_trunc)) void'(x.data.pop_back());
    x.length    = x.data.size();
    bl          = rxq.exists(x.abs_q) ? rxq[x.abs_q].buf_log2 : 11;
    x.buf_count = (x.length + (1 << bl) - 1) >> bl;
    x.l3_type   = p.l3_type;
    x.l4_type   = p.l4_type;
    x.vlan_tci  = (p.nvlan > 0) ? p.outer_tci : 16'h0;
    x.flags     = flags;
    x.rss_hash  = 0;
    x.hash_type = ebt_pkg::HASH_NONE;
    x.name      = fr.name;
    x.frm       = fr;
    return x;
  endfunction

  // The queue and hash RSS (or RX_DEFQ) gives function f's frame, function-relative. RSS
  // applies when RSS_CTRL.enable is set (held clear in a function-level reset) and the frame
  // is hashed (IPv4 or IPv6). An indirection entry not below the function's RX queue count is
  // never used: the frame falls back to RX_DEFQ, and the hash and hash type are still
  // reported (the hash was taken over the frame's tuple, as for an exact-match queue entry).
  // The caller range-checks the result: an RX_DEFQ outside the range is no destination.
  local function void rss_choice(int f, ebt_pkt_info p, output int rel_q, output bit [31:0] h,
                                 output int ht);
    byte unsigned in[$];
    int e;
    rel_q = fn[f].def_rxq;
    h     = 0;
    ht    = ebt_pkg::HASH_NONE;
    if (!fn[f].rss_en || fn[f].in_reset) return;
    rss_input(p, in, ht);
    if (ht == ebt_pkg::HASH_NONE) return;
    h = ebt_toeplitz::hash(fn[f].rss_key, in);
    e = fn[f].rss_ind[h&32'(cfg.rss_table-1)] & 'h3FF;
    if (e < fn[f].rxq_count) rel_q = e;
  endfunction

  // A frame with no destination (classifier decision drop, receive buffer cause NO_DEST):
  // counted for its port only.
  local function void no_dest(ebt_frame fr);
    n_rx_drop_pred++;
    if (cnt != null) cnt.nodest(fr.port);
  endfunction

  // A frame of function f that matched entry e (classifier page, "Exact-match five-tuple
  // table"): drop (a port no-destination drop), or delivered with flag 12 to the entry's
  // queue (action queue, queue and mark; an entry queue not below the function's queue count
  // falls back to RX_DEFQ) or the queue RSS gives (mark; an out-of-range indirection entry
  // falls back to RX_DEFQ), the mark in rss_hash with hash type 7 for mark and queue and
  // mark, the hash as RSS reports it for queue; an RX_DEFQ outside the range when it is
  // used: no destination.
  local function void em_predict(ebt_frame fr, int f, ebt_pkt_info p, bit [15:0] flags,
                                 ebt_em_entry e, ref ebt_rx_expect out[$]);
    int rel_q;
    bit [31:0] h;
    int ht;
    ebt_rx_expect x;
    if (e.act == ebt_em_entry::ACT_DROP) begin
      no_dest(fr);
      return;
    end
    rss_choice(f, p, rel_q, h, ht);
    if (e.act == ebt_em_entry::ACT_QUEUE || e.act == ebt_em_entry::ACT_QUEUE_MARK)
      rel_q = (e.queue < fn[f].rxq_count) ? e.queue : fn[f].def_rxq;
    if (rel_q >= fn[f].rxq_count) begin
      // An out-of-range RX_DEFQ drops the frame.
      no_dest(fr);
      return;
    end
    x = new_rx(fr, f, rel_q, p, flags | 16'h1000);
    if (e.act == ebt_em_entry::ACT_QUEUE) begin
      x.rss_hash  = h;
      x.hash_type = ht;
    end else begin
      x.rss_hash  = e.mark;
      x.hash_type = ebt_pkg::HASH_MARK;
    end
    out.push_back(x);
  endfunction

  function void predict_rx(ebt_frame fr, ref ebt_rx_expect out[$]);
    ebt_pkt_info p;
    bit [15:0] flags;
    bit [47:0] dmac;
    bit [63:0] map;
    bit hit;
    bit is_tagged;
    out   = {};
    p     = ebt_pkt_info::parse(fr.data);
    flags = rx_flags(fr.data, fr.err, p, cfg.max_frame);
    dmac  = 0;
    for (int i = 0; i < 6 && i < fr.data.size(); i++) dmac = {dmac[39:0], fr.data[i]};
    is_tagged = (p.nvlan > 0);
    hit       = 0;
    map       = 0;
    foreach (filt[i]) begin
      if (filt[i].mac != dmac) continue;
      if (filt[i].match_vlan && !(is_tagged && p.outer_tci[11:0] == filt[i].vid)) continue;
      hit = 1;
      map = filt[i].func_map;
      break;
    end
    // A miss (classifier page, "Decision"): with RX_MISS = 0 no destination; with RX_MISS = 1
    // the PF's RX_DEFQ, whatever FN_CFG.enable of the PF says (the enable takes functions
    // out of a hit's map only). An RX_DEFQ outside the PF's RX range drops the frame as the
    // range check does for any function: no destination either. A disabled PF is then
    // refused by the receive buffer (receive buffer page, "Admission": FUNC_OFF), an RX drop
    // of function 0 and of that queue, never a port no-destination drop (statistics page,
    // "What is counted"). A PF in function-level reset is predicted as a delivery, which
    // the admission model refuses, as for any function in reset.
    if (!hit) begin
      if (!rx_miss_pf || fn[0].def_rxq >= fn[0].rxq_count) begin
        no_dest(fr);
        return;
      end
      if (!fn[0].enable) begin
        n_rx_drop_pred++;
        if (cnt != null) cnt.rx_drop(0, fn[0].rxq_base + fn[0].def_rxq);
        return;
      end
      out.push_back(new_rx(fr, 0, fn[0].def_rxq, p, flags));
      return;
    end
    // The map's enabled functions (FN_CFG.enable; a function in function-level reset stays a
    // destination, refused by the receive buffer). A hit naming none: no destination.
    for (int f = 0; f < int'(cfg.num_func); f++) if (!fn[f].enable) map[f] = 0;
    for (int f = int'(cfg.num_func); f < 64; f++) map[f] = 0;
    if (map == 0) begin
      no_dest(fr);
      return;
    end
    // Broadcast or multicast, or several enabled functions: a replica per function on its
    // default queue; else the single enabled function (classifier page, "Decision"). A
    // replica whose RX_DEFQ is not below its function's RX queue count is refused by the
    // receive buffer (receive buffer page, "Replication": QUEUE_OFF; FUNC_OFF first for a
    // function in reset, which counts the same): one RX drop of that function (statistics
    // page, "What is counted": every refused replica counts for the function it was for).
    // It counts on no queue: the function owns no queue it names, and a count on the
    // absolute queue base + RX_DEFQ would land on another function's queue or past the
    // block's queues. The other replicas proceed.
    if (dmac[40] || $countones(map) > 1) begin
      for (int f = 0; f < int'(cfg.num_func); f++) begin
        if (!map[f] || !fn[f].enable) continue;
        if (fn[f].def_rxq >= fn[f].rxq_count) begin
          n_rx_drop_pred++;
          if (cnt != null) cnt.rx_drop(f, -1);
          continue;
        end
        out.push_back(new_rx(fr, f, fn[f].def_rxq, p, flags));
      end
      return;
    end
    // A single destination in function-level reset: its exact-match entries do not act and
    // its RSS_CTRL.enable is held at zero, so its frame goes to RX_DEFQ (the receive buffer
    // then refuses it for the function; interface specification, "Function-level reset").
    for (int f = 0; f < int'(cfg.num_func); f++) begin
      ebt_em_entry hit_e;
      if (!map[f] || !fn[f].enable) continue;
      // Exact-match lookup of the single destination's IPv4 or IPv6 frame.
      hit_e = null;
      if ((p.l3_type == 1 || p.l3_type == 2) && !fn[f].in_reset) begin
        int i;
        i = em_find(ebt_em_entry::key_of(p, f));
        if (i >= 0) begin
          hit_e = em[i];
          hit_e.hits++;
        end
      end
      if (hit_e != null) begin
        em_predict(fr, f, p, flags, hit_e, out);
        continue;
      end
      // RSS (an out-of-range entry falling back to RX_DEFQ) or RX_DEFQ; a queue outside the
      // function's range (RX_DEFQ, when it is used) makes the frame one without a
      // destination (statistics page, "What is counted": port no-destination drops).
      begin
        int rel_q;
        int ht;
        bit [31:0] h;
        ebt_rx_expect x;
        rss_choice(f, p, rel_q, h, ht);
        if (rel_q >= fn[f].rxq_count) begin
          no_dest(fr);
          continue;
        end
        x           = new_rx(fr, f, rel_q, p, flags);
        x.rss_hash  = h;
        x.hash_type = ht;
        out.push_back(x);
      end
    end
  endfunction
endclass
