// tb_txoff_tso.svh: large-send and source-address-check sequences of tb_txoff (included in
// the test module). Every send is cut by the reference (txoff_ref_pkg::ref_tso) as txdma
// presents it: the first segment with its header from lane 0, continuations with their
// payload from the lane after the header; expected frames and the send's one completion
// come from the reference, which recomputes every field and checksum from scratch.

  localparam int unsigned NumCtx = Cfg.tso_ctx;

  int unsigned sav_fit_pct;  // share of frames of a checked function made to pass
  int unsigned n_stop_sends;  // directed sends whose queue was stopped in mid-send
  int unsigned n_mix_stops;  // error stops among the random sends

  // Source MAC (and outer VLAN ID, inserted or present) of a packet made to match one of
  // its function's allowed entries, when the function is checked and the draw says so.
  task automatic sav_fit(inout bytes_t pkt, inout logic [15:0] tci, input bit vins,
                        input int unsigned f);
    ebt_sav_entry_t e;
    int unsigned    i;
    e = sav_tab[f];
    if (!e.enable || (urange(0, 99) >= sav_fit_pct) || (pkt.size() < 16)) return;
    i = urange(0, SAV_MACS - 1);
    if (e.mac_valid[i]) begin
      for (int b = 0; b < 6; b++) pkt[6+b] = e.mac[i][47-8*b-:8];
    end
    i = urange(0, SAV_VLANS - 1);
    if (vins) begin
      tci[11:0] = e.vlan_id[i];
    end else if ((word_at(pkt, 12) == 16'h8100) || (word_at(pkt, 12) == 16'h88A8)) begin
      pkt[14] = {pkt[14][7:4], e.vlan_id[i][11:8]};
      pkt[15] = e.vlan_id[i][7:0];
    end
  endtask

  // A random allowed set; kind 0 unchecked, 1 untagged allowed, 2 tagged only, 3 empty.
  function automatic ebt_sav_entry_t sav_random(int kind);
    ebt_sav_entry_t e;
    e             = '0;
    e.enable      = (kind != 0);
    e.untagged_ok = (kind == 1);
    for (int i = 0; i < int'(SAV_MACS); i++) begin
      e.mac[i]       = {rnd(), rnd()};
      e.mac_valid[i] = (kind != 3) && (urange(0, 3) != 0);
    end
    for (int i = 0; i < int'(SAV_VLANS); i++) begin
      e.vlan_id[i]    = 12'(rnd());
      e.vlan_valid[i] = (kind != 3) && (urange(0, 3) != 0);
    end
    if (kind == 1 || kind == 2) begin
      e.mac_valid[0]  = 1'b1;
      e.vlan_valid[0] = 1'b1;
    end
    return e;
  endfunction

  // The packet of a large send: a TCP header of configuration c, then `pay` payload bytes.
  function automatic bytes_t tso_pkt(pkt_cfg_t c, int unsigned pay, output int unsigned hdr_len);
    bytes_t b;
    c.l4      = 6;
    c.payload = pay;
    c.fault   = FAULT_NONE;
    b         = build(c);
    hdr_len   = b.size() - pay;
    return b;
  endfunction

  // The jobs of one send, with their expectations.
  task automatic build_send(bytes_t pkt, int unsigned hdr_len, int unsigned mss, bit vins,
                            int unsigned q, int unsigned ctx, int err_seg, bit end_early,
                            output job_t jobs[$]);
    seg_t         segs[$];
    ebt_tx_meta_t m;
    logic  [15:0] tci;
    m          = meta_base(q);
    tci        = m.vlan_tci;
    sav_fit(pkt, tci, vins, q / 2);
    m.vlan_tci = tci;
    m.tso      = 1'b1;
    m.mss      = MSS_W'(mss);
    m.hdr_len  = HDR_LEN_W'(hdr_len);
    m.vlan_ins = vins;
    m.ip_csum  = urange(0, 1);
    m.l4_csum  = urange(0, 1);
    m.seg      = 1'b1;
    m.ctx      = TSO_CTX_W'(ctx);
    ref_tso(pkt, hdr_len, mss, vins, m.vlan_tci, err_seg, end_early, sav_tab[q/2], WinBytes,
            BeatBytes, segs);
    jobs.delete();
    foreach (segs[i]) begin
      job_t j;
      j             = job_new();
      j.m           = m;
      j.m.seg_first = segs[i].first;
      j.m.seg_last  = segs[i].last;
      j.m.seg_idx   = SEG_IDX_W'(segs[i].idx);
      j.m.seg_off   = PKT_LEN_W'(segs[i].off);
      j.m.lane      = LANE_W'(segs[i].lane);
      j.m.len       = PKT_LEN_W'(segs[i].len);
      if (segs[i].flush) begin
        j.m.flush = 1'b1;
        j.m.epoch = q_epoch[q] + 1'b1;
        j.nodata  = 1;
      end
      // The end of a failed send: no data; after a first segment's failure txdma cuts it
      // only once txoff has reported that failure.
      if (segs[i].end_job) begin
        j.m.seg_end = 1'b1;
        j.nodata    = 1;
        j.wait_notice = segs[0].notice;
      end
      j.notice    = segs[i].notice;
      j.pkt       = segs[i].data;
      j.lane      = segs[i].lane;
      j.err       = segs[i].err;
      j.has_frame = segs[i].has_frame;
      j.frame     = segs[i].frame;
      j.has_cmpl  = segs[i].has_cmpl;
      j.cmpl      = cmpl_of(m, segs[i].status);
      jobs.push_back(j);
    end
  endtask

  task automatic add_send(bytes_t pkt, int unsigned hdr_len, int unsigned mss, bit vins,
                          int unsigned q, int unsigned ctx, int err_seg = -1, bit end_early = 0);
    job_t jobs[$];
    build_send(pkt, hdr_len, mss, vins, q, ctx, err_seg, end_early, jobs);
    foreach (jobs[i]) emit(jobs[i]);
  endtask

  // Largest MSS a header allows (the frame, tag included, within the maximum frame).
  function automatic int unsigned mss_max(int unsigned hdr_len, bit vins);
    return Cfg.max_frame_bytes - hdr_len - (vins ? 4 : 0);
  endfunction

  // A random header configuration for a large send.
  function automatic pkt_cfg_t tso_cfg_random();
    pkt_cfg_t c;
    c          = cfg_default();
    c.ntags    = (urange(0, 3) == 0) ? urange(1, 2) : 0;
    c.l3       = (urange(0, 2) == 0) ? L3_V6_K : L3_V4_K;
    c.ihl      = (urange(0, 2) == 0) ? urange(6, 15) : 5;
    c.tcp_doff = (urange(0, 2) == 0) ? urange(6, 12) : 5;
    if (c.l3 == L3_V6_K) begin
      int n;
      n = (urange(0, 2) == 0) ? urange(1, 2) : 0;
      for (int i = 0; i < n; i++) begin
        c.next.push_back((i == 0) ? 0 : 60);
        c.ext_len.push_back(urange(0, 1));
      end
    end
    return c;
  endfunction

  // A random payload length for an MSS: short, around the MSS, a short final segment, long.
  function automatic int unsigned pay_random(int unsigned mss, int unsigned max_pay);
    int unsigned r;
    int unsigned p;
    r = urange(0, 9);
    if (r == 0) p = urange(1, 8);
    else if (r <= 2) p = mss - 1 + urange(0, 2);
    else if (r <= 5) p = mss * urange(1, 4) + urange(1, 3);
    else if (r <= 8) p = urange(1, 6 * mss);
    else p = urange(1, max_pay);
    return (p < 1) ? 1 : p;
  endfunction

  // One random send on queue q and context ctx (with a read error now and then).
  task automatic random_send(int unsigned q, int unsigned ctx, int unsigned max_pay,
                             output job_t jobs[$]);
    pkt_cfg_t    c;
    bytes_t      pkt;
    int unsigned hdr_len;
    int unsigned mss;
    int unsigned pay;
    int unsigned nseg;
    int          err_seg;
    bit          vins;
    int unsigned hl;
    c    = tso_cfg_random();
    vins = (urange(0, 2) == 0);
    pkt  = tso_pkt(c, 1, hdr_len);
    mss  = urange(TSO_MIN_MSS, mss_max(hdr_len, vins));
    if (urange(0, 1) == 0) mss = mss_max(hdr_len, vins) - urange(0, 1);
    if (urange(0, 4) == 0) mss = urange(TSO_MIN_MSS, 200) | 1;
    pay     = pay_random(mss, max_pay);
    pkt     = tso_pkt(c, pay, hdr_len);
    nseg    = (pay + mss - 1) / mss;
    err_seg = (urange(0, 15) == 0) ? int'(urange(0, nseg - 1)) : -1;
    hl      = hdr_len;
    // Now and then a header length that disagrees with the TCP header: refused.
    // (txdma refuses a send without payload, so the payload stays at least one byte.)
    if ((urange(0, 20) == 0) && (pay > 8)) hl = hdr_len + ((urange(0, 1) == 0) ? 4 : -4);
    if (hl + mss + (vins ? 4 : 0) > Cfg.max_frame_bytes) mss = mss_max(hl, vins);
    build_send(pkt, hl, mss, vins, q, ctx, err_seg, urange(0, 1), jobs);
  endtask

  // Sends interleaved at segment boundaries with packets, refused sends and flushes. A
  // context freed by a send's last segment is the next one taken (reuse back to back).
  task automatic tso_mix(int nsends, int max_active, int pkt_pct, int unsigned max_pay);
    job_t pend[$];  // jobs not yet sent of the sends in progress, each send in order
    job_t one[$];
    int   free_ctx[$];
    int   act_list[$];
    int   started;
    started = 0;
    for (int c = 0; c < int'(NumCtx); c++) free_ctx.push_back(c);
    while ((started < nsends) || (act_list.size() != 0)) begin
      // Now and then an error stop, mostly of the queue of a send in progress: txoff
      // forgets nothing, so every send still gets all its frames and its completion.
      if (urange(0, 15) == 0) begin
        add_push(QOP_STOP, ((pend.size() != 0) && (urange(0, 3) != 0)) ?
                 32'(pend[urange(0, pend.size() - 1)].m.qid) : urange(0, NumQ - 1));
        n_mix_stops++;
      end
      if ((started < nsends) && (act_list.size() < max_active) && (free_ctx.size() != 0)
          && ((act_list.size() == 0) || (urange(0, 2) == 0))) begin
        int ctx;
        ctx = free_ctx.pop_back();
        random_send(urange(0, NumQ - 1), ctx, max_pay, one);
        if (one.size() == 0) $fatal(1, "tso_mix: a send without segments");
        foreach (one[i]) pend.push_back(one[i]);
        act_list.push_back(ctx);
        started++;
      end
      if (urange(0, 99) < pkt_pct) begin
        int r;
        r = urange(0, 9);
        if (r == 0) add_tso_bad(urange(0, NumQ - 1));
        else if (r == 1) add_flush(urange(0, NumQ - 1));
        else random_jobs(1);
      end else if (act_list.size() != 0) begin
        int   i;
        int   ctx;
        int   at;
        bit   more;
        job_t j;
        i    = urange(0, act_list.size() - 1);
        ctx  = act_list[i];
        at   = -1;
        more = 0;
        foreach (pend[k]) begin
          if (int'(pend[k].m.ctx) == ctx) begin
            if (at < 0) at = k;
            else more = 1;
          end
        end
        if (at < 0) $fatal(1, "tso_mix: context %0d has no job left", ctx);
        j = pend[at];
        pend.delete(at);
        emit(j);
        if (!more) begin
          act_list.delete(i);
          free_ctx.push_back(ctx);
        end
      end
    end
  endtask

  // A send whose queue is disabled or scrubbed after `keep` segments: txoff forgets it, and
  // its later segments (data or flush metas) are dropped silently, with no completion; the
  // context is then reused at once.
  task automatic forget_send(ebt_qop_e op, int unsigned keep, bit as_flush);
    job_t        jobs[$];
    pkt_cfg_t    c;
    bytes_t      pkt;
    int unsigned hdr_len;
    c   = cfg_default();
    pkt = tso_pkt(c, 5 * 100 + 7, hdr_len);
    build_send(pkt, hdr_len, 100, 0, 5, 0, -1, 0, jobs);
    foreach (jobs[i]) begin
      if (i == keep) add_push(op, 5);
      if (i >= keep) begin
        jobs[i].has_frame = 0;
        jobs[i].has_cmpl  = 0;
        if (as_flush) begin
          jobs[i].m.flush = 1'b1;
          jobs[i].nodata  = 1;
        end
      end
      emit(jobs[i]);
    end
    pkt = tso_pkt(c, 300, hdr_len);
    add_send(pkt, hdr_len, 128, 1, 5, 0);
  endtask

  // A send of six segments whose queue gets an error stop (QOP_STOP) before segment `keep`:
  // a stop makes txoff forget nothing (interface page, "Large sends (TSO)", txoff rules), so
  // every later segment is still built and sent and the send gets its one completion at its
  // last job, with the status of a segment that failed (err_seg, end_early as for
  // build_send). With dis_at > keep, the disable that must follow the stop comes before
  // segment dis_at: from there the send is forgotten, with no completion. The context is
  // then reused at once.
  task automatic stop_send(int unsigned keep, int unsigned dis_at, int err_seg, bit end_early);
    job_t        jobs[$];
    pkt_cfg_t    c;
    bytes_t      pkt;
    int unsigned hdr_len;
    int unsigned ctx;
    ctx = 1 % NumCtx;
    c   = cfg_default();
    pkt = tso_pkt(c, 5 * 100 + 7, hdr_len);
    build_send(pkt, hdr_len, 100, 0, 4, ctx, err_seg, end_early, jobs);
    foreach (jobs[i]) begin
      if (i == keep) add_push(QOP_STOP, 4);
      if (dis_at > keep && i == dis_at) add_push(QOP_DISABLE, 4);
      if (dis_at > keep && i >= dis_at) begin
        jobs[i].has_frame = 0;
        jobs[i].has_cmpl  = 0;
      end
      emit(jobs[i]);
    end
    n_stop_sends++;
    pkt = tso_pkt(c, 300, hdr_len);
    add_send(pkt, hdr_len, 128, 1, 4, ctx);
  endtask

  // Directed cases are listed first and run by one loop, so that the simulator compiles each
  // sequence once.
  typedef enum int {
    T_SEND,     // a large send of configuration c with `pay` payload bytes
    T_TSO_BAD,  // a send refused by txdma
    T_FORGET,   // a send whose queue is disabled or scrubbed in mid-send
    T_STOP,     // a send whose queue is stopped in mid-send (and disabled later)
    T_PKT,      // a packet of configuration c
    T_RAW       // a packet of raw_n random bytes
  } todo_kind_e;

  typedef struct {
    todo_kind_e  kind;
    pkt_cfg_t    c;
    int unsigned pay;
    int          hl_adj;      // header length given: the real one plus hl_adj,
    int unsigned hl_abs;      // or hl_abs when not zero
    int unsigned mss;         // zero: the largest the header allows
    bit          vins;
    int unsigned q;
    int unsigned ctx;
    int          err_seg;
    bit          end_early;
    bit          udp;         // the send's L4 is UDP (refused)
    bit          ip;
    bit          l4;
    ebt_qop_e    op;
    int unsigned keep;
    int unsigned dis_at;      // T_STOP: segment the disable after the stop precedes (0: none)
    bit          as_flush;
    int unsigned raw_n;
  } todo_t;

  todo_t todo[$];

  function automatic todo_t todo_new(todo_kind_e kind, pkt_cfg_t c);
    todo_t t;
    t.kind       = kind;
    t.c          = c;
    t.pay        = 0;
    t.hl_adj     = 0;
    t.hl_abs     = 0;
    t.mss        = 0;
    t.vins       = 0;
    t.q          = 0;
    t.ctx        = 0;
    t.err_seg    = -1;
    t.end_early = 0;
    t.udp        = 0;
    t.ip         = 0;
    t.l4         = 0;
    t.op         = QOP_DISABLE;
    t.keep       = 0;
    t.dis_at     = 0;
    t.as_flush   = 0;
    t.raw_n      = 0;
    return t;
  endfunction

  function automatic void todo_send(pkt_cfg_t c, int unsigned pay, int unsigned mss, bit vins,
                                    int unsigned q, int unsigned ctx, int err_seg = -1,
                                    bit end_early = 0, int hl_adj = 0, int unsigned hl_abs = 0,
                                    bit udp = 0);
    todo_t t;
    t            = todo_new(T_SEND, c);
    t.pay        = pay;
    t.mss        = mss;
    t.vins       = vins;
    t.q          = q;
    t.ctx        = ctx % NumCtx;
    t.err_seg    = err_seg;
    t.end_early = end_early;
    t.hl_adj     = hl_adj;
    t.hl_abs     = hl_abs;
    t.udp        = udp;
    todo.push_back(t);
  endfunction

  task automatic todo_run();
    while (todo.size() != 0) begin
      todo_t       t;
      bytes_t      pkt;
      int unsigned hl;
      int unsigned mss;
      pkt_cfg_t    c;
      t = todo.pop_front();
      c = t.c;
      case (t.kind)
        T_SEND: begin
          if (t.udp) begin
            c.l4      = 17;
            c.payload = t.pay;
            pkt       = build(c);
            hl        = pkt.size() - t.pay;
          end else begin
            pkt = tso_pkt(c, t.pay, hl);
          end
          hl  = (t.hl_abs != 0) ? t.hl_abs : hl + t.hl_adj;
          mss = (t.mss != 0) ? t.mss : mss_max(hl, t.vins);
          if (hl + mss + (t.vins ? 4 : 0) > Cfg.max_frame_bytes) mss = mss_max(hl, t.vins);
          add_send(pkt, hl, mss, t.vins, t.q, t.ctx, t.err_seg, t.end_early);
        end
        T_TSO_BAD: add_tso_bad(t.q);
        T_FORGET: forget_send(t.op, t.keep, t.as_flush);
        T_STOP: stop_send(t.keep, t.dis_at, t.err_seg, t.end_early);
        T_PKT: add_job(build(c), t.ip, t.l4, t.vins, 0, 0, 0, t.q);
        default: add_job(rand_bytes(t.raw_n), 0, 0, 0, 0, 0, 0, t.q);
      endcase
    end
  endtask

  // Directed large sends.
  task automatic tso_directed();
    pkt_cfg_t    c;
    todo_t       t;
    int unsigned pays[$];
    // IPv4 (with and without options, tags, insertion) and IPv6 (with extension headers).
    pays = '{1, 2, 63, 64, 1459, 1460, 1461, 2921, 10000};
    foreach (pays[i]) begin
      c = cfg_default();
      todo_send(c, pays[i], 1460, 0, 0, i);
      c.ihl      = 15;
      c.tcp_doff = 10;
      todo_send(c, pays[i], 0, 1, 1, i + 1);
      c       = cfg_default();
      c.l3    = L3_V6_K;
      c.ntags = i % 3;
      if (i % 2 == 1) begin
        c.next    = '{0, 60};
        c.ext_len = '{0, 1};
      end
      todo_send(c, pays[i], 1000 + 2 * i + 1, i % 2, 2, 0);
    end
    // 64 KB sends at 1460 and at an odd MSS.
    c = cfg_default();
    todo_send(c, 65536, 1460, 0, 3, NumCtx - 1);
    c         = cfg_default();
    c.l3      = L3_V6_K;
    c.next    = '{0};
    c.ext_len = '{1};
    todo_send(c, 65536 - 54, 1001, 1, 3, 0);
    // IPv6 with a routing header: every segment's checksum over the final destination
    // (type 2: its address; type 4: Segment List[0]); a type the offload does not take is
    // refused.
    c         = cfg_default();
    c.l3      = L3_V6_K;
    c.next    = '{43};
    c.ext_len = '{2};
    c.rh_type = 2;
    c.rh_left = 1;
    todo_send(c, 3001, 1000, 0, 2, 1);
    todo_send(c, 1461, 700, 1, 3, 2);
    c         = cfg_default();
    c.l3      = L3_V6_K;
    c.ntags   = 1;
    c.next    = '{0, 43};
    c.ext_len = '{0, 4};
    c.rh_type = 4;
    c.rh_left = 2;
    todo_send(c, 2921, 1001, 1, 4, 0);
    c         = cfg_default();
    c.l3      = L3_V6_K;
    c.next    = '{43};
    c.ext_len = '{2};
    c.rh_type = 0;
    c.rh_left = 1;
    todo_send(c, 900, 400, 0, 6, 1);
    // Small MSS, short final segments down to one byte.
    for (int n = 1; n <= 4; n++) begin
      c = cfg_default();
      todo_send(c, 64 * n + 1, 64, n % 2, 4, n);
      todo_send(c, 65 * n + 1, 65, 0, 4, n);
    end
    // Header mismatches: header length off by a word, UDP, IPv4 fragment, IPv6 fragment
    // header, not IP, header past the Compact window.
    c = cfg_default();
    todo_send(c, 500, 200, 0, 6, 0, -1, 0, 4);
    todo_send(c, 500, 200, 0, 6, 0, -1, 0, -4);
    todo_send(c, 500, 200, 1, 6, 0, -1, 0, 4);
    todo_send(c, 500, 200, 0, 6, 0, -1, 0, 0, 0, 1);
    c         = cfg_default();
    c.ip_frag = 1;
    todo_send(c, 500, 200, 0, 6, 1);
    c         = cfg_default();
    c.l3      = L3_V6_K;
    c.next    = '{44};
    c.ext_len = '{0};
    todo_send(c, 500, 200, 0, 6, 0);
    c    = cfg_default();
    c.l3 = L3_NONE_K;
    todo_send(c, 500, 200, 0, 6, 0, -1, 0, 0, 54);
    c         = cfg_default();
    c.l3      = L3_V6_K;
    c.ntags   = 2;
    c.next    = '{0, 60, 60};
    c.ext_len = '{3, 3, 3};
    todo_send(c, 700, 300, 1, 6, 0);
    // Refused by txdma.
    t   = todo_new(T_TSO_BAD, c);
    t.q = 6;
    todo.push_back(t);
    t.q = 7;
    todo.push_back(t);
    // Read errors in segment k: the send ended by txdma right after it, or its later
    // segments as data to its last; the completion comes with the send's last job.
    for (int k = 0; k < 3; k++) begin
      c = cfg_default();
      todo_send(c, 1000, 300, k % 2, 7, 0, k, 1);
      todo_send(c, 1000, 300, 0, 7, 0, k, 0);
    end
    // Queue disabled or scrubbed in mid-send; then the context is reused.
    for (int i = 0; i < 3; i++) begin
      t          = todo_new(T_FORGET, c);
      t.op       = (i == 2) ? QOP_SCRUB : QOP_DISABLE;
      t.keep     = i + 1;
      t.as_flush = (i == 1);
      todo.push_back(t);
    end
    // Queue stopped before the first segment, after it, in mid-send and before the last
    // segment; stopped after a failed segment (the send ended by txdma, or its later
    // segments dropped); a failure after the stop; a stop and later the disable.
    for (int i = 0; i < 8; i++) begin
      t           = todo_new(T_STOP, c);
      t.keep      = (i < 4) ? ((i == 3) ? 5 : 2 * i) : 2;
      t.err_seg   = (i == 4) ? 1 : (i == 5) ? 0 : (i == 6) ? 3 : -1;
      t.end_early = (i == 4);
      t.dis_at    = (i == 7) ? 4 : 0;
      todo.push_back(t);
    end
    // Context reuse back to back with the smallest segments.
    for (int i = 0; i < 4; i++) begin
      c = cfg_default();
      todo_send(c, 64 + i, 64, i % 2, i % NumQ, 0);
    end
    todo_run();
  endtask

  // Source address check on packets and sends: allowed and denied by MAC, by VLAN (tag
  // inserted, present, two tags), untagged with and without untagged_ok, check disabled.
  task automatic sav_directed();
    pkt_cfg_t c;
    todo_t    t;
    sav_tab[0] = sav_random(0);
    sav_tab[1] = sav_random(1);
    sav_tab[2] = sav_random(2);
    sav_tab[3] = sav_random(3);
    for (int pct = 0; pct <= 100; pct += 100) begin
      for (int f = 0; f < 4; f++) begin
        for (int t_n = 0; t_n <= 2; t_n++) begin
          c       = cfg_default();
          c.ntags = t_n;
          for (int v = 0; v < 4; v++) begin
            t      = todo_new(T_PKT, c);
            t.ip   = (v != 2);
            t.l4   = 1;
            t.vins = (v == 1) || (v == 3);
            t.q    = 2 * f + v % 2;
            todo.push_back(t);
          end
          todo_send(c, 900, 400, t_n % 2, 2 * f, f);
        end
      end
      sav_fit_pct = pct;
      todo_run();
    end
    // Short frames of a checked function.
    for (int n = 12; n <= 16; n++) begin
      t       = todo_new(T_RAW, c);
      t.raw_n = n;
      t.q     = 2 + (n % 2);
      todo.push_back(t);
    end
    todo_run();
    sav_fit_pct = 75;
  endtask
