// tb_txoff: unit test of ebt_txoff against the behavioural reference txoff_ref_pkg.
// Directed cases (TCP/UDP over IPv4 with options and IPv6 with extension headers, with and
// without offload, VLAN present and inserted, padding, UDP zero -> FFFF, malformed, too
// long, read error, stale and flushed jobs, TSO flag), then random jobs with random gaps
// and random port and completion back-pressure, then a latency and a throughput run.
// Checks every frame byte, every completion, the credit count, frame continuity on the port.
module tb_txoff #(
  parameter int unsigned CfgSel = 0
);

  import ebt_pkg::*;
  import txoff_ref_pkg::*;
  import txoff_pkt_pkg::*;

  localparam ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(CfgSel));
  localparam int unsigned DataW = Cfg.data_w;
  localparam int unsigned KeepW = DataW / 8;
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned RowBytes = 4 * BeatBytes;
  localparam int unsigned WinBytes = (RowBytes >= 128) ? RowBytes : 128;
  localparam int unsigned NumQ = 8;

  logic                      clk;
  logic                      rst_n;
  logic                      qcfg_valid;
  ebt_qcfg_t                 qcfg;
  logic                      meta_valid;
  logic                      meta_ready;
  ebt_tx_meta_t              meta;
  logic                      in_valid;
  logic                      in_ready;
  logic          [DataW-1:0] in_data;
  logic          [KeepW-1:0] in_keep;
  logic                      in_last;
  logic                      in_err;
  logic                      port_valid;
  logic                      port_ready;
  logic          [DataW-1:0] port_data;
  logic          [KeepW-1:0] port_keep;
  logic                      port_last;
  logic                      cmpl_valid;
  logic                      cmpl_ready;
  ebt_cmpl_req_t             cmpl;
  logic                      credit;

  ebt_txoff #(
    .Cfg (Cfg),
    .Port(0)
  ) u_dut (
    .core_clk              (clk),
    .core_rst_n            (rst_n),
    .qm_all_qcfg_valid     (qcfg_valid),
    .qm_all_qcfg           (qcfg),
    .txdma_txoff_meta_valid(meta_valid),
    .txdma_txoff_meta_ready(meta_ready),
    .txdma_txoff_meta      (meta),
    .txdma_txoff_valid     (in_valid),
    .txdma_txoff_ready     (in_ready),
    .txdma_txoff_data      (in_data),
    .txdma_txoff_keep      (in_keep),
    .txdma_txoff_last      (in_last),
    .txdma_txoff_err       (in_err),
    .txoff_port_valid      (port_valid),
    .txoff_port_ready      (port_ready),
    .txoff_port_data       (port_data),
    .txoff_port_keep       (port_keep),
    .txoff_port_last       (port_last),
    .txoff_cmpl_req_valid  (cmpl_valid),
    .txoff_cmpl_req_ready  (cmpl_ready),
    .txoff_cmpl_req        (cmpl),
    .txoff_txsched_credit  (credit)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  longint cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 3_000_000) $fatal(1, "tb_txoff: watchdog");
  end

  // ------------------------------------------------------------------------------------
  // Jobs and expectations
  // ------------------------------------------------------------------------------------
  typedef struct {
    ebt_tx_meta_t m;
    bytes_t       pkt;
    bit           err;
  } job_t;

  typedef struct {
    ebt_tx_status_e status;
    logic [QID_W-1:0] qid;
    logic [RING_IDX_W-1:0] idx;
    logic [DESC_CNT_W-1:0] cnt;
  } exp_cmpl_t;

  job_t meta_q[$];
  job_t data_q[$];
  bytes_t exp_frames[$];
  longint exp_lastin[$];  // cycle of the job's last beat in, per expected frame
  bit exp_frame_ok[$];  // the frame is expected (true) for the latency queue
  exp_cmpl_t exp_cmpls[$];
  int unsigned n_jobs;
  int unsigned n_frames;
  int unsigned n_cmpls;
  int unsigned n_credits;
  logic [EPOCH_W-1:0] q_epoch[NumQ];
  int unsigned in_gap_pct;
  int unsigned port_ready_pct;
  int unsigned cmpl_ready_pct;
  int lat_max;
  bit lat_on;

  // Queue the job and its expected result.
  task automatic add_job(bytes_t pkt, bit ip_cs, bit l4_cs, bit vins, bit tso, bit err, bit stale,
                         int unsigned q);
    job_t j;
    exp_t e;
    j.m = '0;
    j.m.qid = QID_W'(q);
    j.m.func = FUNC_W'(q / 2);
    j.m.epoch = stale ? q_epoch[q] + 1'b1 : q_epoch[q];
    j.m.seq = JOB_SEQ_W'(n_jobs);
    j.m.first_idx = RING_IDX_W'(rnd());
    j.m.desc_count = DESC_CNT_W'(urange(1, 16));
    j.m.len = PKT_LEN_W'(pkt.size());
    j.m.ip_csum = ip_cs;
    j.m.l4_csum = l4_cs;
    j.m.tso = tso;
    j.m.mss = tso ? 16'd1460 : 16'd0;
    j.m.hdr_len = tso ? 8'd54 : 8'd0;
    j.m.vlan_ins = vins;
    j.m.vlan_tci = VLAN_TCI_W'(rnd());
    j.m.flush = 1'b0;
    j.pkt = pkt;
    j.err = err;
    e =
      ref_process(pkt, ip_cs, l4_cs, vins, j.m.vlan_tci, err, stale, WinBytes, Cfg.max_frame_bytes);
    if (!e.silent) begin
      exp_cmpl_t c;
      c.status = e.status;
      c.qid    = j.m.qid;
      c.idx    = j.m.first_idx;
      c.cnt    = j.m.desc_count;
      exp_cmpls.push_back(c);
      if (e.status == TXS_OK) exp_frames.push_back(e.frame);
    end
    meta_q.push_back(j);
    data_q.push_back(j);
    n_jobs++;
  endtask

  task automatic add_flush(int unsigned q);
    job_t j;
    j.m       = '0;
    j.m.qid   = QID_W'(q);
    j.m.epoch = q_epoch[q] + 1'b1;
    j.m.flush = 1'b1;
    meta_q.push_back(j);
    n_jobs++;
  endtask

  // ------------------------------------------------------------------------------------
  // Drivers
  // ------------------------------------------------------------------------------------
  // Both drivers abandon their job when tb_reset is set (reset in the middle of traffic).
  bit tb_reset;

  initial begin
    meta_valid = 1'b0;
    meta       = '0;
    @(posedge rst_n);
    forever begin
      if (!tb_reset && (meta_q.size() != 0) && ((rnd() % 100) >= in_gap_pct)) begin
        meta_valid <= 1'b1;
        meta       <= meta_q[0].m;
        do @(posedge clk); while (!meta_ready && !tb_reset);
        if (!tb_reset) void'(meta_q.pop_front());
      end else begin
        meta_valid <= 1'b0;
        @(posedge clk);
      end
    end
  end

  longint last_in_cycle;

  initial begin
    in_valid = 1'b0;
    in_data  = '0;
    in_keep  = '0;
    in_last  = 1'b0;
    in_err   = 1'b0;
    @(posedge rst_n);
    @(posedge clk);
    forever begin
      if (tb_reset || (data_q.size() == 0)) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end else begin
        job_t j;
        int   nb;
        j  = data_q.pop_front();
        nb = (j.pkt.size() + BeatBytes - 1) / BeatBytes;
        for (int b = 0; b < nb; b++) begin
          while ((rnd() % 100) < in_gap_pct) begin
            in_valid <= 1'b0;
            @(posedge clk);
          end
          in_valid <= 1'b1;
          in_last  <= (b == nb - 1);
          in_err   <= j.err && (b == nb - 1);
          for (int k = 0; k < int'(BeatBytes); k++) begin
            int g;
            g = b * BeatBytes + k;
            in_data[8*k+:8] <= (g < j.pkt.size()) ? j.pkt[g] : 8'(rnd());
            in_keep[k]      <= (g < j.pkt.size());
          end
          do @(posedge clk); while (!in_ready && !tb_reset);
          if (tb_reset) break;
          if (b == nb - 1) last_in_cycle = cycle;
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------
  // Port monitor
  // ------------------------------------------------------------------------------------
  bytes_t cur_frame;
  bit     in_frame;
  longint frame_start_cycle;

  initial begin
    port_ready = 1'b0;
    cmpl_ready = 1'b0;
    forever begin
      @(posedge clk);
      port_ready <= (rnd() % 100) < port_ready_pct;
      cmpl_ready <= (rnd() % 100) < cmpl_ready_pct;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (in_frame && !port_valid) $fatal(1, "port: valid dropped inside a frame");
      if (port_valid && !in_frame && (cur_frame.size() == 0)) begin
        if (lat_on) begin
          int lat;
          lat = int'(cycle - last_in_cycle);
          if (lat > lat_max) lat_max = lat;
        end
      end
      if (port_valid && port_ready) begin
        bit seen_zero;
        seen_zero = 0;
        for (int k = 0; k < int'(KeepW); k++) begin
          if (port_keep[k]) begin
            if (seen_zero) $fatal(1, "port: keep not contiguous");
            cur_frame.push_back(port_data[8*k+:8]);
          end else begin
            seen_zero = 1;
          end
        end
        if (!port_last && (port_keep != '1)) $fatal(1, "port: partial beat before last");
        in_frame = !port_last;
        if (port_last) begin
          bytes_t e;
          if (exp_frames.size() == 0)
            $fatal(1, "port: unexpected frame of %0d bytes", cur_frame.size());
          e = exp_frames.pop_front();
          if (e.size() != cur_frame.size()) begin
            $fatal(1, "port: frame %0d has %0d bytes, expected %0d", n_frames, cur_frame.size(),
                   e.size());
          end
          foreach (e[i]) begin
            if (e[i] != cur_frame[i]) begin
              $fatal(1, "port: frame %0d byte %0d is %h, expected %h", n_frames, i, cur_frame[i],
                     e[i]);
            end
          end
          n_frames++;
          cur_frame.delete();
        end
      end
    end
  end

  // Completions and credits.
  always @(posedge clk) begin
    if (rst_n && cmpl_valid && cmpl_ready) begin
      ebt_tx_cmpl_t ent;
      exp_cmpl_t    c;
      ent = ebt_tx_cmpl_t'(cmpl.entry);
      if (exp_cmpls.size() == 0) $fatal(1, "cmpl: unexpected completion");
      c = exp_cmpls.pop_front();
      if ((ent.status != c.status) || (cmpl.qid != c.qid) || (ent.desc_idx != c.idx)
          || (ent.desc_count != 8'(c.cnt)) || ent.phase || cmpl.rx
          || (cmpl.func != FUNC_W'(c.qid / 2))) begin
        $fatal(1, "cmpl %0d: status %0d qid %0d idx %h cnt %0d, expected %0d %0d %h %0d", n_cmpls,
               ent.status, cmpl.qid, ent.desc_idx, ent.desc_count, c.status, c.qid, c.idx, c.cnt);
      end
      n_cmpls++;
    end
    if (rst_n && credit) n_credits++;
  end

  // ------------------------------------------------------------------------------------
  // Sequences
  // ------------------------------------------------------------------------------------
  task automatic set_epoch(int unsigned q, logic [EPOCH_W-1:0] ep);
    @(posedge clk);
    qcfg_valid <= 1'b1;
    qcfg       <= '0;
    qcfg.op    <= QOP_ENABLE;
    qcfg.qid   <= QID_W'(q);
    qcfg.epoch <= ep;
    @(posedge clk);
    qcfg_valid <= 1'b0;
    q_epoch[q] = ep;
  endtask

  // Reset in the middle of traffic: everything in flight is lost; the unit must then work
  // from a clean state (epochs programmed again).
  task automatic reset_mid_traffic(int unsigned after);
    repeat (after) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    tb_reset = 1;
    repeat (3) @(posedge clk);
    meta_q.delete();
    data_q.delete();
    exp_frames.delete();
    exp_cmpls.delete();
    cur_frame.delete();
    in_frame  = 0;
    n_jobs    = 0;
    n_credits = 0;
    rst_n <= 1'b1;
    @(posedge clk);
    tb_reset = 0;
    for (int q = 0; q < int'(NumQ); q++) set_epoch(q, EPOCH_W'(q + 7));
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while ((exp_frames.size() != 0) || (exp_cmpls.size() != 0) || (meta_q.size() != 0)
           || (data_q.size() != 0) || (n_credits != n_jobs)) begin
      @(posedge clk);
      guard++;
      if (guard > 200000) begin
        $fatal(1, "drain: %0d frames, %0d completions, %0d credits of %0d jobs outstanding",
               exp_frames.size(), exp_cmpls.size(), n_credits, n_jobs);
      end
    end
  endtask

  function automatic bytes_t rand_bytes(int unsigned n);
    bytes_t b;
    for (int unsigned i = 0; i < n; i++) b.push_back(8'(rnd()));
    return b;
  endfunction

  // One packet of a configuration, with every offload combination of interest.
  task automatic add_cfg(pkt_cfg_t c, bit ip_cs, bit l4_cs, bit vins);
    add_job(build(c), ip_cs, l4_cs, vins, 1'b0, 1'b0, 1'b0, rnd() % NumQ);
  endtask

  task automatic directed();
    pkt_cfg_t c;
    // TCP and UDP over IPv4, with and without options and offload.
    for (int l4 = 0; l4 < 2; l4++) begin
      for (int ihl = 5; ihl <= 15; ihl += 5) begin
        c          = cfg_default();
        c.l4       = l4 ? 17 : 6;
        c.ihl      = ihl;
        c.tcp_doff = (ihl == 15) ? 15 : 5;
        add_cfg(c, 1, 1, 0);
        add_cfg(c, 0, 1, 0);
        add_cfg(c, 1, 0, 0);
        add_cfg(c, 0, 0, 0);
        add_cfg(c, 1, 1, 1);
      end
    end
    // IPv6 with 0..4 extension headers, TCP and UDP.
    for (int l4 = 0; l4 < 2; l4++) begin
      for (int n = 0; n <= 4; n++) begin
        c    = cfg_default();
        c.l3 = L3_V6_K;
        c.l4 = l4 ? 17 : 6;
        for (int i = 0; i < n; i++) begin
          c.next.push_back((i == 0) ? 0 : (i == 1) ? 60 : (i == 2) ? 43 : 60);
          c.ext_len.push_back((i == 2) ? 2 : 0);
        end
        add_cfg(c, 0, 1, 0);
        add_cfg(c, 0, 1, 1);
        add_cfg(c, 1, 1, 0);  // IPv4 header checksum on IPv6: malformed
      end
    end
    // Extension headers reaching past the header window (malformed on Compact only).
    c         = cfg_default();
    c.l3      = L3_V6_K;
    c.ntags   = 2;
    c.next    = '{0, 60, 43};
    c.ext_len = '{2, 2, 2};
    add_cfg(c, 0, 1, 0);
    // IPv6 fragment header and IPv4 fragment: no L4 checksum possible.
    c         = cfg_default();
    c.l3      = L3_V6_K;
    c.next    = '{44};
    c.ext_len = '{0};
    add_cfg(c, 0, 1, 0);
    add_cfg(c, 0, 0, 0);
    c         = cfg_default();
    c.ip_frag = 1;
    add_cfg(c, 1, 0, 0);
    add_cfg(c, 1, 1, 0);
    // VLAN tags present, and inserted in front of them.
    for (int t = 1; t <= 2; t++) begin
      c       = cfg_default();
      c.ntags = t;
      add_cfg(c, 1, 1, 0);
      add_cfg(c, 1, 1, 1);
      c.l3 = L3_V6_K;
      c.l4 = 17;
      add_cfg(c, 0, 1, 0);
    end
    // UDP results of zero, sent as FFFF.
    for (int v = 0; v < 2; v++) begin
      c          = cfg_default();
      c.l3       = v ? L3_V6_K : L3_V4_K;
      c.l4       = 17;
      c.udp_zero = 1;
      c.payload  = 30;
      add_cfg(c, 0, 1, 0);
      add_cfg(c, 1, 1, 1);
      c.payload = 600;
      add_cfg(c, 0, 1, 0);
    end
    // Short frames, padded.
    c         = cfg_default();
    c.l4      = 17;
    c.payload = 4;
    add_cfg(c, 1, 1, 0);
    add_cfg(c, 0, 0, 0);
    add_job(rand_bytes(1), 0, 0, 0, 0, 0, 0, 1);
    add_job(rand_bytes(14), 0, 0, 0, 0, 0, 0, 1);
    add_job(rand_bytes(42), 0, 0, 1, 0, 0, 0, 1);
    add_job(rand_bytes(59), 0, 0, 0, 0, 0, 0, 1);
    add_job(rand_bytes(60), 0, 0, 0, 0, 0, 0, 1);
    // Malformed requests.
    c         = cfg_default();
    c.l3      = L3_NONE_K;
    c.payload = 50;
    add_cfg(c, 0, 1, 0);
    add_cfg(c, 1, 0, 0);
    add_cfg(c, 0, 0, 1);  // no offload: sent as it is
    for (int f = int'(FAULT_IHL4); f <= int'(FAULT_TRUNC); f++) begin
      c       = cfg_default();
      c.fault = fault_e'(f);
      c.l4    = (f == int'(FAULT_UDP_LEN)) ? 17 : 6;
      add_cfg(c, 1, 1, 0);
      add_cfg(c, 1, 0, 0);
      c.payload = 1400;
      add_cfg(c, 0, 1, 0);
    end
    add_job(rand_bytes(10), 0, 0, 1, 0, 0, 0, 2);  // VLAN insertion into a runt
    // Lengths around the maximum frame, with and without insertion and TSO.
    c         = cfg_default();
    c.payload = 1518 - 54;
    add_cfg(c, 1, 1, 0);
    add_cfg(c, 1, 1, 1);
    c.payload = 1522 - 54;
    add_cfg(c, 1, 1, 0);
    add_cfg(c, 1, 1, 1);
    c.payload = 1523 - 54;
    add_cfg(c, 1, 1, 0);
    add_job(build(c), 1, 1, 0, 1, 0, 0, 3);  // TSO flag, too long
    c.payload = 1000;
    add_job(build(c), 1, 1, 0, 1, 0, 0, 3);  // TSO flag, sent as one frame
    add_job(rand_bytes(3000), 0, 0, 0, 0, 0, 0, 3);
    // Read errors, stale and flushed jobs.
    c = cfg_default();
    add_job(build(c), 1, 1, 0, 0, 1, 0, 4);
    c.payload = 1600;
    add_job(build(c), 1, 1, 0, 0, 1, 0, 4);
    c.payload = 10;
    add_job(build(c), 0, 0, 0, 0, 1, 0, 4);
    add_job(build(c), 1, 1, 0, 0, 0, 1, 5);
    c.payload = 900;
    add_job(build(c), 1, 1, 1, 0, 0, 1, 5);
    add_flush(5);
    add_cfg(c, 1, 1, 0);
    // Every length from 1 to 4 beats past the window, with insertion, no offload.
    for (int n = 1; n <= int'(WinBytes + 4 * BeatBytes); n++) begin
      add_job(rand_bytes(n), 0, 0, n % 2, 0, 0, 0, 6);
    end
  endtask

  task automatic random_jobs(int n);
    for (int i = 0; i < n; i++) begin
      pkt_cfg_t c;
      int       r;
      c = cfg_random(1400);
      r = urange(0, 99);
      if (r < 3) begin
        add_flush(rnd() % NumQ);
      end else begin
        add_job(build(c), urange(0, 3) != 0, urange(0, 3) != 0, urange(0, 3) == 0, urange(0, 20
                ) == 0, urange(0, 40) == 0, urange(0, 40) == 0, rnd() % NumQ);
      end
    end
  endtask

  int unsigned seed;

  initial begin
    qcfg_valid     = 1'b0;
    qcfg           = '0;
    in_gap_pct     = 0;
    port_ready_pct = 100;
    cmpl_ready_pct = 100;
    n_jobs         = 0;
    n_frames       = 0;
    n_cmpls        = 0;
    n_credits      = 0;
    lat_max        = 0;
    lat_on         = 0;
    cycle          = 0;
    in_frame       = 0;
    tb_reset       = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = seed * 32'h9E3779B9 + 32'h1234567;
    if (rng == 0) rng = 1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int q = 0; q < int'(NumQ); q++) set_epoch(q, EPOCH_W'(q + 3));

    // Directed, full rate, then with back-pressure.
    directed();
    drain();
    $display("directed: %0d jobs, %0d frames", n_jobs, n_frames);
    in_gap_pct     = 20;
    port_ready_pct = 60;
    cmpl_ready_pct = 70;
    directed();
    drain();
    $display("directed with back-pressure: %0d jobs, %0d frames", n_jobs, n_frames);

    // Random jobs, random gaps and back-pressure.
    for (int phase = 0; phase < 4; phase++) begin
      in_gap_pct     = (phase == 0) ? 0 : urange(0, 30);
      port_ready_pct = (phase == 0) ? 100 : urange(30, 100);
      cmpl_ready_pct = (phase == 0) ? 100 : urange(20, 100);
      random_jobs(400);
      drain();
      // An epoch change in between: jobs of the old epoch are stale from now on.
      set_epoch(phase % NumQ, q_epoch[phase%NumQ] + 1'b1);
    end
    $display("random: %0d jobs, %0d frames, %0d completions", n_jobs, n_frames, n_cmpls);

    // Reset with jobs in flight, then directed traffic again.
    in_gap_pct     = 10;
    port_ready_pct = 50;
    random_jobs(200);
    reset_mid_traffic(300 + rnd() % 200);
    in_gap_pct     = 0;
    port_ready_pct = 100;
    directed();
    drain();
    $display("after reset under traffic: %0d jobs checked again", n_jobs);

    // Latency: one frame at a time, port ready.
    in_gap_pct     = 0;
    port_ready_pct = 100;
    cmpl_ready_pct = 100;
    repeat (10) @(posedge clk);
    lat_on = 1;
    for (int i = 0; i < 60; i++) begin
      pkt_cfg_t c;
      c = cfg_random(1400);
      if (i % 3 == 0) c.payload = urange(0, 20);
      // Frames that end in the last window beat, or just past the window.
      if (i % 5 == 1) c = cfg_default();
      if (i % 5 == 1) c.payload = WinBytes - 54 - urange(0, 8);
      if (i % 5 == 2) c = cfg_default();
      if (i % 5 == 2) c.payload = WinBytes - 54 + urange(1, 8);
      add_job(build(c), 1, 1, i % 2, 0, 0, 0, 7);
      drain();
      repeat (5) @(posedge clk);
    end
    lat_on = 0;
    $display("latency: last beat in to frame valid at the port, at most %0d cycles", lat_max);
    if ((CfgSel == 0) && (lat_max > 24))
      $fatal(1, "latency %0d above the 24-cycle budget", lat_max);

    // Throughput: 1518-byte TCP frames with both checksums, back to back.
    begin
      longint   t0;
      longint   t1;
      int       beats;
      pkt_cfg_t c;
      c         = cfg_default();
      c.payload = 1518 - 54;
      beats     = 0;
      for (int i = 0; i < 100; i++) begin
        add_cfg(c, 1, 1, 0);
        beats += (1518 + BeatBytes - 1) / BeatBytes;
      end
      wait (in_valid);
      t0 = cycle;
      wait (data_q.size() == 0);
      @(posedge clk);
      while (!(in_valid && in_ready && in_last)) @(posedge clk);
      t1 = cycle;
      drain();
      $display("throughput: %0d beats in %0d cycles (%0d%% of one beat per cycle)", beats,
               t1 - t0 + 1, 100 * beats / int'(t1 - t0 + 1));
      if (100 * beats / int'(t1 - t0 + 1) < 95) $fatal(1, "input below the core rate");
    end

    if (n_credits != n_jobs) $fatal(1, "credits %0d, jobs %0d", n_credits, n_jobs);
    $display("%0d jobs, %0d frames checked, %0d completions checked", n_jobs, n_frames, n_cmpls);
    $display("TEST PASSED");
    $finish;
  end

endmodule
