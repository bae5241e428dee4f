// ebt_host_drv: the driver's side of the host programming model, on top of the AXI4-Lite
// driver and the host memory.
// Function: PF resource assignment, queue setup per "Queue setup sequence" of the host
//           programming model (QSEL window, rings, completion ring, vector and moderation,
//           enable, poll Q_STATUS.enabled), RSS key and table, filter entries, MSI vectors;
//           writes TX buffers (any byte alignment, gathered over up to 16 descriptors) and TX
//           descriptors, posts RX buffers, rings doorbells; polls completion rings by phase
//           bit, reads RX buffers back and hands every completion to the scoreboard; captures
//           MSI writes (it is an AXI listener) and checks their data. Each prediction is made
//           by the model before the doorbell that exposes the packet. PF settings of the
//           source address check (SAV_*) and the transmit scheduler (TXS_*), TX queue
//           counters; every large send posted is written to +tx_sends=FILE (header, MSS,
//           payload, expected outcome) for the Python recheck.
class ebt_host_drv extends ebt_axi_listener;
  ebt_tb_cfg cfg;
  ebt_axil_drv axil;
  ebt_mem mem;
  ebt_rng rng;
  ebt_nic_model model;
  ebt_scoreboard sb;
  ebt_cov cov;
  ebt_order_mon omon;

  bit [63:0] next_free[int];  // bump allocator per function
  bit [63:0] free_chunks[int][int][$];  // function, chunk size log2 -> free chunks
  ebt_chunk_list tx_chunks[int][$];  // abs TX queue -> per packet chunks
  ebt_q_state active[$];  // queues the poller watches
  bit poll_on = 0;
  int poll_gap = 8;  // cycles between sweeps
  bit auto_repost = 1;  // repost one RX buffer per consumed buffer
  bit reuse_chunks = 1;  // 0: every buffer posted is memory no buffer used before
  bit cq_arm = 1;  // CQDB with the arm bit after each sweep
  ebt_msi_rec msis[$];
  int msi_cnt[int][int];
  longint unsigned n_reg_err = 0;
  bit trace = 0;  // +trace_reg: print every register access
  int sends_fd = 0;  // +tx_sends=FILE: every large send posted, for dv/py/recheck_tx.py
  int n_sends = 0;
  int last_send_id = -1;  // id in that file of the last large send posted
  int next_cuts[$];  // interior cut points of the next tx_post (else random)
  int model_cap_fd = 0;  // +tx_model_capture=FILE: the model's predicted frames, same format

  function new(ebt_tb_cfg c, ebt_axil_drv a, ebt_mem m, ebt_rng r, ebt_nic_model md,
               ebt_scoreboard s, ebt_cov cv, ebt_order_mon om);
    cfg   = c;
    axil  = a;
    mem   = m;
    rng   = r;
    model = md;
    sb    = s;
    cov   = cv;
    omon  = om;
    trace = $test$plusargs("trace_reg");
    begin
      string fn;
      if ($value$plusargs("tx_sends=%s", fn)) begin
        sends_fd = $fopen(fn, "w");
        if (sends_fd == 0) $fatal(1, "host: cannot open %s (+tx_sends)", fn);
        $fdisplay(sends_fd, "# send <id> <port> <queue> <mss> <hdr_len> <vlan_ins> <tci> %s",
                  "<expect> <packet hex>; expect <id> <all|none|prefix:K>");
      end
      // The model's frames as a capture: the Python recheck run on it checks the model.
      if ($value$plusargs("tx_model_capture=%s", fn)) begin
        model_cap_fd = $fopen(fn, "w");
        if (model_cap_fd == 0) $fatal(1, "host: cannot open %s (+tx_model_capture)", fn);
      end
    end
  endfunction

  function void close();
    if (sends_fd != 0) $fclose(sends_fd);
    if (model_cap_fd != 0) $fclose(model_cap_fd);
    sends_fd     = 0;
    model_cap_fd = 0;
  endfunction

  // Large-send file: what the wire must show of send `id` (all segments, none, or exactly
  // the first k: "prefix:k"), overriding the expectation written when it was posted.
  function void sends_expect(int id, string what);
    if (sends_fd == 0) return;
    $fdisplay(sends_fd, "expect %0d %s", id, what);
    $fflush(sends_fd);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Address map of host memory: function f owns a 256 MB window above 4 GB, so every
  // request's address tells the function it belongs to.
  // ---------------------------------------------------------------------------------------
  static function bit [63:0] fn_base(int f);
    return 64'h0000_0040_0000_0000 + (64'(f) << 28);
  endfunction

  static function int fn_of_addr(bit [63:0] a);
    if (a < 64'h0000_0040_0000_0000) return -1;
    return int'((a - 64'h0000_0040_0000_0000) >> 28);
  endfunction

  static function bit [63:0] msi_addr(int f, int v);
    return fn_base(f) + 64'h0FF0_0000 + 64'(v * 16);
  endfunction

  static function bit [31:0] msi_data(int f, int v);
    return 32'hE000_0000 | (32'(f) << 8) | 32'(v);
  endfunction

  function bit [63:0] alloc(int f, int unsigned bytes, int unsigned align = 64);
    bit [63:0] a;
    if (!next_free.exists(f)) next_free[f] = fn_base(f) + 64'h1000;
    a            = (next_free[f] + 64'(align) - 1) & ~(64'(align) - 1);
    next_free[f] = a + 64'(bytes) + 64'(64 * rng.range(0, 3));
    if (next_free[f] >= fn_base(f) + 64'h0FF0_0000)
      $fatal(1, "host: memory of function %0d full", f);
    return a;
  endfunction

  // Chunk of 2^lg bytes, aligned to itself, recycled through a free list.
  function bit [63:0] get_chunk(int f, int lg);
    if (free_chunks.exists(f) && free_chunks[f].exists(lg) && free_chunks[f][lg].size() > 0)
      return free_chunks[f][lg].pop_front();
    return alloc(f, 1 << lg, 1 << lg);
  endfunction

  function void put_chunk(int f, int lg, bit [63:0] a);
    if (reuse_chunks) free_chunks[f][lg].push_back(a);
  endfunction

  // Reset hook: queues, buffers in use and MSIs of before a reset of the block are forgotten;
  // memory is never reused (the allocator continues), so no old byte can pass for a new one.
  function void reset();
    free_chunks.delete();
    tx_chunks.delete();
    active.delete();
    poll_on = 0;
    msis.delete();
    msi_cnt.delete();
  endfunction

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  task reg_wr(int f, int off, bit [31:0] d, bit [1:0] exp_resp = 2'b00);
    bit [1:0] r;
    axil.write(32'(f) * 32'h1000 + 32'(off), d, r);
    if (trace) $display("[%0d] host: wr page %0d +%03h = %08h -> %0d", g_cycle, f, off, d, r);
    if (r != exp_resp) begin
      n_reg_err++;
      $fatal(1, "host: write page %0d offset %03h answered %0d, expected %0d", f, off, r, exp_resp);
    end
  endtask

  task reg_rd(int f, int off, output bit [31:0] d, input bit [1:0] exp_resp = 2'b00);
    bit [1:0] r;
    axil.read(32'(f) * 32'h1000 + 32'(off), d, r);
    if (trace) $display("[%0d] host: rd page %0d +%03h = %08h -> %0d", g_cycle, f, off, d, r);
    if (r != exp_resp) begin
      n_reg_err++;
      $fatal(1, "host: read page %0d offset %03h answered %0d, expected %0d", f, off, r, exp_resp);
    end
  endtask

  // A write and a read of function f's page overlapped on the register port (the read's AR
  // lag cycles after the write's AW and W); both must answer OKAY.
  task reg_wr_rd(int f, int woff, bit [31:0] wd, int roff, int lag, output bit [31:0] rd);
    bit [1:0] wr;
    bit [1:0] rr;
    axil.write_read(32'(f) * 32'h1000 + 32'(woff), wd, 32'(f) * 32'h1000 + 32'(roff), lag, wr, rd,
                    rr);
    if (wr != 2'b00 || rr != 2'b00) begin
      n_reg_err++;
      $fatal(1, "host: write page %0d offset %03h with read %03h answered %0d/%0d", f, woff, roff,
             wr, rr);
    end
  endtask

  // Two writes overlapped on the register port (page f1 offset off1, then page f2 offset
  // off2, the second's AW and W lag cycles after the first was accepted); both must answer
  // OKAY.
  task reg_wr_pair(int f1, int off1, bit [31:0] d1, int f2, int off2, bit [31:0] d2, int lag);
    bit [1:0] r1;
    bit [1:0] r2;
    axil.write_pair(32'(f1) * 32'h1000 + 32'(off1), d1, 32'(f2) * 32'h1000 + 32'(off2), d2, lag, r1,
                    r2);
    if (trace)
      $display(
        "[%0d] host: wr page %0d +%03h = %08h, page %0d +%03h = %08h -> %0d/%0d",
        g_cycle,
        f1,
        off1,
        d1,
        f2,
        off2,
        d2,
        r1,
        r2
      );
    if (r1 != 2'b00 || r2 != 2'b00) begin
      n_reg_err++;
      $fatal(1, "host: writes page %0d offset %03h and page %0d offset %03h answered %0d/%0d", f1,
             off1, f2, off2, r1, r2);
    end
  endtask

  // PF: assign queues, stream ID and enable to function f.
  task pf_assign(int f, int txq_base, int txq_count, int rxq_base, int rxq_count,
                 bit [15:0] stream_id);
    ebt_fn_state s;
    s = model.fn[f];
    reg_wr(0, R_FSEL, 32'(f));
    reg_wr(0, R_FN_TXQ, (32'(txq_count) << 16) | 32'(txq_base));
    reg_wr(0, R_FN_RXQ, (32'(rxq_count) << 16) | 32'(rxq_base));
    reg_wr(0, R_FN_STREAM, 32'(stream_id));
    reg_wr(0, R_FN_CFG, 32'h1);
    s.enable    = 1;
    s.txq_base  = txq_base;
    s.txq_count = txq_count;
    s.rxq_base  = rxq_base;
    s.rxq_count = rxq_count;
    s.stream_id = stream_id;
    if (omon != null) omon.stream_id[f] = stream_id;
  endtask

  // PF: RX buffer cells of the shared buffer: the common pool's size, and for each listed
  // function its guaranteed quota and common-pool limit.
  task pf_rx_buffer(int pool_cells, int quota_cells, int pool_limit, int funcs[$]);
    reg_wr(0, R_RXB_POOL_SIZE, 32'(pool_cells));
    foreach (funcs[i]) begin
      reg_wr(0, R_FSEL, 32'(funcs[i]));
      reg_wr(0, R_RXB_QUOTA, 32'(quota_cells));
      reg_wr(0, R_RXB_POOL, 32'(pool_limit));
    end
  endtask

  // PF: source check of function f's transmit (SAV_*): entries i < 4 of allowed source MACs
  // ({valid, MAC}) and VLAN IDs ({valid, VLAN ID}), absent entries written zero, then
  // SAV_CTRL with check enable and untagged allowed.
  task pf_sav(int f, bit en, bit untagged, bit [48:0] mac_ent[$], bit [12:0] vid_ent[$]);
    ebt_sav_set s;
    s = model.fn[f].sav;
    reg_wr(0, R_FSEL, 32'(f));
    for (int i = 0; i < int'(ebt_pkg::SAV_MACS); i++) begin
      bit [48:0] m;
      m = (i < mac_ent.size()) ? mac_ent[i] : '0;
      reg_wr(0, R_SAV_MAC_LO + 8 * i, m[31:0]);
      reg_wr(0, R_SAV_MAC_HI + 8 * i, (32'(m[48]) << 31) | 32'(m[47:32]));
      s.mac[i]       = m[47:0];
      s.mac_valid[i] = m[48];
    end
    for (int i = 0; i < int'(ebt_pkg::SAV_VLANS); i++) begin
      bit [12:0] v;
      v = (i < vid_ent.size()) ? vid_ent[i] : '0;
      reg_wr(0, R_SAV_VLAN + 4 * i, (32'(v[12]) << 31) | 32'(v[11:0]));
      s.vid[i]       = v[11:0];
      s.vid_valid[i] = v[12];
    end
    pf_sav_ctrl(f, en, untagged);
  endtask

  // PF: SAV_CTRL of function f alone (check enable, untagged allowed).
  task pf_sav_ctrl(int f, bit en, bit untagged);
    reg_wr(0, R_FSEL, 32'(f));
    reg_wr(0, R_SAV_CTRL, (32'(untagged) << 1) | 32'(en));
    model.fn[f].sav.enable      = en;
    model.fn[f].sav.untagged_ok = untagged;
  endtask

  // PF: transmit scheduler settings of function f on port p (TXS_RATE with its unlimited
  // bit, TXS_BURST, TXS_WEIGHT), and the port's refill period (TXS_PERIOD).
  task pf_txs(int f, int p, bit unlimited, int unsigned rate, int unsigned burst,
              int unsigned weight);
    reg_wr(0, R_FSEL, 32'(f));
    reg_wr(0, R_TXS_RATE + 32 * p, (32'(unlimited) << 31) | 32'(rate[23:0]));
    reg_wr(0, R_TXS_BURST + 32 * p, 32'(burst[23:0]));
    reg_wr(0, R_TXS_WEIGHT + 32 * p, 32'(weight[15:0]));
    model.txs.unlimited[p][f] = unlimited;
    model.txs.rate[p][f]      = rate;
    model.txs.burst[p][f]     = burst;
    model.txs.weight[p][f]    = weight;
  endtask

  task pf_txs_period(int p, int unsigned cycles);
    reg_wr(0, R_TXS_PERIOD + 32 * p, 32'(cycles[15:0]));
    model.txs.period[p] = cycles;
  endtask

  // Function f's counters of its TX queue rel (STATS_QSEL window; each _LO read latches _HI).
  task stats_q_tx(int f, int rel, output longint unsigned pkts, output longint unsigned bytes,
                  output longint unsigned errs);
    bit [31:0] lo;
    bit [31:0] hi;
    reg_wr(f, R_STATS_QSEL, 32'(rel));
    reg_rd(f, R_STATS_Q_TX_PKTS_LO, lo);
    reg_rd(f, R_STATS_Q_TX_PKTS_LO + 4, hi);
    pkts = {hi, lo};
    reg_rd(f, R_STATS_Q_TX_BYTES_LO, lo);
    reg_rd(f, R_STATS_Q_TX_BYTES_LO + 4, hi);
    bytes = {hi, lo};
    reg_rd(f, R_STATS_Q_TX_ERRORS_LO, lo);
    reg_rd(f, R_STATS_Q_TX_ERRORS_LO + 4, hi);
    errs = {hi, lo};
  endtask

  task pf_set_defq(int f, int rel_q);
    reg_wr(0, R_FSEL, 32'(f));
    reg_wr(0, R_RX_DEFQ, 32'(rel_q));
    model.fn[f].def_rxq = rel_q;
  endtask

  task pf_set_rx_miss(bit to_pf);
    reg_wr(0, R_RX_MISS, 32'(to_pf));
    model.rx_miss_pf = to_pf;
  endtask

  task pf_filter_add(bit [47:0] mac, bit match_vlan, bit [11:0] vid, bit [63:0] map);
    bit [31:0] st;
    int t;
    reg_wr(0, R_FILT_MAC_LO, mac[31:0]);
    reg_wr(0, R_FILT_MAC_HI, (32'(match_vlan) << 28) | (32'(vid) << 16) | 32'(mac[47:32]));
    reg_wr(0, R_FILT_MAP_LO, map[31:0]);
    reg_wr(0, R_FILT_MAP_HI, map[63:32]);
    reg_wr(0, R_FILT_CMD, 32'h1);
    t = 0;
    do begin
      reg_rd(0, R_FILT_CMD, st);
      if (++t > 200) $fatal(1, "host: filter command stays busy");
    end while (st[31]);
    if (st[17:16] != 0) $fatal(1, "host: filter add of %012h failed, status %0d", mac, st[17:16]);
    model.filt_add(mac, match_vlan, vid, map);
  endtask

  // Function f: RSS key (40 bytes), indirection table of function-relative queues, enable,
  // in the register map's sequence: RSS_CTRL cleared first when the call disables RSS, key
  // and table written into the shadow copy, RSS_COMMIT (the shadow becomes the active copy
  // in one cycle, so every frame uses the old or the new key and table), then RSS_CTRL.
  task set_rss(int f, const ref byte unsigned key[40], const ref int ind[128], input bit en);
    if (!en) begin
      reg_wr(f, R_RSS_CTRL, 32'h0);
      model.fn[f].rss_en = 0;
    end
    for (int i = 0; i < 10; i++)
      reg_wr(f, R_RSS_KEY + 4 * i, {key[4*i], key[4*i+1], key[4*i+2], key[4*i+3]});
    for (int w = 0; w < int'(cfg.rss_table) / 2; w++)
      reg_wr(f, R_RSS_IND + 4 * w, (32'(ind[2*w+1]) << 16) | 32'(ind[2*w]));
    reg_wr(f, R_RSS_COMMIT, 32'h1);
    model.fn[f].rss_key = key;
    model.fn[f].rss_ind = ind;
    reg_wr(f, R_RSS_CTRL, 32'(en));
    model.fn[f].rss_en = en;
  endtask

  task msi_setup(int f, int v, bit mask = 0);
    bit [63:0] a;
    a = msi_addr(f, v);
    reg_wr(f, R_MSI_ADDR_LO + 16 * v, a[31:0]);
    reg_wr(f, R_MSI_ADDR_HI + 16 * v, a[63:32]);
    reg_wr(f, R_MSI_DATA + 16 * v, msi_data(f, v));
    reg_wr(f, R_MSI_CTRL + 16 * v, 32'(mask));
    if (omon != null) omon.msi_vec[a] = (f << 4) | v;
  endtask

  localparam int Q_EN_WAIT = 0;
  localparam int Q_EN_NOWAIT = 1;
  localparam int Q_CFG_ONLY = 2;

  // Queue setup sequence, steps 2 and 3, for function f's queue rel. Rings are allocated
  // unless ring_at / cq_at give their bases (a test reusing a ring's memory). en_mode
  // Q_EN_WAIT writes Q_CTRL and polls Q_STATUS.enabled; Q_EN_NOWAIT returns right after the
  // Q_CTRL write; Q_CFG_ONLY writes the configuration without Q_CTRL (a test that enables
  // the queue itself and reads the enable's progress).
  task q_setup(int f, int rel, bit rx, int ring_log2, int cq_log2, int port_or_buf_log2, int vec,
               int mod_count, int mod_timer, output ebt_q_state qs, input bit [63:0] ring_at = 0,
               input bit [63:0] cq_at = 0, input int en_mode = Q_EN_WAIT);
    bit [31:0] st;
    int t;
    int abs_q;
    qs           = new();
    qs.rx        = rx;
    qs.func      = f;
    qs.rel       = rel;
    abs_q        = (rx ? model.fn[f].rxq_base : model.fn[f].txq_base) + rel;
    qs.abs_q     = abs_q;
    qs.ring_log2 = ring_log2;
    qs.cq_log2   = cq_log2;
    qs.ring_base = (ring_at != 0) ? ring_at : alloc(f, (1 << ring_log2) * (rx ? 8 : 16), 64);
    qs.cq_base   = (cq_at != 0) ? cq_at : alloc(f, (1 << cq_log2) * 16, 64);
    for (int i = 0; i < (1 << cq_log2); i++) mem.wr128(qs.cq_base + 64'(16 * i), 128'h0);
    if (rx) qs.buf_log2 = port_or_buf_log2;
    else qs.port = port_or_buf_log2;
    qs.vector      = vec;
    qs.mod_count   = mod_count;
    qs.mod_timer   = mod_timer;
    qs.prod        = 0;
    qs.cq_cons     = 0;
    qs.desc_cons   = 0;
    qs.rx_next_idx = 0;
    reg_wr(f, R_QSEL, (32'(rx) << 16) | 32'(rel));
    reg_wr(f, R_Q_RING_LO, qs.ring_base[31:0]);
    reg_wr(f, R_Q_RING_HI, qs.ring_base[63:32]);
    reg_wr(f, R_Q_RING_SIZE, 32'(ring_log2));
    reg_wr(f, R_Q_CQ_LO, qs.cq_base[31:0]);
    reg_wr(f, R_Q_CQ_HI, qs.cq_base[63:32]);
    reg_wr(f, R_Q_CQ_SIZE, 32'(cq_log2));
    reg_wr(f, R_Q_IRQ, (32'(mod_timer) << 16) | (32'(mod_count) << 8) | 32'(vec));
    reg_wr(f, R_Q_OPT, rx ? (32'(port_or_buf_log2) << 16) : 32'(port_or_buf_log2));
    if (en_mode != Q_CFG_ONLY) reg_wr(f, R_Q_CTRL, 32'h1);
    t = 0;
    while (en_mode == Q_EN_WAIT) begin
      reg_rd(f, R_Q_STATUS, st);
      if (st[0]) break;
      if (++t > 500) $fatal(1, "host: queue %0d/%0d of function %0d never enabled", rx, rel, f);
    end
    qs.enabled = 1;
    if (rx) model.rxq[abs_q] = qs;
    else model.txq[abs_q] = qs;
    if (omon != null) omon.add_queue(qs);
    active.push_back(qs);
  endtask

  // The host's side of an enable of queue qs on the rings and registers it has (from its
  // error state, Q_CTRL written by the caller): producer, consumer and completion indices
  // from zero, the completion ring cleared, no error. The descriptors are posted afresh.
  function void q_restart(ebt_q_state qs);
    for (int i = 0; i < (1 << qs.cq_log2); i++) mem.wr128(qs.cq_base + 64'(16 * i), 128'h0);
    qs.prod        = 0;
    qs.cq_cons     = 0;
    qs.desc_cons   = 0;
    qs.rx_next_idx = 0;
    qs.error       = 0;
    qs.enabled     = 1;
    if (tx_chunks.exists(qs.abs_q)) tx_chunks.delete(qs.abs_q);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Transmit
  // ---------------------------------------------------------------------------------------
  // The prediction of a packet about to be posted at qs.prod: the model's frames and
  // completion to the scoreboard, a large send to the +tx_sends file for the Python recheck,
  // the model's frames to the model capture. Used by tx_post and by posts through the driver.
  function ebt_tx_expect tx_expect(ebt_q_state qs, const ref byte unsigned pkt[$],
                                   input ebt_pkg::ebt_tx_desc_t d0, int nbuf, string name);
    ebt_tx_expect e;
    e       = model.predict_tx(qs.func, qs.abs_q, pkt, d0, nbuf, qs.prod);
    e.name  = name;
    e.rel_q = qs.rel;
    sb.add_tx(e);
    if (cov != null) cov.sample_tx_req(d0, nbuf);
    // A tunneled packet: its own record, which the recheck decodes from the descriptor.
    if (e.tun != null) ebt_tun_hdr::record(sends_fd, e, qs.abs_q, cfg, d0, pkt);
    if (d0.tso && e.tun == null && sends_fd != 0) begin
      last_send_id = n_sends++;
      $fwrite(sends_fd, "send %0d %0d %0d %0d %0d %0d %04h %s ", last_send_id, e.port, qs.abs_q,
              d0.mss, d0.hdr_len, d0.vlan_ins, d0.vlan_tci,
              (e.status == ebt_pkg::TXS_OK) ? "all" : "none");
      foreach (pkt[i]) $fwrite(sends_fd, "%02x", pkt[i]);
      $fwrite(sends_fd, "\n");
      $fflush(sends_fd);
    end
    if (model_cap_fd != 0) begin
      foreach (e.frames[k]) begin
        $fwrite(model_cap_fd, "%0d ", e.port);
        foreach (e.frames[k].data[i]) $fwrite(model_cap_fd, "%02x", e.frames[k].data[i]);
        $fwrite(model_cap_fd, "\n");
      end
      $fflush(model_cap_fd);
    end
    return e;
  endfunction

  // Write one packet (nbuf buffers at random byte offsets) and its descriptors; the model
  // predicts it now. The doorbell is rung separately (tx_doorbell) so packets can batch.
  task tx_post(ebt_q_state qs, const ref byte unsigned pkt[$], input ebt_pkg::ebt_tx_desc_t d0,
               int nbuf, string name = "");
    int cut[$];
    int n;
    int pos;
    ebt_chunk_list cl;
    if (nbuf < 1) nbuf = 1;
    if (nbuf > pkt.size()) nbuf = pkt.size();
    // Wait for ring space (completions free it). The packets posted so far are rung first:
    // a caller that rings only now and then would otherwise wait for completions of packets
    // the block was never told of.
    if (((qs.prod - qs.desc_cons) & 16'hFFFF) + nbuf > (1 << qs.ring_log2)) tx_doorbell(qs);
    while (((qs.prod - qs.desc_cons) & 16'hFFFF) + nbuf > (1 << qs.ring_log2))
      @(negedge axil.vif.clk);
    // Cut points: nbuf pieces, each at least one byte.
    cut = {};
    if (next_cuts.size() > 0) begin
      cut       = next_cuts;
      nbuf      = cut.size() + 1;
      next_cuts = {};
    end else begin
      for (int i = 1; i < nbuf; i++) cut.push_back(rng.range(1, pkt.size() - 1));
    end
    cut.sort();
    cut.push_front(0);
    cut.push_back(pkt.size());
    for (int i = 1; i < cut.size(); i++) if (cut[i] <= cut[i-1]) cut[i] = cut[i-1] + 1;
    while (cut[cut.size()-1] > pkt.size()) begin
      void'(cut.pop_back());
      cut.push_back(pkt.size());
    end
    // Cuts bumped up to the end would leave empty pieces there (a zero-length descriptor,
    // which stops the queue): pull them back below the end, keeping every piece non-empty.
    for (int i = cut.size() - 2; i >= 1; i--) if (cut[i] >= cut[i+1]) cut[i] = cut[i+1] - 1;
    cl = new();
    void'(tx_expect(qs, pkt, d0, nbuf, name));
    for (int i = 0; i < nbuf; i++) begin
      ebt_pkg::ebt_tx_desc_t d;
      bit [63:0] ch;
      bit [63:0] a;
      int off;
      int lg;
      byte unsigned piece[$];
      n = cut[i+1] - cut[i];
      if (n > 65535) $fatal(1, "host: buffer of %0d bytes (descriptor length is 16 bits)", n);
      lg    = (n > 1984) ? 17 : 11;
      ch    = get_chunk(qs.func, lg);
      off   = rng.range(0, 63);
      a     = ch + 64'(off);
      piece = pkt[cut[i]:cut[i+1]-1];
      mem.wr_bytes(a, piece);
      cl.a.push_back(ch);
      cl.lg.push_back(lg);
      d      = (i == 0) ? d0 : '0;
      d.addr = a;
      d.len  = 16'(n);
      d.eop  = (i == nbuf - 1);
      mem.wr128(qs.ring_base + 64'(16 * (qs.prod & ((1 << qs.ring_log2) - 1))), 128'(d));
      qs.prod = (qs.prod + 1) & 16'hFFFF;
    end
    tx_chunks[qs.abs_q].push_back(cl);
  endtask

  task tx_doorbell(ebt_q_state qs);
    db_write(qs, R_TXDB);
  endtask

  // A queue's doorbells rung by several threads reach the block in the order they are
  // written: each waits until the queue's previous doorbell is answered and then writes the
  // producer index as it is at that time, so the block never sees the producer step back.
  local task db_write(ebt_q_state qs, int off);
    while (qs.db_busy) @(negedge axil.vif.clk);
    qs.db_busy = 1;
    reg_wr(qs.func, off, (32'(qs.rel) << 16) | 32'(qs.prod));
    qs.db_busy = 0;
  endtask

  // ---------------------------------------------------------------------------------------
  // Receive
  // ---------------------------------------------------------------------------------------
  function int rx_space(ebt_q_state qs);
    return (1 << qs.ring_log2) - ((qs.prod - qs.desc_cons) & 16'hFFFF);
  endfunction

  // Post n buffers (descriptors only; call rx_doorbell after).
  function void rx_post(ebt_q_state qs, int n);
    for (int i = 0; i < n; i++) begin
      bit [63:0] b;
      b = get_chunk(qs.func, qs.buf_log2);
      mem.wr_le(qs.ring_base + 64'(8 * (qs.prod & ((1 << qs.ring_log2) - 1))), b, 8);
      qs.prod = (qs.prod + 1) & 16'hFFFF;
    end
  endfunction

  task rx_doorbell(ebt_q_state qs);
    db_write(qs, R_RXDB);
  endtask

  // ---------------------------------------------------------------------------------------
  // Completion polling
  // ---------------------------------------------------------------------------------------
  // Consume every completion ready on queue qs; returns how many.
  task poll_queue(ebt_q_state qs, output int n);
    bit [127:0] e;
    bit [63:0] a;
    bit exp_phase;
    n = 0;
    forever begin
      a         = qs.cq_base + 64'(16 * (qs.cq_cons & ((1 << qs.cq_log2) - 1)));
      e         = mem.rd128(a);
      exp_phase = ((qs.cq_cons >> qs.cq_log2) & 1) == 0;
      if (e[127] != exp_phase) break;
      if (qs.rx) consume_rx(qs, e, a);
      else consume_tx(qs, e);
      qs.cq_cons = (qs.cq_cons + 1) & 16'hFFFF;
      n++;
    end
  endtask

  local function void consume_tx(ebt_q_state qs, bit [127:0] e);
    ebt_pkg::ebt_tx_cmpl_t c;
    ebt_chunk_list cl;
    c = e;
    sb.tx_cmpl(qs.abs_q, e);
    qs.desc_cons = (qs.desc_cons + int'(c.desc_count)) & 16'hFFFF;
    if (tx_chunks.exists(qs.abs_q) && tx_chunks[qs.abs_q].size() > 0) begin
      cl = tx_chunks[qs.abs_q].pop_front();
      foreach (cl.a[i]) put_chunk(qs.func, cl.lg[i], cl.a[i]);
    end
  endfunction

  local function void consume_rx(ebt_q_state qs, bit [127:0] e, bit [63:0] cq_addr);
    ebt_pkg::ebt_rx_cmpl_t c;
    byte unsigned data[$];
    int left;
    int bsz;
    longint awc;
    c    = e;
    bsz  = 1 << qs.buf_log2;
    left = int'(c.length);
    data = {};
    for (int i = 0; i < int'(c.buf_count); i++) begin
      bit [63:0] b;
      int n;
      byte unsigned part[$];
      b =
        mem.rd_le(qs.ring_base + 64'(8 * ((int'(c.desc_idx) + i) & ((1 << qs.ring_log2) - 1))), 8);
      b[5:0] = 0;
      n = (left > bsz) ? bsz : left;
      if (n > 0) begin
        mem.rd_bytes(b, n, part);
        foreach (part[k]) data.push_back(part[k]);
      end
      left -= n;
      put_chunk(qs.func, qs.buf_log2, b);
    end
    awc = (omon != null) ? omon.cq_aw_cycle(cq_addr) : 0;
    sb.rx_cmpl(qs.abs_q, e, data, awc, (omon != null) ? omon.pay_wait(cq_addr) : 0, qs);
    qs.desc_cons = (qs.desc_cons + int'(c.buf_count)) & 16'hFFFF;
  endfunction

  // Poller: sweeps the active queues, consumes completions, reposts RX buffers and sends
  // the completion-ring doorbell (with re-arm) for every queue that had completions.
  task poll_loop();
    int n;
    poll_on = 1;
    forever begin
      repeat (poll_gap) @(negedge axil.vif.clk);
      if (!poll_on) continue;
      foreach (active[i]) begin
        if (!active[i].enabled) continue;  // a test took the queue away (reset, disable)
        poll_queue(active[i], n);
        if (n == 0) continue;
        if (active[i].rx && auto_repost) begin
          rx_post(active[i], rx_space(active[i]));
          rx_doorbell(active[i]);
        end
        if (cq_arm)
          reg_wr(active[i].func, R_CQDB,
                 (32'(1) << 31) | (32'(active[i].rx) << 30) |
                           (32'(active[i].rel) << 16) | 32'(active[i].cq_cons));
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // MSI capture
  // ---------------------------------------------------------------------------------------
  virtual function void on_w_done(ebt_axi_txn t);
    int f;
    int v;
    bit [63:0] base;
    f = fn_of_addr(t.addr);
    if (f < 0 || f >= int'(cfg.num_func)) return;
    base = fn_base(f) + 64'h0FF0_0000;
    if (t.addr < base || t.addr >= base + 64'h100) return;
    v = int'((t.addr - base) >> 4);
    begin
      ebt_msi_rec r = new();
      int lane;
      lane     = int'(t.addr[5:0]) & (int'(cfg.beat_bytes) - 1);
      r.func   = f;
      r.vector = v;
      r.data   = t.wdata[0][8*lane+:32];
      r.cycle  = t.hs_cycle;
      msis.push_back(r);
      if (!msi_cnt.exists(f) || !msi_cnt[f].exists(v)) msi_cnt[f][v] = 0;
      msi_cnt[f][v]++;
      if (r.data != msi_data(f, v))
        $fatal(
          1,
          "host: MSI of function %0d vector %0d carries %h, expected %h",
          f,
          v,
          r.data,
          msi_data(
            f, v
          )
        );
      if (t.len != 0 || t.wstrb[0][lane+:4] != 4'hF)
        $fatal(1, "host: MSI write is not one 32-bit beat (len %0d)", t.len);
    end
  endfunction

  function int msi_total(int f, int v);
    if (!msi_cnt.exists(f) || !msi_cnt[f].exists(v)) return 0;
    return msi_cnt[f][v];
  endfunction
endclass
