// tb_txoff: unit test of ebt_txoff against the behavioural reference txoff_ref_pkg.
// Directed cases (TCP/UDP over IPv4 with options and IPv6 with extension headers, with and
// without offload, VLAN present and inserted, padding, UDP zero -> FFFF, malformed, too
// long, read error, stale and flushed jobs, TSO flag, large sends, their queue disabled,
// scrubbed or stopped in mid-send), then random jobs and sends (with error stops) with
// random gaps and random port and completion back-pressure, then a latency and a
// throughput run.
// Checks every frame byte, every completion, the credit count, frame continuity on the port.
module tb_txoff #(
  parameter int unsigned CfgSel = 0
);

  import ebt_pkg::*;
  import txoff_ref_pkg::*;
  import txoff_pkt_pkg::*;
  import txoff_tun_pkg::*;

  localparam ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(CfgSel));
  localparam int unsigned DataW = Cfg.data_w;
  localparam int unsigned KeepW = DataW / 8;
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned RowBytes = 4 * BeatBytes;
  localparam int unsigned WinBytes = (RowBytes >= 128) ? RowBytes : 128;
  localparam int unsigned NumQ = 8;

  logic                          clk;
  logic                          rst_n;
  logic                          qcfg_valid;
  ebt_qcfg_t                     qcfg;
  logic                          meta_valid;
  logic                          meta_ready;
  ebt_tx_meta_t                  meta;
  logic                          in_valid;
  logic                          in_ready;
  logic             [ DataW-1:0] in_data;
  logic             [ KeepW-1:0] in_keep;
  logic                          in_last;
  logic                          in_err;
  logic                          in_flush;
  logic                          fail_valid;
  ebt_tx_seg_fail_t              fail;
  logic                          port_valid;
  logic                          port_ready;
  logic             [ DataW-1:0] port_data;
  logic             [ KeepW-1:0] port_keep;
  logic                          port_last;
  logic                          cmpl_valid;
  logic                          cmpl_ready;
  ebt_cmpl_req_t                 cmpl;
  logic                          credit;
  logic                          sav_req_valid;
  logic             [FUNC_W-1:0] sav_req_func;
  ebt_sav_entry_t                sav_rsp;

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
    .txdma_txoff_flush     (in_flush),
    .txoff_port_valid      (port_valid),
    .txoff_port_ready      (port_ready),
    .txoff_port_data       (port_data),
    .txoff_port_keep       (port_keep),
    .txoff_port_last       (port_last),
    .txoff_sav_req_valid   (sav_req_valid),
    .txoff_sav_req_func    (sav_req_func),
    .sav_txoff_rsp         (sav_rsp),
    .txoff_cmpl_req_valid  (cmpl_valid),
    .txoff_cmpl_req_ready  (cmpl_ready),
    .txoff_cmpl_req        (cmpl),
    .txoff_txsched_credit  (credit),
    .txoff_txdma_fail_valid(fail_valid),
    .txoff_txdma_fail      (fail)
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
    ebt_tx_status_e status;
    logic [QID_W-1:0] qid;
    logic [RING_IDX_W-1:0] idx;
    logic [DESC_CNT_W-1:0] cnt;
    int unsigned job;  // the job that carries it: its meta is taken before the completion
  } exp_cmpl_t;

  // One job (or a queue configuration push, in job order) and what it must produce.
  typedef struct {
    ebt_tx_meta_t m;
    bytes_t       pkt;          // data bytes, the first at lane `lane` of the first beat
    int unsigned  lane;
    bit           err;
    bit           nodata;       // flush or refused send: meta only
    bit           flush_end;    // flushed after its meta: the last beat carries flush
    bit           notice;       // a failed first segment: txoff reports the send's failure
    bit           wait_notice;  // the end of a failed send: offered after that report
    int unsigned  wait_n;       // reports that must have been seen before its meta
    bit           push;         // not a job: a queue configuration push
    ebt_qcfg_t    qc;
    bit           has_frame;
    bytes_t       frame;
    bit           has_cmpl;
    exp_cmpl_t    cmpl;
  } job_t;

  job_t meta_q[$];
  job_t data_q[$];
  bytes_t exp_frames[$];
  exp_cmpl_t exp_cmpls[$];
  ebt_tx_seg_fail_t exp_fails[$];  // failure reports expected, in job order
  int unsigned n_fail_exp;  // reports expected so far
  int unsigned n_fail_seen;
  int unsigned n_metas;  // metas taken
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

  // Source address check table of the test's functions (func = queue / 2), answered
  // SAV_LAT cycles after each lookup.
  ebt_sav_entry_t sav_tab[NumQ/2];
  ebt_sav_entry_t sav_pipe[SAV_LAT];

  always @(posedge clk) begin
    sav_pipe[0] <= sav_req_valid ? sav_tab[sav_req_func] : ebt_sav_entry_t'(32'(rnd()));
    for (int i = 1; i < int'(SAV_LAT); i++) sav_pipe[i] <= sav_pipe[i-1];
  end
  assign sav_rsp = sav_pipe[SAV_LAT-1];

  function automatic job_t job_new();
    job_t j;
    j.m           = '0;
    j.pkt         = {};
    j.lane        = 0;
    j.err         = 0;
    j.nodata      = 0;
    j.flush_end   = 0;
    j.notice      = 0;
    j.wait_notice = 0;
    j.wait_n      = 0;
    j.push        = 0;
    j.qc          = '0;
    j.has_frame   = 0;
    j.frame       = {};
    j.has_cmpl    = 0;
    j.cmpl        = '{status: TXS_OK, qid: '0, idx: '0, cnt: '0, job: 0};
    return j;
  endfunction

  // Queue a job: meta, data and its expectations, in job order.
  task automatic emit(job_t j);
    j.m.seq = JOB_SEQ_W'(n_jobs);
    if (!j.push && j.notice) begin
      exp_fails.push_back('{ctx: j.m.ctx, seq: j.m.seq});
      n_fail_exp++;
    end
    if (j.wait_notice) j.wait_n = n_fail_exp;
    meta_q.push_back(j);
    if (j.push) return;
    if (!j.nodata) data_q.push_back(j);
    if (j.has_frame) exp_frames.push_back(j.frame);
    if (j.has_cmpl) begin
      j.cmpl.job = n_jobs;
      exp_cmpls.push_back(j.cmpl);
    end
    n_jobs++;
  endtask

  function automatic exp_cmpl_t cmpl_of(ebt_tx_meta_t m, ebt_tx_status_e st);
    exp_cmpl_t c;
    c.status = st;
    c.qid    = m.qid;
    c.idx    = m.first_idx;
    c.cnt    = m.desc_count;
    c.job    = 0;
    return c;
  endfunction

  function automatic ebt_tx_meta_t meta_base(int unsigned q);
    ebt_tx_meta_t m;
    m            = '0;
    m.qid        = QID_W'(q);
    m.func       = FUNC_W'(q / 2);
    m.epoch      = q_epoch[q];
    m.first_idx  = RING_IDX_W'(rnd());
    m.desc_count = DESC_CNT_W'(urange(1, 16));
    m.vlan_tci   = VLAN_TCI_W'(rnd());
    return m;
  endfunction

  // Queue the job and its expected result. A stale job is what txdma sends for a job of a
  // disabled queue: a flush meta.
  task automatic add_job(bytes_t pkt, bit ip_cs, bit l4_cs, bit vins, bit tso, bit err, bit stale,
                         int unsigned q);
    job_t        j;
    exp_t        e;
    logic [15:0] tci;
    if (stale) begin
      add_flush(q);
      return;
    end
    j            = job_new();
    j.m          = meta_base(q);
    j.m.len      = PKT_LEN_W'(pkt.size());
    j.m.ip_csum  = ip_cs;
    j.m.l4_csum  = l4_cs;
    j.m.tso      = tso;
    j.m.mss      = tso ? 16'd1460 : 16'd0;
    j.m.hdr_len  = tso ? 8'd54 : 8'd0;
    j.m.vlan_ins = vins;
    tci          = j.m.vlan_tci;
    sav_fit(pkt, tci, vins, q / 2);
    j.m.vlan_tci = tci;
    j.pkt = pkt;
    j.err = err;
    e = ref_process(pkt, ip_cs, l4_cs, vins, j.m.vlan_tci, err, 0, WinBytes, Cfg.max_frame_bytes);
    if ((e.status == TXS_OK) && sav_denied(
        vins ? vlan_insert(pkt, j.m.vlan_tci) : pkt, sav_tab[q/2]
      )) begin
      e.status = TXS_SRC_DENIED;
    end
    j.has_cmpl  = 1;
    j.cmpl      = cmpl_of(j.m, e.status);
    j.has_frame = (e.status == TXS_OK);
    j.frame     = e.frame;
    emit(j);
  endtask

  // A packet that txdma flushed after its meta (its queue disabled or scrubbed while its
  // reads were walked): its data ends with flush; it is dropped with no completion.
  task automatic add_late_flush(bytes_t pkt, int unsigned q);
    job_t j;
    j           = job_new();
    j.m         = meta_base(q);
    j.m.len     = PKT_LEN_W'(pkt.size());
    j.m.ip_csum = 1'b1;
    j.m.l4_csum = 1'b1;
    j.pkt       = pkt;
    j.flush_end = 1;
    emit(j);
  endtask

  task automatic add_flush(int unsigned q);
    job_t j;
    j         = job_new();
    j.m       = meta_base(q);
    j.m.epoch = q_epoch[q] + 1'b1;
    j.m.flush = 1'b1;
    j.nodata  = 1;
    emit(j);
  endtask

  // A large send refused by txdma: one meta with tso_bad, completed as TSO_BAD.
  task automatic add_tso_bad(int unsigned q);
    job_t j;
    j             = job_new();
    j.m           = meta_base(q);
    j.m.tso       = 1'b1;
    j.m.tso_bad   = 1'b1;
    j.m.seg       = urange(0, 1);
    j.m.seg_first = j.m.seg;
    j.m.ctx       = TSO_CTX_W'(rnd());
    j.m.mss       = 16'(rnd());
    j.m.hdr_len   = 8'(rnd());
    j.nodata      = 1;
    j.has_cmpl    = 1;
    j.cmpl        = cmpl_of(j.m, TXS_TSO_BAD);
    emit(j);
  endtask

  // A queue configuration push in job order (a disable makes txoff forget the queue's send).
  task automatic add_push(ebt_qop_e op, int unsigned q);
    job_t j;
    j          = job_new();
    j.push     = 1;
    j.qc       = '0;
    j.qc.op    = op;
    j.qc.qid   = QID_W'(q);
    j.qc.epoch = q_epoch[q];
    emit(j);
  endtask

  `include "tb_txoff_tso.svh"
  `include "tb_txoff_tun.svh"

  // ------------------------------------------------------------------------------------
  // Drivers
  // ------------------------------------------------------------------------------------
  // Both drivers abandon their job when tb_reset is set (reset in the middle of traffic).
  bit tb_reset;

  // The scheduler's job credits (interface page, "Transmit path"): at most
  // Cfg.tx_jobs_port jobs of the port are in txoff. The count is read before this cycle's
  // update, so a meta is offered only while one more job still fits.
  int unsigned jobs_in_txoff;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) jobs_in_txoff <= 0;
    else jobs_in_txoff <= jobs_in_txoff + 32'(meta_valid && meta_ready) - 32'(credit);
  end

  initial begin
    meta_valid = 1'b0;
    meta       = '0;
    @(posedge rst_n);
    forever begin
      if (!tb_reset && (meta_q.size() != 0) && meta_q[0].push) begin
        meta_valid <= 1'b0;
        qcfg_valid <= 1'b1;
        qcfg       <= meta_q[0].qc;
        @(posedge clk);
        qcfg_valid <= 1'b0;
        void'(meta_q.pop_front());
      end else if (!tb_reset && (meta_q.size() != 0) && ((rnd() % 100) >= in_gap_pct)
                   && (jobs_in_txoff + 1 < Cfg.tx_jobs_port)
                   && (meta_q[0].wait_n <= n_fail_seen)) begin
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
  longint lastin_q[$];  // cycle of the last beat in of each job that has a frame
  bit seg_lat_on;
  int seg_lat_max;
  longint seg_t_first;  // first frame beat of the measured send
  longint seg_t_last;  // last frame beat so far

  initial begin
    in_valid = 1'b0;
    in_data  = '0;
    in_keep  = '0;
    in_last  = 1'b0;
    in_err   = 1'b0;
    in_flush = 1'b0;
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
        nb = (j.lane + j.pkt.size() + BeatBytes - 1) / BeatBytes;
        for (int b = 0; b < nb; b++) begin
          while ((rnd() % 100) < in_gap_pct) begin
            in_valid <= 1'b0;
            @(posedge clk);
          end
          in_valid <= 1'b1;
          in_last  <= (b == nb - 1);
          in_err   <= j.err && (b == nb - 1);
          in_flush <= j.flush_end && (b == nb - 1);
          for (int k = 0; k < int'(BeatBytes); k++) begin
            int g;
            g = b * BeatBytes + k - j.lane;
            in_data[8*k+:8] <= (g >= 0 && g < j.pkt.size()) ? j.pkt[g] : 8'(rnd());
            in_keep[k]      <= (g >= 0 && g < j.pkt.size());
          end
          do @(posedge clk); while (!in_ready && !tb_reset);
          if (tb_reset) break;
          if (b == nb - 1) begin
            last_in_cycle = cycle;
            if (j.has_frame) lastin_q.push_back(cycle);
          end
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
      if (port_valid && port_ready && !in_frame) begin
        // First beat of a frame: latency from its job's last beat in.
        if (lastin_q.size() != 0) begin
          int lat;
          lat = int'(cycle - lastin_q.pop_front());
          if (seg_lat_on && (lat > seg_lat_max)) seg_lat_max = lat;
        end
        if (seg_lat_on && (seg_t_first < 0)) seg_t_first = cycle;
      end
      if (port_valid && port_ready && port_last) seg_t_last = cycle;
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
      // A send completes at its last job, never before that job reaches txoff.
      if (c.job >= n_metas) begin
        $fatal(1, "cmpl %0d: status %0d qid %0d before its job %0d was taken (%0d taken)", n_cmpls,
               ent.status, cmpl.qid, c.job, n_metas);
      end
      if ((ent.status != c.status) || (cmpl.qid != c.qid) || (ent.desc_idx != c.idx)
          || (ent.desc_count != 8'(c.cnt)) || ent.phase || cmpl.rx
          || (cmpl.func != FUNC_W'(c.qid / 2))) begin
        $fatal(1, "cmpl %0d: status %0d qid %0d idx %h cnt %0d, expected %0d %0d %h %0d", n_cmpls,
               ent.status, cmpl.qid, ent.desc_idx, ent.desc_count, c.status, c.qid, c.idx, c.cnt);
      end
      n_cmpls++;
    end
    if (rst_n && credit) n_credits++;
    if (rst_n && meta_valid && meta_ready) n_metas++;
    // Failure reports of first segments, in job order.
    if (rst_n && fail_valid) begin
      if (exp_fails.size() == 0)
        $fatal(1, "fail: unexpected report ctx %0d seq %0d", fail.ctx, fail.seq);
      if (exp_fails[0] != fail) begin
        $fatal(1, "fail: report ctx %0d seq %0d, expected %0d %0d", fail.ctx, fail.seq,
               exp_fails[0].ctx, exp_fails[0].seq);
      end
      void'(exp_fails.pop_front());
      n_fail_seen++;
    end
  end

  // ------------------------------------------------------------------------------------
  // Sequences
  // ------------------------------------------------------------------------------------
  task automatic set_epoch(int unsigned q, logic [EPOCH_W-1:0] ep);
    q_epoch[q] = ep;
    add_push(QOP_ENABLE, q);
    while (meta_q.size() != 0) @(posedge clk);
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
    exp_fails.delete();
    n_fail_exp  = 0;
    n_fail_seen = 0;
    n_metas     = 0;
    lastin_q.delete();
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
           || (data_q.size() != 0) || (n_credits != n_jobs) || (exp_fails.size() != 0)) begin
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
    // Routing headers: the pseudo-header's destination is the final one (RFC 8200, section
    // 8.1). Segments left 0: the header's destination; type 2 (one address) and type 4
    // (Segment List[0]) with segments left: that address; another type, a type 4 without
    // an address or a second routing header with segments left: malformed.
    for (int l4 = 0; l4 < 2; l4++) begin
      for (int k = 0; k < 9; k++) begin
        c         = cfg_default();
        c.l3      = L3_V6_K;
        c.l4      = l4 ? 17 : 6;
        c.next    = '{43};
        c.ext_len = '{2};
        c.rh_type = 2;
        c.rh_left = (k == 0) ? 0 : 1;
        case (k)
          2: begin
            c.next    = '{0, 43};
            c.ext_len = '{0, 4};
            c.rh_type = 4;
            c.rh_left = 2;
          end
          3: begin
            c.ext_len = '{0};
            c.rh_type = 4;
          end
          4: c.rh_type = 0;
          5: c.rh_type = 3;
          6: begin
            c.next    = '{43, 60, 43};
            c.ext_len = '{2, 0, 2};
          end
          7: begin
            c.ntags    = 2;
            c.udp_zero = 1;
          end
          8: begin
            c.next    = '{43, 60};
            c.ext_len = '{2, 0};
            c.payload = 700;
          end
          default: ;
        endcase
        add_cfg(c, 0, 1, 0);
        add_cfg(c, 0, 1, 1);
        add_cfg(c, 0, 0, 0);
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
    // Jobs flushed after their meta (queue disabled while their reads were walked): dropped
    // with no completion, between packets that complete.
    for (int n = 0; n < 4; n++) begin
      c         = cfg_default();
      c.payload = 20 + 470 * n;
      add_cfg(c, 1, 1, 0);
      add_late_flush(build(c), 3);
      add_cfg(c, 1, 1, n % 2);
    end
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
    n_fail_exp     = 0;
    n_fail_seen    = 0;
    n_metas        = 0;
    lat_max        = 0;
    lat_on         = 0;
    cycle          = 0;
    in_frame       = 0;
    tb_reset       = 0;
    sav_fit_pct    = 75;
    n_stop_sends   = 0;
    n_mix_stops    = 0;
    seg_lat_on     = 0;
    seg_lat_max    = 0;
    seg_t_first    = -1;
    seg_t_last     = 0;
    for (int f = 0; f < int'(NumQ / 2); f++) sav_tab[f] = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = seed * 32'h9E3779B9 + 32'h1234567;
    if (rng == 0) rng = 1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int q = 0; q < int'(NumQ); q++) set_epoch(q, EPOCH_W'(q + 3));

    // Directed, full rate, then with back-pressure, then again after a reset with jobs (large
    // sends included) in flight under back-pressure.
    for (int pass = 0; pass < 3; pass++) begin
      if (pass == 2) begin
        in_gap_pct     = 10;
        port_ready_pct = 50;
        tso_mix(6, NumCtx, 60, 3000);
        reset_mid_traffic(300 + rnd() % 200);
      end
      in_gap_pct     = (pass == 1) ? 20 : 0;
      port_ready_pct = (pass == 1) ? 60 : 100;
      cmpl_ready_pct = (pass == 1) ? 70 : 100;
      directed();
      drain();
      $display(
        "directed%s: %0d jobs, %0d frames",
        (pass == 1) ? " with back-pressure" : (pass == 2) ? " after reset under traffic" : "",
        n_jobs, n_frames);
    end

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

    // Source address check, then large sends: directed at full rate and with back-pressure,
    // then random sends interleaved with packets under random back-pressure.
    in_gap_pct     = 0;
    port_ready_pct = 100;
    cmpl_ready_pct = 100;
    sav_directed();
    drain();
    $display("source address check: %0d jobs, %0d frames", n_jobs, n_frames);
    for (int f = 0; f < int'(NumQ / 2); f++) sav_tab[f] = sav_random(f == 3 ? 1 : 0);
    for (int pass = 0; pass < 2; pass++) begin
      in_gap_pct     = pass ? 20 : 0;
      port_ready_pct = pass ? 60 : 100;
      cmpl_ready_pct = pass ? 70 : 100;
      tso_directed();
      drain();
      $display("large sends, directed%s: %0d jobs, %0d frames", pass ? " with back-pressure" : "",
               n_jobs, n_frames);
    end
    $display("large sends stopped in mid-send: %0d", n_stop_sends);
    if (n_stop_sends == 0) $fatal(1, "no large send stopped in mid-send");
    for (int phase = 0; phase < 4; phase++) begin
      in_gap_pct     = (phase == 0) ? 0 : urange(0, 30);
      port_ready_pct = (phase == 0) ? 100 : urange(30, 100);
      cmpl_ready_pct = (phase == 0) ? 100 : urange(20, 100);
      for (int f = 0; f < int'(NumQ / 2); f++) sav_tab[f] = sav_random(urange(0, 3));
      tso_mix(40, NumCtx, 25, (phase == 3) ? 65536 : 6000);
      drain();
    end
    for (int f = 0; f < int'(NumQ / 2); f++) sav_tab[f] = '0;
    $display("large sends, random: %0d jobs, %0d frames, %0d completions, %0d error stops", n_jobs,
             n_frames, n_cmpls, n_mix_stops);
    if (n_mix_stops == 0) $fatal(1, "no error stop among the random sends");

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

    // Large send: a 64 KB send at MSS 1460, both sides at full rate; segments must leave at
    // the port's line rate (Dual one 1,514-byte segment per 61.5 core cycles, Compact 246),
    // each within the latency budget of its last beat (Dual 24 cycles).
    begin
      pkt_cfg_t    c;
      int unsigned hl;
      int unsigned nseg;
      int unsigned per_seg;
      int unsigned line;
      c    = cfg_default();
      nseg = (65536 + 1459) / 1460;
      line = (CfgSel == 0) ? 61 : 246;
      repeat (10) @(posedge clk);
      seg_lat_max = 0;
      seg_t_first = -1;
      seg_lat_on  = 1;
      add_send(tso_pkt(c, 65536, hl), hl, 1460, 0, 0, 0);
      drain();
      seg_lat_on = 0;
      per_seg    = int'(seg_t_last - seg_t_first + 1) / nseg;
      $display(
        "large send: %0d segments in %0d cycles (%0d per segment, line rate %0d); %s %0d cycles",
        nseg, seg_t_last - seg_t_first + 1, per_seg, line, "latency at most", seg_lat_max);
      if (per_seg > line) $fatal(1, "segments below the port's line rate");
      if ((CfgSel == 0) && (seg_lat_max > 24)) begin
        $fatal(1, "segment latency %0d above the 24-cycle budget", seg_lat_max);
      end
    end

    // Tunneled packets: directed at full rate and with back-pressure, then random ones
    // mixed with plain packets under random back-pressure.
    for (int pass = 0; pass < 2; pass++) begin
      in_gap_pct     = pass ? 20 : 0;
      port_ready_pct = pass ? 60 : 100;
      cmpl_ready_pct = pass ? 70 : 100;
      tun_directed();
      drain();
      $display("tunnels, directed%s: %0d jobs, %0d frames", pass ? " with back-pressure" : "",
               n_jobs, n_frames);
    end
    in_gap_pct     = urange(0, 30);
    port_ready_pct = urange(30, 100);
    cmpl_ready_pct = urange(20, 100);
    tun_random(300);
    drain();
    $display("tunnels, random: %0d jobs, %0d frames, %0d completions", n_jobs, n_frames, n_cmpls);

    if (n_credits != n_jobs) $fatal(1, "credits %0d, jobs %0d", n_credits, n_jobs);
    $display("%0d jobs, %0d frames checked, %0d completions checked", n_jobs, n_frames, n_cmpls);
    $display("TEST PASSED");
    $finish;
  end

endmodule
