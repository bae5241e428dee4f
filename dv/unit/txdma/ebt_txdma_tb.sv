// ebt_txdma_tb: unit test of the transmit DMA reader.
// Function: random jobs on every port (1..16 buffers of random unaligned address and length,
//           1-byte buffers and 1 KB / 4 KB crossings included), a descriptor fetcher model
//           (some responses stale), an AXI memory model with random latency, out-of-order
//           tags and beat interleaving, SLVERR injected on buffers in an error region, and
//           epoch changes under traffic. Each port's byte stream, meta, charges and error
//           reports are compared with what the specification predicts from the generated
//           packets. +perf: 1518-byte frames, 500-cycle memory, no back-pressure; reports the
//           packet rate per port and checks it against the line-rate budget.
// Latency:  testbench.
// Handshakes: drives and checks every txdma channel.
module ebt_txdma_tb
  import ebt_pkg::*;
  import ebt_txdma_tb_pkg::*;
#(
  parameter int unsigned CfgSel = 0,
  parameter bit          Perf   = 1'b0
);

  localparam ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(CfgSel));
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned DataW = Cfg.data_w;
  localparam int unsigned KeepW = DataW / 8;
  localparam int unsigned NumQ = (Cfg.num_txq < 16) ? Cfg.num_txq : 16;
  localparam logic [63:0] ErrBase = 64'h0000_8000_0000_0000;
  // Line rate of a port and the core cycles (2 ns) one 1518-byte frame takes on the line
  // (preamble and inter-frame gap included: 1538 bytes).
  localparam real LineGbps = (CfgSel == 1) ? 25.0 : 100.0;
  localparam real PktCyc = 1538.0 * 8.0 / LineGbps / 2.0;

  logic core_clk = 1'b0;
  logic core_rst_n = 1'b0;
  always #1 core_clk = !core_clk;

  // DUT signals
  logic                         job_valid  [NumPorts];
  logic                         job_ready  [NumPorts];
  ebt_tx_job_t                  job        [NumPorts];
  logic                         qcfg_valid;
  ebt_qcfg_t                    qcfg;
  logic                         dreq_valid;
  logic                         dreq_ready;
  ebt_tx_desc_req_t             dreq;
  logic                         drsp_valid;
  ebt_tx_desc_rsp_t             drsp;
  logic                         ar_valid;
  logic                         ar_ready;
  ebt_axi_req_t                 ar;
  logic                         r_valid;
  logic             [DataW-1:0] r_data;
  ebt_axi_rinfo_t               r_info;
  logic                         meta_valid [NumPorts];
  logic                         meta_ready [NumPorts];
  ebt_tx_meta_t                 meta       [NumPorts];
  logic                         d_valid    [NumPorts];
  logic                         d_ready    [NumPorts];
  logic             [DataW-1:0] d_data     [NumPorts];
  logic             [KeepW-1:0] d_keep     [NumPorts];
  logic                         d_last     [NumPorts];
  logic                         d_err      [NumPorts];
  logic                         chg_valid  [NumPorts];
  ebt_tx_charge_t               chg        [NumPorts];
  logic                         qerr_valid;
  logic                         qerr_ready;
  ebt_qerr_t                    qerr;

  ebt_txdma #(
    .Cfg(Cfg)
  ) u_dut (
    .core_clk                   (core_clk),
    .core_rst_n                 (core_rst_n),
    .txsched_txdma_job_valid    (job_valid),
    .txsched_txdma_job_ready    (job_ready),
    .txsched_txdma_job          (job),
    .qm_all_qcfg_valid          (qcfg_valid),
    .qm_all_qcfg                (qcfg),
    .txdma_dfetch_desc_req_valid(dreq_valid),
    .txdma_dfetch_desc_req_ready(dreq_ready),
    .txdma_dfetch_desc_req      (dreq),
    .dfetch_txdma_desc_rsp_valid(drsp_valid),
    .dfetch_txdma_desc_rsp      (drsp),
    .txdma_axi_ar_valid         (ar_valid),
    .txdma_axi_ar_ready         (ar_ready),
    .txdma_axi_ar               (ar),
    .axi_txdma_r_valid          (r_valid),
    .axi_txdma_r_data           (r_data),
    .axi_txdma_r                (r_info),
    .txdma_txoff_meta_valid     (meta_valid),
    .txdma_txoff_meta_ready     (meta_ready),
    .txdma_txoff_meta           (meta),
    .txdma_txoff_valid          (d_valid),
    .txdma_txoff_ready          (d_ready),
    .txdma_txoff_data           (d_data),
    .txdma_txoff_keep           (d_keep),
    .txdma_txoff_last           (d_last),
    .txdma_txoff_err            (d_err),
    .txdma_txsched_charge_valid (chg_valid),
    .txdma_txsched_charge       (chg),
    .txdma_qm_qerr_valid        (qerr_valid),
    .txdma_qm_qerr_ready        (qerr_ready),
    .txdma_qm_qerr              (qerr)
  );

  // ---------------------------------------------------------------------------- settings
  int unsigned seed;
  bit perf;
  int unsigned jobs_per_port;
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned bp_pct;  // percent of cycles a ready is held low
  longint unsigned cyc = 0;

  // ---------------------------------------------------------------------------- state
  int unsigned q_epoch[NumPorts][NumQ];
  bit q_stopped[NumPorts][NumQ];
  longint q_chg_time[NumPorts][NumQ];  // cycle of the last epoch push
  int unsigned q_prev_epoch[NumPorts][NumQ];
  bit q_held[NumPorts][NumQ];  // an error packet of this epoch was sent
  bit q_prev_held[NumPorts][NumQ];
  int unsigned q_idx[NumPorts][NumQ];  // next descriptor ring index
  int unsigned gen_count[NumPorts];
  int unsigned done_count[NumPorts];
  int unsigned in_flight[NumPorts];
  int unsigned next_seq[NumPorts];
  txdma_pkt cur_job[NumPorts];  // job offered, not yet accepted
  txdma_pkt accepted[$];  // accepted, descriptor request not yet seen
  txdma_pkt fetch_q[$];  // requested, responses not yet sent
  txdma_pkt exp_meta[NumPorts][$];  // jobs in port order, meta not yet seen
  txdma_pkt exp_chg[NumPorts][$];
  txdma_pkt exp_data[NumPorts][$];  // metas seen with flush = 0
  ebt_qerr_t exp_qerr[$];
  logic [7:0] cur_bytes[NumPorts][$];
  int unsigned cur_pos[NumPorts];
  longint meta_rise[NumPorts];
  bit meta_seen[NumPorts];
  int unsigned n_flush = 0;
  int unsigned n_err = 0;
  int unsigned n_pkts = 0;
  int unsigned n_ambig = 0;
  longint first_done[NumPorts];
  longint last_done[NumPorts];

  // descriptor response generator
  txdma_pkt rsp_pkt;
  int unsigned rsp_i;
  int unsigned rsp_wait;

  // memory model
  typedef struct {
    int unsigned tag;
    logic [63:0] addr;
    int unsigned beats;
    int unsigned sent;
    longint      ready_at;
    bit          err;
  } rd_t;
  rd_t                 rd_q          [$];
  bit          [127:0] tag_out;
  int unsigned         ar_func       [logic [63:0]];  // read start address -> requesting function
  int unsigned         max_outst = 0;

  function automatic int unsigned urand(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // ---------------------------------------------------------------------------- packet gen
  function automatic txdma_pkt new_pkt(int unsigned p);
    txdma_pkt    k = new();
    int unsigned nb;
    int unsigned q;
    int unsigned tries = 0;
    do begin
      q = urand(0, NumQ / NumPorts - 1) * NumPorts + p;
      tries++;
    end while (q_stopped[p][q/NumPorts] && tries < 200);
    k.port      = p;
    k.qid       = q;
    k.func      = q % Cfg.num_func;
    k.epoch     = q_epoch[p][q/NumPorts];
    k.seq       = next_seq[p];
    next_seq[p] = (next_seq[p] + 1) % 256;
    k.stale     = !perf && (urand(0, 99) < 4);
    k.err       = !perf && !k.stale && (urand(0, 99) < 5);
    k.flags     = 5'($urandom);
    k.hdr_len   = 8'($urandom);
    k.mss       = 16'($urandom);
    k.tci       = 16'($urandom);
    k.first_idx = q_idx[p][q/NumPorts];
    if (perf) begin
      k.addr.push_back({24'h0, 8'(p), 32'($urandom)} & ~64'h3f);
      k.len.push_back(1518);
    end else begin
      nb = (urand(0, 3) == 0) ? urand(1, 16) : urand(1, 3);
      for (int i = 0; i < nb; i++) begin
        int unsigned l;
        logic [63:0] a;
        case (urand(
          0, 5
        ))
          0: l = (urand(0, 9) == 0) ? 0 : 1;  // zero length: no read, no bytes
          1: l = urand(1, 8);
          2: l = urand(900, 2100);
          default: l = urand(1, 400);
        endcase
        a = {17'h0, 15'($urandom), 32'($urandom)};
        if (urand(0, 3) == 0) begin
          a[11:0] = 12'(4096 - urand(1, 64));  // just below a 4 KB boundary
        end else if (urand(0, 3) == 0) begin
          a[9:0] = 10'(1024 - urand(1, 64));  // just below a 1 KB boundary
        end
        k.addr.push_back(a);
        k.len.push_back(l);
      end
      if (k.err) begin
        // The error region holds one buffer that is read (a zero-length one is not).
        int unsigned e = urand(0, nb - 1);
        if (k.len[e] == 0) begin
          k.err = 0;
          foreach (k.len[i]) if (k.len[i] != 0) e = i;
          if (k.len[e] != 0) k.err = 1;
        end
        if (k.err) k.addr[e] = k.addr[e] | ErrBase;
      end
    end
    if (!k.stale) begin
      q_idx[p][q/NumPorts] = (q_idx[p][q/NumPorts] + k.addr.size()) % 65536;
    end
    return k;
  endfunction

  // Port 0's txoff stops taking data for a while; the other port must keep running.
  localparam longint StallFrom = 3000;
  localparam longint StallTo = 9000;
  int unsigned other_at_from = 0;
  int unsigned other_at_to = 0;
  function automatic bit port_stalled(int unsigned p);
    return !perf && (NumPorts > 1) && (p == 0) && (cyc >= StallFrom) && (cyc < StallTo);
  endfunction
  always @(posedge core_clk) begin
    if (NumPorts > 1 && cyc == StallFrom) other_at_from = done_count[NumPorts-1];
    if (NumPorts > 1 && cyc == StallTo) other_at_to = done_count[NumPorts-1];
  end

  // A port has a queue that is not stopped.
  function automatic bit port_open(int unsigned p);
    for (int i = 0; i < NumQ / NumPorts; i++) begin
      if (!q_stopped[p][i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Epoch the DUT applied at cycle t (pushes take effect two cycles after they are sent).
  function automatic bit epoch_ambiguous(int unsigned p, int unsigned qi, longint t);
    return (t >= q_chg_time[p][qi] + 1) && (t <= q_chg_time[p][qi] + 3);
  endfunction

  task automatic fail(string msg);
    $display("FAIL @%0d: %s", cyc, msg);
    $fatal(1, msg);
  endtask

  // ---------------------------------------------------------------------------- main loop
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    perf = Perf || $test$plusargs("perf");
    void'($urandom(seed));
    jobs_per_port = perf ? 400 : 600;
    if ($value$plusargs("jobs=%d", jobs_per_port)) begin
    end
    lat_min = perf ? 500 : 4;
    lat_max = perf ? 500 : 80;
    bp_pct  = perf ? 0 : 25;
    tag_out = '0;
    for (int p = 0; p < NumPorts; p++) begin
      gen_count[p]  = 0;
      done_count[p] = 0;
      in_flight[p]  = 0;
      next_seq[p]   = 0;
      cur_job[p]    = null;
      cur_pos[p]    = 0;
      meta_seen[p]  = 0;
      first_done[p] = 0;
      last_done[p]  = 0;
      for (int q = 0; q < NumQ; q++) begin
        q_epoch[p][q]      = 0;
        q_prev_epoch[p][q] = 0;
        q_stopped[p][q]    = 0;
        q_chg_time[p][q]   = -100;
        q_held[p][q]       = 0;
        q_prev_held[p][q]  = 0;
        q_idx[p][q]        = 0;
      end
    end
    rsp_pkt = null;
    $display("txdma test: CfgSel=%0d seed=%0d perf=%0d jobs/port=%0d", CfgSel, seed, perf,
             jobs_per_port);
    repeat (5) @(posedge core_clk);
    core_rst_n <= 1'b1;
  end

  initial begin
    for (int p = 0; p < NumPorts; p++) begin
      job_valid[p]  = 1'b0;
      meta_ready[p] = 1'b0;
      d_ready[p]    = 1'b0;
    end
    qcfg_valid = 1'b0;
    dreq_ready = 1'b0;
    drsp_valid = 1'b0;
    ar_ready   = 1'b0;
    r_valid    = 1'b0;
    qerr_ready = 1'b0;
  end

  // Grant to first payload AR of the first job, from idle.
  longint t_job = -1;
  longint t_req = -1;
  longint t_rsp = -1;
  longint t_ar = -1;
  always @(posedge core_clk) begin
    if (core_rst_n) begin
      if (t_job < 0 && job_valid[0] && job_ready[0]) t_job = longint'(cyc);
      if (t_req < 0 && dreq_valid && dreq_ready) t_req = longint'(cyc);
      if (t_rsp < 0 && drsp_valid) t_rsp = longint'(cyc);
      if (t_ar < 0 && ar_valid) t_ar = longint'(cyc);
    end
  end

  // Watchdog
  always @(posedge core_clk) begin
    cyc <= cyc + 1;
    if (cyc > 400000) begin
      for (int p = 0; p < NumPorts; p++) begin
        $display("port %0d: generated %0d done %0d in flight %0d meta %0d data %0d rd %0d", p,
                 gen_count[p], done_count[p], in_flight[p], exp_meta[p].size(), exp_data[p].size(),
                 rd_q.size());
      end
      fail("watchdog: traffic did not complete");
    end
  end

  // Job drivers (txsched model with tx_jobs_port credits)
  for (genvar gp = 0; gp < NumPorts; gp++) begin : g_jobs
    always @(posedge core_clk) begin
      if (core_rst_n) begin
        if (job_valid[gp] && job_ready[gp]) begin
          accepted.push_back(cur_job[gp]);
          exp_meta[gp].push_back(cur_job[gp]);
          if (!cur_job[gp].stale) exp_chg[gp].push_back(cur_job[gp]);
          in_flight[gp]++;
          cur_job[gp] = null;
          job_valid[gp] <= 1'b0;
        end
        if ((cur_job[gp] == null) && (gen_count[gp] < jobs_per_port) && port_open(
            gp
          ) && (in_flight[gp] + 1 < Cfg.tx_jobs_port) && (perf || urand(
            0, 99
          ) < 60)) begin
          cur_job[gp] = new_pkt(gp);
          gen_count[gp]++;
          job_valid[gp] <= 1'b1;
          job[gp].qid   <= QID_W'(cur_job[gp].qid);
          job[gp].func  <= FUNC_W'(cur_job[gp].func);
          job[gp].epoch <= EPOCH_W'(cur_job[gp].epoch);
          job[gp].seq   <= JOB_SEQ_W'(cur_job[gp].seq);
        end
      end
    end
  end

  // Queue configuration pushes: random disable/enable cycles; stop after an error report.
  int unsigned qcfg_gap = 0;
  int unsigned stop_q[$];
  always @(posedge core_clk) begin
    qcfg_valid <= 1'b0;
    if (qcfg_gap != 0) qcfg_gap--;
    if (core_rst_n && qcfg_gap == 0 && stop_q.size() != 0) begin
      // qm model: an error report stops the queue with a new epoch.
      int unsigned q;
      int unsigned p;
      int unsigned qi;
      q                   = stop_q.pop_front();
      p                   = q % NumPorts;
      qi                  = q / NumPorts;
      q_prev_epoch[p][qi] = q_epoch[p][qi];
      q_prev_held[p][qi]  = q_held[p][qi];
      q_epoch[p][qi]      = (q_epoch[p][qi] + 1) % 16;
      q_chg_time[p][qi]   = longint'(cyc);
      q_stopped[p][qi]    = 1;
      qcfg_valid <= 1'b1;
      qcfg       <= '0;
      qcfg.op    <= QOP_STOP;
      qcfg.qid   <= QID_W'(q);
      qcfg.epoch <= EPOCH_W'(q_epoch[p][qi]);
      qcfg.port  <= PORT_W'(p);
      qcfg_gap = 8;
    end else if (core_rst_n && !perf && qcfg_gap == 0 && urand(0, 999) < 3) begin
      // Re-enable a stopped queue, or disable and re-enable a running one under traffic.
      int unsigned p;
      int unsigned qi;
      int unsigned q;
      p  = urand(0, NumPorts - 1);
      qi = urand(0, NumQ / NumPorts - 1);
      for (int i = 0; i < NumQ / NumPorts; i++) begin
        if (q_stopped[p][i]) qi = i;
      end
      q                   = qi * NumPorts + p;
      q_prev_epoch[p][qi] = q_epoch[p][qi];
      q_prev_held[p][qi]  = q_held[p][qi];
      q_epoch[p][qi]      = (q_epoch[p][qi] + 1) % 16;
      q_chg_time[p][qi]   = longint'(cyc);
      q_stopped[p][qi]    = 0;
      q_held[p][qi]       = 0;
      qcfg_valid <= 1'b1;
      qcfg       <= '0;
      qcfg.op    <= QOP_ENABLE;
      qcfg.qid   <= QID_W'(q);
      qcfg.epoch <= EPOCH_W'(q_epoch[p][qi]);
      qcfg.port  <= PORT_W'(p);
      qcfg_gap = 8;
    end
  end

  // Descriptor fetcher model
  always @(posedge core_clk) begin
    dreq_ready <= perf || (urand(0, 99) >= bp_pct);
    drsp_valid <= 1'b0;
    if (core_rst_n) begin
      if (dreq_valid && dreq_ready) begin
        txdma_pkt k;
        if (accepted.size() == 0) fail("descriptor request without an accepted job");
        k = accepted.pop_front();
        if (dreq.qid != QID_W'(k.qid) || dreq.epoch != EPOCH_W'(k.epoch)) begin
          fail($sformatf(
               "descriptor request qid %0d epoch %0d, expected %0d %0d",
               dreq.qid,
               dreq.epoch,
               k.qid,
               k.epoch
               ));
        end
        fetch_q.push_back(k);
      end
      if (rsp_pkt == null && fetch_q.size() != 0) begin
        rsp_pkt  = fetch_q.pop_front();
        rsp_i    = 0;
        rsp_wait = perf ? 2 : urand(1, 6);
      end
      if (rsp_pkt != null) begin
        if (rsp_wait != 0) begin
          rsp_wait--;
        end else begin
          ebt_tx_desc_rsp_t r;
          r = '0;
          if (rsp_pkt.stale) begin
            r.stale = 1'b1;
            r.last  = 1'b1;
            r.idx   = 16'(rsp_pkt.first_idx);
            rsp_pkt = null;
          end else begin
            r.desc.addr = rsp_pkt.addr[rsp_i];
            r.desc.len  = 16'(rsp_pkt.len[rsp_i]);
            // Every read of the buffer starts at its address or at a later 1 KB boundary.
            for (
              logic [63:0] ra = rsp_pkt.addr[rsp_i];
              ra < rsp_pkt.addr[rsp_i] + 64'(rsp_pkt.len[rsp_i]);
              ra = (ra | 64'h3ff) + 1
            ) begin
              ar_func[ra] = rsp_pkt.func;
            end
            r.desc.eop = (rsp_i == rsp_pkt.addr.size() - 1);
            if (rsp_i == 0) begin
              {r.desc.vlan_ins, r.desc.tso, r.desc.l4_csum, r.desc.ip_csum} = rsp_pkt.flags[3:0];
              r.desc.hdr_len                                                = rsp_pkt.hdr_len;
              r.desc.mss                                                    = rsp_pkt.mss;
              r.desc.vlan_tci                                               = rsp_pkt.tci;
            end else begin
              // Offload fields of later descriptors must be ignored.
              {r.desc.vlan_ins, r.desc.tso, r.desc.l4_csum, r.desc.ip_csum} = 4'($urandom);
              r.desc.mss                                                    = 16'($urandom);
            end
            r.idx  = 16'((rsp_pkt.first_idx + rsp_i) % 65536);
            r.last = r.desc.eop;
            rsp_i++;
            if (r.last) rsp_pkt = null;
          end
          drsp_valid <= 1'b1;
          drsp       <= r;
        end
      end
    end
  end

  // AXI memory model
  always @(posedge core_clk) begin
    ar_ready <= perf || (urand(0, 99) >= bp_pct);
    r_valid  <= 1'b0;
    if (core_rst_n) begin
      if (ar_valid && ar_ready) begin
        rd_t                rd;
        logic        [63:0] end_a;
        int unsigned        bytes;
        rd.tag      = ar.tag;
        rd.addr     = ar.addr;
        rd.beats    = int'(ar.len) + 1;
        rd.sent     = 0;
        rd.ready_at = longint'(cyc) + longint'(urand(lat_min, lat_max));
        rd.err      = (ar.addr & ErrBase) != 0;
        end_a       = (ar.addr & ~64'(KeepW - 1)) + 64'(rd.beats * KeepW) - 1;
        bytes       = int'(end_a - ar.addr) + 1;
        if (tag_out[ar.tag]) fail($sformatf("AR tag %0d already outstanding", ar.tag));
        if ((ar.addr >> 12) != (end_a >> 12)) fail("AR crosses a 4 KB boundary");
        if ((ar.addr >> 10) != (end_a >> 10)) fail("AR crosses a 1 KB boundary");
        if (bytes > 1024 + KeepW) fail("AR longer than 1 KB");
        if (!ar_func.exists(ar.addr)) fail("AR address is not the start of a read of a buffer");
        if (ar.func != FUNC_W'(ar_func[ar.addr])) begin
          fail($sformatf("AR func %0d, expected %0d", ar.func, ar_func[ar.addr]));
        end
        tag_out[ar.tag] = 1'b1;
        rd_q.push_back(rd);
        if (rd_q.size() > Cfg.tx_rd_outst) fail("more reads outstanding than tx_rd_outst");
        if (rd_q.size() > max_outst) max_outst = rd_q.size();
      end
      begin
        int unsigned cand[$];
        cand.delete();
        foreach (rd_q[i]) begin
          if (rd_q[i].ready_at <= longint'(cyc)) cand.push_back(i);
        end
        if (cand.size() != 0 && (perf || urand(0, 99) < 85)) begin
          int unsigned i;
          logic [63:0] ba;
          logic [DataW-1:0] d;
          i  = perf ? cand[0] : cand[urand(0, cand.size()-1)];
          ba = (rd_q[i].addr & ~64'(KeepW - 1)) + 64'(rd_q[i].sent * KeepW);
          for (int b = 0; b < KeepW; b++) d[8*b+:8] = mem_byte(ba + 64'(b));
          r_valid <= 1'b1;
          r_data <= d;
          r_info.tag <= AXI_TAG_W'(rd_q[i].tag);
          r_info.resp <= (rd_q[i].err && rd_q[i].sent == rd_q[i].beats / 2) ?
                         AXI_RESP_SLVERR : AXI_RESP_OKAY;
          r_info.last <= (rd_q[i].sent + 1 == rd_q[i].beats);
          rd_q[i].sent++;
          if (rd_q[i].sent == rd_q[i].beats) begin
            tag_out[rd_q[i].tag] = 1'b0;
            rd_q.delete(i);
          end
        end
      end
    end
  end

  // Charges
  for (genvar gp = 0; gp < NumPorts; gp++) begin : g_chg
    always @(posedge core_clk) begin
      if (core_rst_n && chg_valid[gp]) begin
        txdma_pkt k;
        if (exp_chg[gp].size() == 0) fail("unexpected charge");
        k = exp_chg[gp].pop_front();
        if (chg[gp].func != FUNC_W'(k.func) || chg[gp].bytes != PKT_LEN_W'(k.total())) begin
          fail($sformatf(
               "port %0d charge func %0d bytes %0d, expected %0d %0d",
               gp,
               chg[gp].func,
               chg[gp].bytes,
               k.func,
               k.total()
               ));
        end
      end
    end
  end

  // Meta and data scoreboard
  for (genvar gp = 0; gp < NumPorts; gp++) begin : g_sb
    always @(posedge core_clk) begin
      meta_ready[gp] <= perf || (urand(0, 99) >= bp_pct);
      d_ready[gp]    <= (perf || (urand(0, 99) >= bp_pct)) && !port_stalled(gp);
      if (core_rst_n) begin
        if (meta_valid[gp] && !meta_seen[gp]) begin
          meta_seen[gp] = 1'b1;
          meta_rise[gp] = longint'(cyc);
        end
        if (meta_valid[gp] && meta_ready[gp]) begin
          txdma_pkt    k;
          int unsigned qi;
          bit          want_flush;
          int unsigned ep_now;
          bit          held_now;
          bit          ambig;
          meta_seen[gp] = 1'b0;
          if (exp_meta[gp].size() == 0) fail("unexpected meta");
          k  = exp_meta[gp].pop_front();
          qi = k.qid / NumPorts;
          if (meta[gp].qid != QID_W'(k.qid) || meta[gp].func != FUNC_W'(k.func) ||
              meta[gp].epoch != EPOCH_W'(k.epoch) || meta[gp].seq != JOB_SEQ_W'(k.seq)) begin
            fail($sformatf(
                 "port %0d meta job fields qid %0d seq %0d, expected %0d %0d",
                 gp,
                 meta[gp].qid,
                 meta[gp].seq,
                 k.qid,
                 k.seq
                 ));
          end
          // Flush when stale, epoch changed, or an earlier error of the queue in this epoch.
          // The drain decided one cycle before the meta became valid; a push takes effect
          // in the DUT two cycles after it is sent.
          if (meta_rise[gp] - 1 >= q_chg_time[gp][qi] + 2) begin
            ep_now   = q_epoch[gp][qi];
            held_now = q_held[gp][qi];
          end else begin
            ep_now   = q_prev_epoch[gp][qi];
            held_now = q_prev_held[gp][qi];
          end
          want_flush = k.stale || (k.total() == 0) || (EPOCH_W'(k.epoch) != EPOCH_W'(ep_now)) ||
                       (held_now && k.epoch == ep_now);
          ambig = epoch_ambiguous(gp, qi, meta_rise[gp] - 1) && !k.stale;
          if (ambig) n_ambig++;
          if (!ambig && meta[gp].flush != want_flush) begin
            fail($sformatf(
                 {
                   "port %0d seq %0d q %0d flush %0d, expected %0d (stale %0d epoch",
                   " %0d/%0d held %0d change @%0d meta @%0d)"
                 },
                 gp,
                 k.seq,
                 k.qid,
                 meta[gp].flush,
                 want_flush,
                 k.stale,
                 k.epoch,
                 q_epoch[gp][qi],
                 q_held[gp][qi],
                 q_chg_time[gp][qi],
                 meta_rise[gp]
                 ));
          end
          if (!meta[gp].flush) begin
            if (meta[gp].len != PKT_LEN_W'(k.total()) ||
                meta[gp].desc_count != DESC_CNT_W'(k.addr.size()) ||
                meta[gp].first_idx != RING_IDX_W'(k.first_idx) ||
                {meta[gp].vlan_ins, meta[gp].tso, meta[gp].l4_csum, meta[gp].ip_csum} !=
                k.flags[3:0] || meta[gp].hdr_len != k.hdr_len || meta[gp].mss != k.mss ||
                meta[gp].vlan_tci != k.tci) begin
              fail($sformatf(
                   "port %0d seq %0d meta fields: len %0d exp %0d cnt %0d exp %0d",
                   gp,
                   k.seq,
                   meta[gp].len,
                   k.total(),
                   meta[gp].desc_count,
                   k.addr.size()
                   ));
            end
            exp_data[gp].push_back(k);
            if (k.err) begin
              ebt_qerr_t e;
              e.rx    = 1'b0;
              e.qid   = QID_W'(k.qid);
              e.cause = QERR_PAY_RD;
              e.idx   = RING_IDX_W'(k.first_idx);
              exp_qerr.push_back(e);
              q_held[gp][qi] = 1'b1;
            end
          end else begin
            n_flush++;
            in_flight[gp]--;
            done_count[gp]++;
          end
        end
        if (d_valid[gp] && d_ready[gp]) begin
          txdma_pkt k;
          if (exp_data[gp].size() == 0) fail("data beat without a meta");
          k = exp_data[gp][0];
          if (cur_pos[gp] == 0) k.bytes(cur_bytes[gp]);
          for (int b = 0; b < KeepW; b++) begin
            if (d_keep[gp][b]) begin
              if (cur_pos[gp] >= cur_bytes[gp].size()) fail("packet longer than its buffers");
              if (d_data[gp][8*b+:8] != cur_bytes[gp][cur_pos[gp]]) begin
                fail($sformatf(
                     "port %0d seq %0d byte %0d: %02x expected %02x",
                     gp,
                     k.seq,
                     cur_pos[gp],
                     d_data[gp][8*b+:8],
                     cur_bytes[gp][cur_pos[gp]]
                     ));
              end
              cur_pos[gp]++;
            end else if (b == 0) begin
              fail("keep does not start at lane 0");
            end
          end
          if (!d_last[gp] && d_keep[gp] != '1) fail("partial keep before the last beat");
          if (d_keep[gp] != '0 && ((d_keep[gp] + 1'b1) & d_keep[gp]) != '0) begin
            fail("keep not contiguous from lane 0");
          end
          if (d_last[gp]) begin
            if (cur_pos[gp] != cur_bytes[gp].size()) begin
              fail($sformatf(
                   "port %0d seq %0d: %0d bytes, expected %0d",
                   gp,
                   k.seq,
                   cur_pos[gp],
                   cur_bytes[gp].size()
                   ));
            end
            if (d_err[gp] != k.err) begin
              fail($sformatf("port %0d seq %0d err %0d expected %0d", gp, k.seq, d_err[gp], k.err));
            end
            if (k.err) n_err++;
            void'(exp_data[gp].pop_front());
            cur_pos[gp] = 0;
            n_pkts++;
            in_flight[gp]--;
            done_count[gp]++;
            if (first_done[gp] == 0) first_done[gp] = longint'(cyc);
            last_done[gp] = longint'(cyc);
          end else if (d_err[gp]) begin
            fail("err before the last beat");
          end
        end
      end
    end
  end

  // Error reports
  always @(posedge core_clk) begin
    qerr_ready <= perf || (urand(0, 99) >= bp_pct);
    if (core_rst_n && qerr_valid && qerr_ready) begin
      bit found;
      found = 0;
      foreach (exp_qerr[i]) begin
        if (!found && exp_qerr[i] == qerr) begin
          exp_qerr.delete(i);
          found = 1;
        end
      end
      if (!found) fail($sformatf("unexpected qerr qid %0d idx %0d", qerr.qid, qerr.idx));
      stop_q.push_back(int'(qerr.qid));
    end
  end

  // End of test
  always @(posedge core_clk) begin
    bit all_done;
    all_done = core_rst_n;
    for (int p = 0; p < NumPorts; p++) begin
      if (done_count[p] != jobs_per_port) all_done = 0;
    end
    if (all_done) begin
      repeat (20) @(posedge core_clk);
      if (exp_qerr.size() != 0) fail("error report missing");
      for (int p = 0; p < NumPorts; p++) begin
        if (exp_chg[p].size() != 0) fail("charge missing");
      end
      $display("packets %0d, flushed %0d (epoch race %0d), with error %0d, max reads %0d", n_pkts,
               n_flush, n_ambig, n_err, max_outst);
      if (perf) begin
        for (int p = 0; p < NumPorts; p++) begin
          real rate;
          rate = real'(done_count[p] - 1) / real'(last_done[p] - first_done[p]);
          $display("port %0d: %0.2f cycles per 1518-byte packet (line rate %0.0f Gb/s: %0.2f)", p,
                   1.0 / rate, LineGbps, PktCyc);
          if (1.0 / rate > PktCyc / 0.98) fail("transmit rate below 98% of line rate");
        end
      end
      if (n_pkts == 0) fail("no packet delivered");
      if (!perf && NumPorts > 1) begin
        $display("port 1 jobs done while port 0 was stalled: %0d", other_at_to - other_at_from);
        if (other_at_to - other_at_from < 100) fail("port 1 blocked by the stalled port 0");
      end
      $display("grant to first AR: %0d cycles (descriptor model %0d; budget 12)", t_ar - t_job,
               t_rsp - t_req);
      if (perf && (t_ar - t_job > 12)) fail("grant to first payload AR over 12 cycles");
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
