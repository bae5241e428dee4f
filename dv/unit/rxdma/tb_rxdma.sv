// tb_rxdma: unit test of the receive DMA writer's queue operations (ebt_rxdma, with
//           ebt_rxbuf in front of it).
// Function: plays qm (queue configuration pushes, one disable or stop at a time, the stop
//           of a queue whose payload write failed), dfetch's RX descriptor cache and an AXI
//           memory (random ready, reordered write responses, responses of one queue held,
//           error injection) and cmpl (random ready, completions held). Its model, from the
//           interface specification: a drain acknowledgement answers the disable or stop,
//           once, and comes only when no payload write of the queue waits for its response
//           and no completion request of it for cmpl; after a stop every buffer written in
//           the queue's enable has its completion by then (frames being written at the stop
//           are completed); after it no payload write, descriptor request or completion of
//           the queue until the next enable, whose frames complete with the new epoch from
//           descriptor zero. Every completion is checked against its frame (payload, length,
//           fields, descriptor order, write responses before it), frames of other queues are
//           all delivered, and each frame counts once: one completion or one drop event.
// Latency:  measures the acknowledgement of a stop of an idle queue.
// Handshakes: every testbench output is driven at the falling edge and every handshake is
//           sampled one time unit later; acknowledgements two time units later.
module tb_rxdma #(
  parameter int CfgSel = 0
);
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
  import rxd_tb_pkg::*;

  localparam ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(CfgSel));
  localparam int NP = Cfg.num_ports;
  localparam int DW = Cfg.data_w;
  localparam int BB = DW / 8;
  localparam int NF = Cfg.num_func;
  localparam int NQ = Cfg.num_rxq;
  localparam int QPF = NQ / NF;
  localparam int CellB = Cfg.rx_cell_bytes;
  localparam int NumCells = Cfg.rxbuf_bytes / CellB;
  localparam int RowW = 4 * DW;
  localparam int NumDrop = NP + 2;
  localparam longint Base = 64'h0000_0010_0000_0000;
  localparam int HdrBeats = (CfgSel == 0) ? 3 : 10;
  localparam int MaxLen = (CfgSel == 0) ? 1522 : 600;  // frames of the random part

  // ------------------------------------------------------------------ clock, reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     seed;
  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ------------------------------------------------------------------ DUT signals
  logic                         cls_valid        [     NP];
  logic                         cls_ready        [     NP];
  ebt_rx_cls_t                  cls              [     NP];
  logic                         d_valid          [     NP];
  logic                         d_ready          [     NP];
  logic             [   DW-1:0] d_data           [     NP];
  logic             [   BB-1:0] d_keep           [     NP];
  logic                         d_last           [     NP];
  logic                         st_valid         [     NP];
  logic                         st_ready         [     NP];
  ebt_rx_status_t               st               [     NP];
  logic                         qcfg_valid;
  ebt_qcfg_t                    qcfg;
  ebt_func_cfg_t                fcfg             [     NF];
  logic             [QID_W-1:0] defq             [     NF];
  logic                         reg_valid;
  logic                         reg_ready;
  ebt_reg_req_t                 reg_req;
  logic                         reg_rsp_valid;
  ebt_reg_rsp_t                 reg_rsp;
  logic                         qev_valid;
  logic                         qev_ready;
  ebt_rxbuf_qev_t               qev;
  logic                         deq_valid;
  logic                         deq_ready;
  ebt_rxbuf_deq_t               deq;
  logic                         frm_valid;
  ebt_rxbuf_frm_t               frm;
  logic                         row_valid;
  ebt_rxbuf_row_t               row;
  logic             [ RowW-1:0] row_data;
  logic                         row_credit;
  logic                         rel_valid;
  ebt_rxbuf_rel_t               rel;
  logic                         drop_valid       [NumDrop];
  ebt_rxbuf_drop_t              drop             [NumDrop];
  logic                         rxdma_drop_valid;
  ebt_rxbuf_drop_t              rxdma_drop;
  // No function is reset here: generations stay zero and rxdma's is not checked.
  logic                         rxdma_drop_gen;
  logic                         func_gen         [     NF];
  logic                         av_valid;
  logic                         av_ready;
  ebt_rx_avail_t                av;
  logic                         dreq_valid;
  logic                         dreq_ready;
  ebt_rx_desc_req_t             dreq;
  logic                         drsp_valid;
  ebt_rx_desc_rsp_t             drsp;
  logic                         aw_valid;
  logic                         aw_ready;
  ebt_axi_req_t                 aw;
  logic                         w_valid;
  logic                         w_ready;
  logic             [   DW-1:0] w_data;
  logic             [   BB-1:0] w_strb;
  logic                         w_last;
  logic                         b_valid;
  ebt_axi_binfo_t               b;
  logic                         cq_valid;
  logic                         cq_ready;
  ebt_cmpl_req_t                cq;
  logic                         qerr_valid;
  logic                         qerr_ready;
  ebt_qerr_t                    qerr;
  logic                         qack_valid;
  ebt_qack_t                    qack;
  logic                         fm_idle          [     NF];

  ebt_rxbuf #(
    .Cfg(Cfg)
  ) dut_rxbuf (
    .core_clk                  (clk),
    .core_rst_n                (rst_n),
    .rxclass_rxbuf_cls_valid   (cls_valid),
    .rxclass_rxbuf_cls_ready   (cls_ready),
    .rxclass_rxbuf_cls         (cls),
    .rxparse_rxbuf_valid       (d_valid),
    .rxparse_rxbuf_ready       (d_ready),
    .rxparse_rxbuf_data        (d_data),
    .rxparse_rxbuf_keep        (d_keep),
    .rxparse_rxbuf_last        (d_last),
    .rxparse_rxbuf_status_valid(st_valid),
    .rxparse_rxbuf_status_ready(st_ready),
    .rxparse_rxbuf_status      (st),
    .qm_all_qcfg_valid         (qcfg_valid),
    .qm_all_qcfg               (qcfg),
    .fm_all_func_cfg           (fcfg),
    .rxclass_rxbuf_defq        (defq),
    .regs_rxbuf_req_valid      (reg_valid),
    .regs_rxbuf_req_ready      (reg_ready),
    .regs_rxbuf_req            (reg_req),
    .rxbuf_regs_rsp_valid      (reg_rsp_valid),
    .rxbuf_regs_rsp            (reg_rsp),
    .rxbuf_rxdma_qev_valid     (qev_valid),
    .rxbuf_rxdma_qev_ready     (qev_ready),
    .rxbuf_rxdma_qev           (qev),
    .rxdma_rxbuf_deq_valid     (deq_valid),
    .rxdma_rxbuf_deq_ready     (deq_ready),
    .rxdma_rxbuf_deq           (deq),
    .rxbuf_rxdma_frm_valid     (frm_valid),
    .rxbuf_rxdma_frm           (frm),
    .rxbuf_rxdma_row_valid     (row_valid),
    .rxbuf_rxdma_row           (row),
    .rxbuf_rxdma_row_data      (row_data),
    .rxdma_rxbuf_row_credit    (row_credit),
    .rxdma_rxbuf_rel_valid     (rel_valid),
    .rxdma_rxbuf_rel           (rel),
    .rxbuf_stats_drop_valid    (drop_valid),
    .rxbuf_stats_drop          (drop),
    .rxbuf_fm_idle             (fm_idle)
  );

  ebt_rxdma #(
    .Cfg(Cfg)
  ) dut_rxdma (
    .core_clk                   (clk),
    .core_rst_n                 (rst_n),
    .qm_all_qcfg_valid          (qcfg_valid),
    .qm_all_qcfg                (qcfg),
    .fm_all_func_cfg            (fcfg),
    .rxbuf_rxdma_qev_valid      (qev_valid),
    .rxbuf_rxdma_qev_ready      (qev_ready),
    .rxbuf_rxdma_qev            (qev),
    .rxdma_rxbuf_deq_valid      (deq_valid),
    .rxdma_rxbuf_deq_ready      (deq_ready),
    .rxdma_rxbuf_deq            (deq),
    .rxbuf_rxdma_frm_valid      (frm_valid),
    .rxbuf_rxdma_frm            (frm),
    .rxbuf_rxdma_row_valid      (row_valid),
    .rxbuf_rxdma_row            (row),
    .rxbuf_rxdma_row_data       (row_data),
    .rxdma_rxbuf_row_credit     (row_credit),
    .rxdma_rxbuf_rel_valid      (rel_valid),
    .rxdma_rxbuf_rel            (rel),
    .dfetch_rxdma_avail_valid   (av_valid),
    .dfetch_rxdma_avail_ready   (av_ready),
    .dfetch_rxdma_avail         (av),
    .rxdma_dfetch_desc_req_valid(dreq_valid),
    .rxdma_dfetch_desc_req_ready(dreq_ready),
    .rxdma_dfetch_desc_req      (dreq),
    .dfetch_rxdma_desc_rsp_valid(drsp_valid),
    .dfetch_rxdma_desc_rsp      (drsp),
    .rxdma_axi_aw_valid         (aw_valid),
    .rxdma_axi_aw_ready         (aw_ready),
    .rxdma_axi_aw               (aw),
    .rxdma_axi_w_valid          (w_valid),
    .rxdma_axi_w_ready          (w_ready),
    .rxdma_axi_w_data           (w_data),
    .rxdma_axi_w_strb           (w_strb),
    .rxdma_axi_w_last           (w_last),
    .axi_rxdma_b_valid          (b_valid),
    .axi_rxdma_b                (b),
    .rxdma_cmpl_req_valid       (cq_valid),
    .rxdma_cmpl_req_ready       (cq_ready),
    .rxdma_cmpl_req             (cq),
    .rxdma_qm_qerr_valid        (qerr_valid),
    .rxdma_qm_qerr_ready        (qerr_ready),
    .rxdma_qm_qerr              (qerr),
    .rxdma_qm_qack_valid        (qack_valid),
    .rxdma_qm_qack              (qack),
    .rxdma_stats_drop_valid     (rxdma_drop_valid),
    .rxdma_stats_drop           (rxdma_drop),
    .rxdma_stats_drop_gen       (rxdma_drop_gen),
    .stats_rxdma_func_gen       (func_gen)
  );

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      func_gen[f] = 1'b0;
      defq[f]     = '0;
    end
  end

  // ------------------------------------------------------------------ the model's state
  // Queue states as qm and the drain see them: a disable or stop pushed waits for rxdma's
  // acknowledgement (one at a time), then the queue holds no work until its next enable.
  typedef enum int {
    QS_OFF       = 0,  // never enabled, or scrubbed
    QS_ON        = 1,
    QS_STOPPING  = 2,  // QOP_STOP pushed, acknowledgement pending
    QS_DISABLING = 3,  // QOP_DISABLE pushed, acknowledgement pending
    QS_STOPPED   = 4,  // stop acknowledged
    QS_DISABLED  = 5   // disable acknowledged
  } qst_e;

  rxd_frame frames[int];  // every frame sent, by id
  rxd_frame txq[NP][$];  // waiting for their first beat
  rxd_frame fbq[NP][$];  // first beat sent, classification pending
  rxd_frame lbq[NP][$];  // last beat sent, status pending
  int next_id = 1;
  int rate_pct[NP];  // beat valid probability per port
  int aw_pct = 80;  // probability of ready on AW
  int w_pct = 80;  // on W
  int cq_pct = 80;  // on completions
  bit cq_hold = 1'b0;  // completions not taken
  bit dreq_hold = 1'b0;  // descriptor requests not taken
  int b_lat_max = 60;  // write response latency bound
  int b_hold_q = -1;  // write responses of this queue held
  qst_e qst[NQ];
  int ep[NQ];  // qm's epoch: every push advances it
  int en_ep[NQ];  // epoch of the last enable
  int life[NQ];  // enables so far
  int bufsz[NQ];  // buffer bytes
  int posted[NQ];  // descriptors posted (ring index of the next)
  int announced[NQ];
  int consumed[NQ];  // descriptors requested by rxdma
  int done_idx[NQ];  // next descriptor index a completion must carry
  bit auto_post[NQ];  // keep 32 buffers posted
  longint baddr[NQ][32];
  bit given[NQ][32];  // handed to rxdma in this enable
  int b_out[NQ][32];  // writes to the buffer without a response
  bit b_seen[NQ][32];  // written in this enable
  bit b_cmpl[NQ][32];  // covered by a completion in this enable
  bit werr[NQ];  // a completion with dma_err in this enable
  int n_aw[NQ];  // payload writes accepted in this enable
  int n_sent[NQ];  // frames sent, by queue
  int n_deliv[NQ];  // completions taken
  int n_drop[NQ];  // drop events (rxbuf and rxdma)
  int last_id[NQ][NP];  // completions in port order
  int drain_q = -1;  // queue whose acknowledgement is awaited
  int n_qack = 0;
  int n_drains = 0;
  longint t_qack = 0;
  longint t_push = 0;  // the last push
  int err_q = -1;  // queue whose buffer answers with an error
  longint err_lo = 0;
  longint err_hi = 0;
  int n_err_cmpl = 0;
  int n_qerr = 0;
  ebt_qerr_t last_qerr;
  bit auto_stop = 1'b0;  // stop a queue whose payload write failed, as qm does
  int n_cmpl = 0;
  int n_skips = 0;  // stale selections dropped before issue (scenario guard)
  byte unsigned mem[longint];
  longint last_activity = 0;
  int n_sent_all = 0;
  int n_st_done = 0;
  int n_cls_done = 0;
  int n_wr_outst = 0;

  always @(posedge clk) begin
    if (aw_valid || w_valid || b_valid || cq_valid || row_valid || deq_valid || qev_valid ||
        av_valid || dreq_valid || drsp_valid) begin
      last_activity <= cycle;
    end
    for (int p = 0; p < NP; p++) begin
      if (d_valid[p] || cls_valid[p] || st_valid[p]) last_activity <= cycle;
    end
    if (rst_n && dut_rxdma.retire_valid && dut_rxdma.retire_skip) n_skips <= n_skips + 1;
  end

  task automatic fail(string msg);
    $display("FAIL at cycle %0d: %s", cycle, msg);
    $fatal(1, msg);
  endtask

  function automatic bit q_takes_work(int q);
    return (qst[q] == QS_ON) || (qst[q] == QS_STOPPING) || (qst[q] == QS_DISABLING);
  endfunction

  // ------------------------------------------------------------------ port drivers
  for (genvar p = 0; p < NP; p++) begin : g_port
    initial begin
      rxd_frame f;
      int       beat;
      int       nbeats;
      f          = null;
      beat       = 0;
      d_valid[p] = 1'b0;
      d_data[p]  = '0;
      d_keep[p]  = '0;
      d_last[p]  = 1'b0;
      forever begin
        @(negedge clk);
        if ((f == null) && (txq[p].size() != 0)) begin
          f    = txq[p].pop_front();
          beat = 0;
        end
        d_valid[p] = 1'b0;
        if ((f != null) && ($urandom_range(99) < rate_pct[p])) begin
          nbeats     = (f.len + BB - 1) / BB;
          d_valid[p] = 1'b1;
          for (int i = 0; i < BB; i++) begin
            d_data[p][8*i+:8] = (beat * BB + i < f.len) ? f.data[beat*BB+i] : 8'h00;
            d_keep[p][i]      = (beat * BB + i < f.len);
          end
          d_last[p] = (beat == nbeats - 1);
        end
        #1;
        if (d_valid[p] && d_ready[p]) begin
          if (beat == 0) begin
            f.first_cycle = cycle;
            fbq[p].push_back(f);
          end
          if (d_last[p]) begin
            lbq[p].push_back(f);
            f = null;
          end else begin
            beat++;
          end
        end
      end
    end

    initial begin
      rxd_frame f;
      cls_valid[p] = 1'b0;
      cls[p]       = '0;
      f            = null;
      forever begin
        @(negedge clk);
        if ((f == null) && (fbq[p].size() != 0)) begin
          if (cycle >= fbq[p][0].first_cycle + fbq[p][0].cls_delay) f = fbq[p].pop_front();
        end
        cls_valid[p] = (f != null);
        if (f != null) begin
          cls[p]           = '0;
          cls[p].func_map  = 64'(1) << (f.qid / QPF);
          cls[p].func      = FUNC_W'(f.qid / QPF);
          cls[p].qid       = QID_W'(f.qid);
          cls[p].rss_hash  = f.rss;
          cls[p].hash_type = ebt_hash_type_e'(f.hash_type);
        end
        #1;
        if (cls_valid[p] && cls_ready[p]) begin
          f.cls_done = 1'b1;
          n_cls_done++;
          f = null;
        end
      end
    end

    initial begin
      rxd_frame f;
      int       wait_st;
      st_valid[p] = 1'b0;
      st[p]       = '0;
      f           = null;
      wait_st     = 0;
      forever begin
        @(negedge clk);
        if ((f == null) && (lbq[p].size() != 0)) begin
          if (wait_st >= lbq[p][0].st_delay) begin
            f       = lbq[p].pop_front();
            wait_st = 0;
          end else begin
            wait_st++;
          end
        end
        st_valid[p] = (f != null);
        if (f != null) begin
          st[p].len      = FRM_LEN_W'(f.len);
          st[p].flags    = ebt_rx_flags_t'(f.flags);
          st[p].l3_type  = ebt_l3_type_e'(f.l3);
          st[p].l4_type  = ebt_l4_type_e'(f.l4);
          st[p].vlan_tci = f.vlan;
        end
        #1;
        if (st_valid[p] && st_ready[p]) begin
          f.st_done = 1'b1;
          n_st_done++;
          f = null;
        end
      end
    end
  end

  // ------------------------------------------------------------------ drop events
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NumDrop; s++) begin
        if (drop_valid[s]) n_drop[int'(drop[s].qid)]++;
      end
      if (rxdma_drop_valid) begin
        n_drop[int'(rxdma_drop.qid)]++;
        if (int'(rxdma_drop.func) != int'(rxdma_drop.qid) / QPF) fail("rxdma drop: function");
      end
    end
  end

  // ------------------------------------------------------------------ qm: configuration
  task automatic push_qcfg(ebt_qop_e op, int q);
    // at most one push every QCFG_GAP (8) cycles
    while (cycle < t_push + 8) @(negedge clk);
    @(negedge clk);
    ep[q]         = (ep[q] + 1) % 16;
    qcfg_valid    = 1'b1;
    qcfg          = '0;
    qcfg.op       = op;
    qcfg.rx       = 1'b1;
    qcfg.qid      = QID_W'(q);
    qcfg.func     = FUNC_W'(q / QPF);
    qcfg.epoch    = EPOCH_W'(ep[q]);
    qcfg.buf_log2 = 4'($clog2(bufsz[q]));
    t_push        = cycle;
    case (op)
      QOP_ENABLE: begin
        en_ep[q] = ep[q];
        life[q]++;
        qst[q]       = QS_ON;
        posted[q]    = 0;
        announced[q] = 0;
        consumed[q]  = 0;
        done_idx[q]  = 0;
        werr[q]      = 1'b0;
        n_aw[q]      = 0;
        for (int s = 0; s < 32; s++) begin
          given[q][s]  = 1'b0;
          b_seen[q][s] = 1'b0;
          b_cmpl[q][s] = 1'b0;
          if (b_out[q][s] != 0) fail($sformatf("queue %0d enabled with a write outstanding", q));
        end
        for (int p = 0; p < NP; p++) last_id[q][p] = 0;
      end
      QOP_DISABLE, QOP_STOP: begin
        if (drain_q >= 0) fail("test: a second drain while one is pending");
        drain_q = q;
        n_drains++;
        qst[q] = (op == QOP_STOP) ? QS_STOPPING : QS_DISABLING;
      end
      default: begin  // QOP_SCRUB
        if (drain_q == q) drain_q = -1;  // qm gives the drain up
        qst[q] = QS_OFF;
      end
    endcase
    @(negedge clk);
    qcfg_valid = 1'b0;
  endtask

  task automatic q_enable(int q, int blog2);
    bufsz[q] = 1 << blog2;
    push_qcfg(QOP_ENABLE, q);
  endtask

  // the drain's acknowledgement against the model
  task automatic on_ack(int q);
    if (drain_q != q) fail($sformatf("acknowledgement for queue %0d, awaited %0d", q, drain_q));
    if (cq_valid && int'(cq.qid) == q)
      fail($sformatf("queue %0d acknowledged with its completion request not taken", q));
    for (int s = 0; s < 32; s++) begin
      if (b_out[q][s] != 0)
        fail($sformatf("queue %0d acknowledged with a payload write without its response", q));
      // a stop ends no frame placed in buffers: each has its completion first (a write
      // error of the queue discards its later frames)
      if ((qst[q] == QS_STOPPING) && !werr[q] && b_seen[q][s] && !b_cmpl[q][s])
        fail($sformatf("queue %0d: stop acknowledged, buffer %0d written without completion", q, s
             ));
    end
    qst[q]  = (qst[q] == QS_STOPPING) ? QS_STOPPED : QS_DISABLED;
    drain_q = -1;
    n_qack++;
    t_qack = cycle;
  endtask

  initial begin
    forever begin
      @(negedge clk);
      #2;
      if (rst_n && qack_valid) begin
        if (!qack.rx) fail("acknowledgement not RX");
        on_ack(int'(qack.qid));
      end
    end
  end

  // ------------------------------------------------------------------ registers
  task automatic reg_write(logic [11:0] addr, int func, int data);
    @(negedge clk);
    reg_valid     = 1'b1;
    reg_req       = '0;
    reg_req.wr    = 1'b1;
    reg_req.pf    = 1'b1;
    reg_req.func  = FUNC_W'(func);
    reg_req.addr  = addr;
    reg_req.wdata = 32'(data);
    reg_req.wstrb = 4'hF;
    #1;
    if (!reg_ready) fail("register request not taken");
    @(negedge clk);
    reg_valid = 1'b0;
  endtask

  task automatic reg_read(logic [11:0] addr, int func, output int data);
    @(negedge clk);
    reg_valid    = 1'b1;
    reg_req      = '0;
    reg_req.pf   = 1'b1;
    reg_req.func = FUNC_W'(func);
    reg_req.addr = addr;
    @(negedge clk);
    reg_valid = 1'b0;
    #1;
    if (!reg_rsp_valid) fail("register response missing");
    data = int'(reg_rsp.rdata);
  endtask

  // ------------------------------------------------------------------ dfetch model
  task automatic post(int q, int n);
    for (int i = 0; i < n; i++) begin
      int slot;
      if (posted[q] - done_idx[q] >= 32) break;
      slot = posted[q] % 32;
      if (b_out[q][slot] != 0) break;
      baddr[q][slot] = Base + (longint'(q) << 20) + (longint'(slot) << 15) +
        64 * $urandom_range(0, (32768 - bufsz[q]) / 64);
      given[q][slot] = 1'b0;
      b_seen[q][slot] = 1'b0;
      b_cmpl[q][slot] = 1'b0;
      posted[q]++;
    end
  endtask

  // availability: newly cached descriptors of enabled queues, at most 16 cached
  initial begin
    int q;
    int n;
    av_valid = 1'b0;
    av       = '0;
    q        = 0;
    forever begin
      @(negedge clk);
      if (!av_valid) begin
        for (int k = 0; k < NQ; k++) begin
          int qq;
          qq = (q + k) % NQ;
          n  = posted[qq] - announced[qq];
          if (16 - (announced[qq] - consumed[qq]) < n) n = 16 - (announced[qq] - consumed[qq]);
          if (qst[qq] == QS_ON && n > 0) begin
            av_valid = 1'b1;
            av.qid   = QID_W'(qq);
            av.count = DESC_CNT_W'($urandom_range(1, n));
            av.last  = 1'b0;
            q        = (qq + 1) % NQ;
            break;
          end
        end
      end
      #1;
      if (av_valid && av_ready) begin
        announced[int'(av.qid)] += int'(av.count);
        @(negedge clk);
        av_valid = 1'b0;
      end
    end
  end

  typedef struct {
    int     q;
    int     idx;
    bit     last;
    longint at;
  } drsp_t;
  drsp_t drq[$];

  initial begin
    dreq_ready = 1'b0;
    forever begin
      @(negedge clk);
      dreq_ready = !dreq_hold && ($urandom_range(99) < 70);
      #1;
      if (dreq_valid && dreq_ready) begin
        int     q;
        int     n;
        longint at;
        q = int'(dreq.qid);
        n = int'(dreq.count);
        if (!q_takes_work(q))
          fail($sformatf("descriptor request of queue %0d after its drain (state %0d)", q, qst[q]));
        if (n < 1 || n > announced[q] - consumed[q])
          fail(
            $sformatf(
            "descriptor request for %0d of queue %0d, %0d cached", n, q, announced[q] - consumed[q]
            ));
        at = cycle + $urandom_range(1, 4);
        for (int i = 0; i < n; i++) begin
          drq.push_back('{q: q, idx: consumed[q] + i, last: (i == n - 1), at: at});
          given[q][(consumed[q]+i)%32] = 1'b1;
        end
        consumed[q] += n;
      end
    end
  end

  initial begin
    drsp_valid = 1'b0;
    drsp       = '0;
    forever begin
      @(negedge clk);
      drsp_valid = 1'b0;
      if ((drq.size() != 0) && (drq[0].at <= cycle)) begin
        drsp_t d;
        d              = drq.pop_front();
        drsp_valid     = 1'b1;
        drsp.desc.addr = baddr[d.q][d.idx%32];
        drsp.idx       = RING_IDX_W'(d.idx);
        drsp.last      = d.last;
      end
    end
  end

  // ------------------------------------------------------------------ AXI memory
  typedef struct {
    int     tag;
    longint addr;
    int     beats;
    int     q;
    int     slot;
    bit     err;
  } awrec_t;
  typedef struct {
    int     tag;
    longint at;
    bit     err;
    int     q;
    int     slot;
  } brec_t;
  awrec_t awq     [  $];
  brec_t  bq      [  $];
  bit     tag_busy[128];

  initial begin
    aw_ready = 1'b0;
    forever begin
      @(negedge clk);
      aw_ready = ($urandom_range(99) < aw_pct);
      #1;
      if (aw_valid && aw_ready) begin
        awrec_t a;
        longint off;
        a.tag   = int'(aw.tag);
        a.addr  = longint'(aw.addr);
        a.beats = int'(aw.len) + 1;
        off     = a.addr - Base;
        a.q     = int'(off >> 20);
        a.slot  = int'((off >> 15) & 31);
        a.err   = (a.addr >= err_lo) && (a.addr < err_hi);
        if (a.q < 0 || a.q >= NQ) fail("write outside the buffers");
        if (!q_takes_work(a.q))
          fail($sformatf("payload write of queue %0d after its drain (state %0d)", a.q, qst[a.q]));
        if (!given[a.q][a.slot])
          fail($sformatf("write to buffer %0d of queue %0d not handed out", a.slot, a.q));
        if (a.addr < baddr[a.q][a.slot] || a.addr + a.beats * BB > baddr[a.q][a.slot] + bufsz[a.q])
          fail($sformatf("write %h outside its buffer", a.addr));
        if ((a.addr % 4096) + a.beats * BB > 4096) fail("write crosses a 4 KB boundary");
        if (int'(aw.func) != a.q / QPF) fail("AW function is not the queue's owner");
        if (tag_busy[a.tag]) fail("write tag reused while outstanding");
        tag_busy[a.tag] = 1'b1;
        n_wr_outst++;
        if (n_wr_outst > int'(Cfg.rx_wr_outst)) fail("payload writes above the write limit");
        b_out[a.q][a.slot]++;
        b_seen[a.q][a.slot] = 1'b1;
        n_aw[a.q]++;
        awq.push_back(a);
      end
    end
  end

  initial begin
    int beat;
    beat    = 0;
    w_ready = 1'b0;
    forever begin
      @(negedge clk);
      w_ready = ($urandom_range(99) < w_pct);
      #1;
      if (w_valid && w_ready) begin
        awrec_t a;
        if (awq.size() == 0) fail("W beat before its AW");
        a = awq[0];
        for (int i = 0; i < BB; i++) begin
          if (w_strb[i]) mem[a.addr+beat*BB+i] = w_data[8*i+:8];
        end
        if (w_last != (beat == a.beats - 1)) fail("WLAST does not match AWLEN");
        if (w_last) begin
          void'(awq.pop_front());
          bq.push_back('{tag: a.tag, at: cycle + $urandom_range(1, b_lat_max), err: a.err,
                       q: a.q, slot: a.slot});
          beat = 0;
        end else begin
          beat++;
        end
      end
    end
  end

  // write responses in any order among those due; a held queue's wait
  initial begin
    b_valid = 1'b0;
    b       = '0;
    forever begin
      @(negedge clk);
      b_valid = 1'b0;
      if (bq.size() != 0) begin
        int pick;
        int due  [$];
        due.delete();
        foreach (bq[i]) if (bq[i].at <= cycle && bq[i].q != b_hold_q) due.push_back(i);
        if (due.size() != 0) begin
          pick = due[$urandom_range(0, due.size()-1)];
          b_valid = 1'b1;
          b.tag = AXI_TAG_W'(bq[pick].tag);
          b.resp = bq[pick].err ?
            (($urandom_range(0, 1) != 0) ? AXI_RESP_DECERR : AXI_RESP_SLVERR) : AXI_RESP_OKAY;
          tag_busy[bq[pick].tag] = 1'b0;
          n_wr_outst--;
          b_out[bq[pick].q][bq[pick].slot]--;
          bq.delete(pick);
        end
      end
    end
  end

  // ------------------------------------------------------------------ cmpl
  initial begin
    cq_ready = 1'b0;
    forever begin
      @(negedge clk);
      cq_ready = !cq_hold && ($urandom_range(99) < cq_pct);
      #1;
      if (cq_valid && cq_ready) check_cmpl(cq);
    end
  end

  task automatic check_cmpl(ebt_cmpl_req_t c);
    ebt_rx_cmpl_t e;
    int q;
    int id;
    int nb;
    int didx;
    longint a0;
    rxd_frame f;
    e    = ebt_rx_cmpl_t'(c.entry);
    q    = int'(c.qid);
    didx = int'(e.desc_idx);
    nb   = int'(e.buf_count);
    n_cmpl++;
    if (!c.rx) fail("completion is not RX");
    if (!q_takes_work(q))
      fail($sformatf("completion of queue %0d after its drain (state %0d)", q, qst[q]));
    if (int'(c.epoch) != en_ep[q])
      fail($sformatf("queue %0d: completion epoch %0d, enable's %0d", q, c.epoch, en_ep[q]));
    if (int'(c.func) != q / QPF) fail("completion function is not the queue's owner");
    if (e.phase) fail("completion request with the phase bit set");
    if (e.flags.no_buf) fail("no-buffer completion without a descriptor-read error");
    // a frame taken with its descriptors and flushed before its dequeue (a race with the
    // push) uses them without writes; on an enabled queue every descriptor is completed
    if (didx != done_idx[q]) begin
      if (qst[q] == QS_ON || didx < done_idx[q] || didx - done_idx[q] > 16)
        fail($sformatf("queue %0d: descriptor index %0d, expected %0d", q, didx, done_idx[q]));
      for (int k = done_idx[q]; k < didx; k++) begin
        if (b_seen[q][k%32]) fail($sformatf("queue %0d: written buffer %0d skipped", q, k % 32));
      end
    end
    for (int k = 0; k < nb; k++) begin
      int slot;
      slot = (didx + k) % 32;
      if (!b_seen[q][slot]) fail($sformatf("completion for unwritten buffer %0d/%0d", q, slot));
      if (b_out[q][slot] != 0) fail($sformatf("completion before the write response (q %0d)", q));
      b_cmpl[q][slot] = 1'b1;
    end
    done_idx[q] = didx + nb;
    a0          = baddr[q][didx%32];
    id          = 0;
    for (int i = 0; i < 4; i++) id |= int'(mem.exists(a0 + i) ? mem[a0+i] : 8'h00) << (8 * i);
    if (!frames.exists(id)) fail($sformatf("completion for unknown frame %0d (q %0d)", id, q));
    f = frames[id];
    if (f.delivered) fail($sformatf("frame %0d completed twice", id));
    if (f.qid != q) fail($sformatf("frame %0d of queue %0d completed on %0d", id, f.qid, q));
    if (f.life != life[q]) fail($sformatf("frame %0d of an earlier enable completed", id));
    if (f.fate == FATE_DROP) fail($sformatf("frame %0d completed, model drops it", id));
    if (f.id < last_id[q][f.port]) fail("frames of one port completed out of order");
    last_id[q][f.port] = f.id;
    f.delivered        = 1'b1;
    n_deliv[q]++;
    if (int'(e.length) != f.len)
      fail($sformatf("frame %0d length %0d, sent %0d", id, e.length, f.len));
    if (nb != (f.len + bufsz[q] - 1) / bufsz[q]) fail("buffer count");
    if (e.flags.dma_err) begin
      n_err_cmpl++;
      werr[q] = 1'b1;
      if (q != err_q) fail("unexpected DMA error completion");
    end else begin
      if (e.rss_hash != f.rss || int'(e.hash_type) != int'(f.hash_type)) fail("RSS fields");
      if (int'(e.l3_type) != int'(f.l3) || int'(e.l4_type) != int'(f.l4)) fail("L3/L4 type");
      if (e.vlan_tci != f.vlan) fail("VLAN tag");
      if (16'(e.flags) != f.flags) fail($sformatf("flags %h, sent %h", e.flags, f.flags));
      for (int i = 0; i < f.len; i++) begin
        longint a;
        a = baddr[q][(didx+i/bufsz[q])%32] + (i % bufsz[q]);
        if (!mem.exists(a) || mem[a] != f.data[i])
          fail($sformatf("frame %0d byte %0d wrong in host memory", id, i));
      end
    end
    if (auto_post[q] && qst[q] == QS_ON) post(q, 32);
  endtask

  // ------------------------------------------------------------------ qm: error reports
  // A payload write error stops its queue: qm records it and pushes QOP_STOP through its
  // drain engine (after the disable or stop it may be waiting for).
  initial begin
    qerr_ready = 1'b0;
    forever begin
      @(negedge clk);
      qerr_ready = ($urandom_range(99) < 50);
      #1;
      if (qerr_valid && qerr_ready) begin
        n_qerr++;
        last_qerr = qerr;
        if (qerr.cause != QERR_PAY_WR || int'(qerr.qid) != err_q) fail("unexpected error report");
        if (auto_stop) begin
          fork
            begin
              int q;
              q = int'(qerr.qid);
              repeat ($urandom_range(2, 20)) @(negedge clk);
              while (drain_q >= 0) @(negedge clk);
              if (qst[q] == QS_ON) push_qcfg(QOP_STOP, q);
            end
          join_none
        end
      end
    end
  end

  // ------------------------------------------------------------------ frame utilities
  function automatic rxd_frame mk(int port, int q, int len, fate_e fate);
    rxd_frame f;
    f = new(next_id, port, q, life[q], len);
    next_id++;
    f.fate       = fate;
    f.cls_delay  = $urandom_range(0, HdrBeats + 16);
    f.st_delay   = $urandom_range(0, 16);
    frames[f.id] = f;
    return f;
  endfunction

  task automatic send(rxd_frame f);
    txq[f.port].push_back(f);
    n_sent[f.qid]++;
    n_sent_all++;
  endtask

  task automatic send_q(int q, int len, fate_e fate);
    send(mk($urandom_range(0, NP - 1), q, len, fate));
  endtask

  // frames of queue q not yet accounted (completed or dropped)
  function automatic int q_open(int q);
    return n_sent[q] - n_deliv[q] - n_drop[q];
  endfunction

  // every frame of queue q has passed the port (its classification and status taken)
  task automatic wait_port_done(int q);
    longint t0;
    bit     done;
    t0 = cycle;
    do begin
      @(negedge clk);
      done = 1'b1;
      foreach (frames[id]) begin
        if (frames[id].qid == q && !(frames[id].cls_done && frames[id].st_done)) done = 1'b0;
      end
      if (cycle - t0 > 50000) fail("watchdog: frames of a queue stuck at the port");
    end while (!done);
    // the admission decides a few cycles after the classification, the enqueue engine a
    // few cycles after the status
    repeat (32) @(negedge clk);
  endtask

  task automatic wait_idle(int max_cycles);
    longint t0;
    bit idle;
    t0 = cycle;
    do begin
      @(negedge clk);
      idle = 1'b1;
      for (int p = 0; p < NP; p++) begin
        if (txq[p].size() || fbq[p].size() || lbq[p].size()) idle = 1'b0;
      end
      if (awq.size() || bq.size() || cq_valid || drq.size()) idle = 1'b0;
      for (int q = 0; q < NQ; q++) begin
        if (qst[q] == QS_ON && posted[q] > announced[q] && announced[q] - consumed[q] < 16)
          idle = 1'b0;
      end
      if (cycle - last_activity < 300) idle = 1'b0;
      if (n_st_done != n_sent_all || n_cls_done != n_sent_all) idle = 1'b0;
      if (cycle - t0 > max_cycles) fail("watchdog: traffic did not drain");
    end while (!idle);
  endtask

  task automatic wait_ack(int max_cycles, string what);
    longint t0;
    t0 = cycle;
    while (drain_q >= 0) begin
      @(negedge clk);
      if (cycle - t0 > max_cycles) fail($sformatf("%s: no drain acknowledgement", what));
    end
  endtask

  // no acknowledgement for n cycles
  task automatic expect_no_ack(int n, string what);
    int a0;
    a0 = n_qack;
    repeat (n) @(negedge clk);
    if (n_qack != a0 || drain_q < 0) fail($sformatf("%s: acknowledged too early", what));
  endtask

  // the frame's first bytes are in one of the queue's buffers written in this enable
  function automatic bit placed(rxd_frame f);
    int q;
    q = f.qid;
    for (int s = 0; s < 32; s++) begin
      if (b_seen[q][s]) begin
        int id;
        id = 0;
        for (int i = 0; i < 4; i++) begin
          longint a;
          a = baddr[q][s] + i;
          id |= int'(mem.exists(a) ? mem[a] : 8'h00) << (8 * i);
        end
        if (id == f.id) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int rand_len(int lo, int hi);
    return $urandom_range(lo, hi);
  endfunction

  // ------------------------------------------------------------------ the test
  // queues: the stopped ones of functions 1 and 3, background traffic on functions 0 and 2;
  // on Dual the stale-selection case uses further functions
  int q_s;  // stop with frames being written
  int q_i;  // stop of an idle queue
  int q_d;  // disable with frames being written
  int q_e;  // payload write error, then qm's stop
  int q_s2;  // stop while stale selections retire
  int bg[$];  // background queues, buffers kept posted
  int q_x;  // a queue whose frame waits at issue
  int rq[$];  // queues scrubbed and enabled again while their selections wait
  int data_rd;

  initial begin
    #(10 * 64'd8_000_000);
    fail("watchdog: test did not finish");
  end

  // A queue with frames being written (its write responses held) and more waiting behind
  // a held AW channel is stopped (or disabled); the acknowledgement must wait for the
  // responses and for cmpl to take the completions, and after a stop every frame placed in
  // the queue's buffers is completed. The queue is then enabled again at once.
  task automatic case_written(int q, ebt_qop_e op, string what);
    rxd_frame w1 [$];
    int       n1;
    int       a0;
    longint   t0;
    n1 = (CfgSel == 0) ? 4 : 2;
    q_enable(q, 9);
    post(q, 32);
    repeat (40) @(negedge clk);
    b_hold_q = q;
    for (int i = 0; i < n1; i++) begin
      rxd_frame f;
      f = mk($urandom_range(0, NP - 1), q, rand_len(64, (CfgSel == 0) ? 1200 : 400), FATE_ANY);
      w1.push_back(f);
      send(f);
    end
    t0 = cycle;
    do begin
      bit all;
      @(negedge clk);
      all = 1'b1;
      foreach (w1[i]) if (!placed(w1[i])) all = 1'b0;
      if (all && awq.size() == 0) break;
      if (cycle - t0 > 20000) fail($sformatf("%s: frames never written", what));
    end while (1);
    // more frames of the queue and of others behind a held AW channel
    aw_pct = 0;
    for (int i = 0; i < 3; i++) send_q(q, rand_len(64, 300), FATE_ANY);
    foreach (bg[k]) if (k < 2) send_q(bg[k], rand_len(64, 300), FATE_DELIVER);
    wait_port_done(q);
    repeat (200) @(negedge clk);
    if (n_deliv[q] != 0)
      fail($sformatf("%s: %0d completions with the responses held", what, n_deliv[q]));
    a0 = n_deliv[q];
    push_qcfg(op, q);
    // frames arriving after the receivers stored the push are refused
    repeat (10) @(negedge clk);
    for (int i = 0; i < 2; i++) send_q(q, 64, FATE_DROP);
    expect_no_ack(300, what);
    aw_pct = 80;
    expect_no_ack(600, what);
    // responses released, completions held: the acknowledgement still waits
    cq_hold  = 1'b1;
    b_hold_q = -1;
    t0       = cycle;
    if (op == QOP_STOP) begin
      while (!(cq_valid && int'(cq.qid) == q)) begin
        @(negedge clk);
        if (cycle - t0 > 5000) fail($sformatf("%s: no completion after the stop", what));
      end
      expect_no_ack(200, what);
    end else begin
      repeat (300) @(negedge clk);
    end
    cq_hold = 1'b0;
    wait_ack(20000, what);
    wait_port_done(q);
    if (op == QOP_STOP) begin
      foreach (w1[i]) begin
        if (!w1[i].delivered)
          fail($sformatf("%s: frame %0d written before the stop not completed", what, w1[i].id));
      end
    end
    $display("%s: acknowledged %0d cycles after the push, %0d completions after it", what,
             t_qack - t_push, n_deliv[q] - a0);
    // enabled again at once: a new epoch, descriptors from zero
    q_enable(q, 8);
    post(q, 32);
    for (int i = 0; i < 4; i++) send_q(q, rand_len(64, 900), FATE_DELIVER);
    wait_idle(50000);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    qcfg_valid = 1'b0;
    qcfg       = '0;
    reg_valid  = 1'b0;
    reg_req    = '0;
    for (int p = 0; p < NP; p++) rate_pct[p] = 50;
    for (int q = 0; q < NQ; q++) begin
      qst[q]       = QS_OFF;
      ep[q]        = 0;
      en_ep[q]     = 0;
      life[q]      = 0;
      bufsz[q]     = 256;
      posted[q]    = 0;
      announced[q] = 0;
      consumed[q]  = 0;
      done_idx[q]  = 0;
      auto_post[q] = 1'b0;
      werr[q]      = 1'b0;
      n_aw[q]      = 0;
      n_sent[q]    = 0;
      n_deliv[q]   = 0;
      n_drop[q]    = 0;
      for (int s = 0; s < 32; s++) begin
        b_out[q][s]  = 0;
        b_seen[q][s] = 1'b0;
        b_cmpl[q][s] = 1'b0;
        given[q][s]  = 1'b0;
      end
      for (int p = 0; p < NP; p++) last_id[q][p] = 0;
    end
    for (int f = 0; f < NF; f++) begin
      fcfg[f]           = '0;
      fcfg[f].enable    = 1'b1;
      fcfg[f].rxq_base  = QID_W'(f * QPF);
      fcfg[f].rxq_count = (QID_W + 1)'(QPF);
    end
    q_s = 1 * QPF;
    q_i = 1 * QPF + 1;
    q_d = 3 * QPF;
    q_e = 3 * QPF + 1;
    bg  = '{0 * QPF, 2 * QPF};
    if (CfgSel == 0) begin
      q_s2 = 4 * QPF;
      rq   = '{5 * QPF, 6 * QPF, 7 * QPF};
      q_x  = 8 * QPF;
    end else begin
      // eight queues only: the stopped queue is q_s again, and the queues of the case are
      // enabled ones where they are already
      q_s2 = q_s;
      rq   = '{0 * QPF + 1, q_i};
      q_x  = 2 * QPF + 1;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // quotas only, above any backlog the test builds: an eighth of the cells per function
    // on Dual, all of them on Compact (whose 256 cells hold ten maximum-frame reservations)
    for (int f = 0; f < NF; f++) begin
      reg_write(ebt_regmap_pkg::REG_RXB_QUOTA, f, (CfgSel == 0) ? NumCells / 8 : NumCells);
      reg_write(ebt_regmap_pkg::REG_RXB_POOL, f, 0);
    end
    reg_write(ebt_regmap_pkg::REG_RXB_POOL_SIZE, 0, 0);

    // background queues
    foreach (bg[k]) begin
      q_enable(bg[k], 8 + k);
      auto_post[bg[k]] = 1'b1;
      post(bg[k], 32);
    end
    for (int i = 0; i < 20; i++) send_q(bg[i%2], rand_len(64, 900), FATE_DELIVER);
    wait_idle(50000);
    $display("background: %0d completions", n_cmpl);

    // ---------------------------------------------------------------- stop of an idle queue
    // A queue that received frames, all completed, and one that never received any: the
    // acknowledgement follows rxbuf's flush at once; each is enabled again at once.
    q_enable(q_i, 8);
    post(q_i, 16);
    for (int i = 0; i < 3; i++) send_q(q_i, rand_len(64, 700), FATE_DELIVER);
    wait_idle(50000);
    for (int k = 0; k < 2; k++) begin
      push_qcfg(QOP_STOP, q_i);
      wait_ack(100, "stop of an idle queue");
      $display("stop of an idle queue (%0s): acknowledged %0d cycles after the push",
               (k == 0) ? "after frames" : "no frame", t_qack - t_push);
      q_enable(q_i, 8);
      if (k == 0) begin
        post(q_i, 16);
        for (int i = 0; i < 3; i++) send_q(q_i, rand_len(64, 700), FATE_DELIVER);
        wait_idle(50000);
      end
    end
    // stopped, then disabled (the driver's disable from the error state), then enabled
    push_qcfg(QOP_STOP, q_i);
    wait_ack(100, "stop before a disable");
    push_qcfg(QOP_DISABLE, q_i);
    wait_ack(100, "disable after a stop");
    q_enable(q_i, 8);
    post(q_i, 4);
    send_q(q_i, rand_len(64, 700), FATE_DELIVER);
    wait_idle(50000);

    // ---------------------------------------------------------------- frames being written
    case_written(q_s, QOP_STOP, "stop with frames being written");
    case_written(q_d, QOP_DISABLE, "disable with frames being written");

    // ---------------------------------------------------------------- stale selections
    // One frame of q_s2 written, its response held; a frame of another queue taken for
    // issue waits for its descriptor request (dfetch not ready), so the selections behind it
    // wait too. q_s2 is stopped; then frames of the queues rq are selected (after the stop)
    // and those queues scrubbed and enabled again while their selections wait, so they are
    // dropped as stale. They belong to no frame of the stop's count, which is two frames
    // (q_s2's and the one at issue): the acknowledgement must still wait for q_s2's
    // response.
    begin
      int     nsel;
      int     s0;
      longint t0;
      if (qst[q_x] != QS_ON) q_enable(q_x, 8);
      post(q_x, 8);
      foreach (rq[k]) begin
        if (qst[rq[k]] != QS_ON) q_enable(rq[k], 8);
        post(rq[k], 8);
      end
      if (qst[q_s2] != QS_ON) q_enable(q_s2, 8);
      post(q_s2, 8);
      wait_idle(50000);
      b_hold_q = q_s2;
      s0       = n_aw[q_s2];
      send_q(q_s2, rand_len(64, 200), FATE_ANY);
      t0 = cycle;
      while (n_aw[q_s2] == s0 || awq.size() != 0) begin
        @(negedge clk);
        if (cycle - t0 > 20000) fail("stale case: frame never written");
      end
      dreq_hold = 1'b1;
      send_q(q_x, rand_len(64, 200), FATE_DELIVER);
      t0 = cycle;
      while (!(dreq_valid && int'(dreq.qid) == q_x)) begin
        @(negedge clk);
        if (cycle - t0 > 20000) fail("stale case: the other frame never reached issue");
      end
      push_qcfg(QOP_STOP, q_s2);
      nsel = 0;
      t0   = cycle;
      foreach (rq[k]) send_q(rq[k], rand_len(64, 200), FATE_ANY);
      while (nsel < rq.size()) begin
        @(posedge clk);
        if (dut_rxdma.sel_valid) begin
          foreach (rq[k]) if (int'(dut_rxdma.sel_q) == rq[k]) nsel++;
        end
        if (cycle - t0 > 5000) fail("stale case: the later selections were not made");
      end
      s0 = n_skips;
      foreach (rq[k]) begin
        push_qcfg(QOP_SCRUB, rq[k]);
        push_qcfg(QOP_ENABLE, rq[k]);
      end
      repeat (20) @(negedge clk);
      if (n_skips - s0 < rq.size()) fail("stale case: the later selections were not dropped");
      dreq_hold = 1'b0;
      expect_no_ack(1500, "stale case");
      b_hold_q = -1;
      wait_ack(20000, "stale case");
      $display("stale case: %0d stale selections dropped, acknowledged after the response",
               n_skips - s0);
      q_enable(q_s2, 8);
      post(q_s2, 8);
      send_q(q_s2, rand_len(64, 900), FATE_DELIVER);
      wait_idle(50000);
      foreach (rq[k]) begin
        post(rq[k], 4);
        send_q(rq[k], rand_len(64, 900), FATE_DELIVER);
      end
      wait_idle(50000);
    end

    // ---------------------------------------------------------------- write error, qm's stop
    // A buffer of q_e answers with an error: the frame's completion carries dma_err, rxdma
    // reports the error, qm stops the queue and the stop's acknowledgement comes once the
    // queue's frames have retired; the queue is enabled again at once.
    err_q = q_e;
    q_enable(q_e, 8);
    post(q_e, 32);
    repeat (40) @(negedge clk);
    err_lo    = baddr[q_e][2];
    err_hi    = baddr[q_e][2] + 256;
    auto_stop = 1'b1;
    // one port: the frames reach the queue in the order sent, the third into the failing buffer
    for (int i = 0; i < 8; i++)
    send(mk(0, q_e, rand_len(64, 250), (i < 2) ? FATE_DELIVER : FATE_ANY));
    begin
      longint t0;
      t0 = cycle;
      while (qst[q_e] == QS_ON || drain_q >= 0) begin
        @(negedge clk);
        if (cycle - t0 > 50000) fail("write error: queue never stopped and acknowledged");
      end
    end
    if (n_err_cmpl != 1) fail($sformatf("write error: %0d error completions", n_err_cmpl));
    if (n_qerr != 1 || int'(last_qerr.idx) != 2) fail("write error report");
    $display("write error: stop acknowledged %0d cycles after the push", t_qack - t_push);
    auto_stop = 1'b0;
    err_lo    = 0;
    err_hi    = 0;
    wait_port_done(q_e);
    q_enable(q_e, 8);
    post(q_e, 32);
    for (int i = 0; i < 4; i++) send_q(q_e, rand_len(64, 900), FATE_DELIVER);
    wait_idle(50000);

    // ---------------------------------------------------------------- random operations
    // Traffic on the background queues and on target queues of functions 1 and 3; a
    // target is stopped or disabled at a random point of its traffic (write responses of
    // random latency, completions stalled at random), then enabled again at once or later,
    // or after a stop disabled and then enabled.
    begin
      int tq[$];
      int rounds;
      tq     = '{q_s, q_i, q_d, q_e};
      rounds = (CfgSel == 0) ? 40 : 30;
      foreach (tq[k]) begin
        auto_post[tq[k]] = 1'b1;
        post(tq[k], 32);
      end
      for (int r = 0; r < rounds; r++) begin
        int t;
        int n;
        bit stop;
        t         = tq[$urandom_range(0, tq.size()-1)];
        stop      = ($urandom_range(0, 99) < 60);
        n         = $urandom_range(1, 8);
        b_lat_max = $urandom_range(1, 3) * 60;
        for (int i = 0; i < n; i++) begin
          send_q(t, rand_len(64, MaxLen), FATE_ANY);
          foreach (bg[k]) begin
            if ($urandom_range(0, 1) != 0 && q_open(bg[k]) < ((CfgSel == 0) ? 8 : 2))
              send_q(bg[k], rand_len(64, MaxLen), FATE_DELIVER);
          end
          repeat ($urandom_range(0, 40)) @(negedge clk);
        end
        wait_port_done(t);
        repeat ($urandom_range(0, 200)) @(negedge clk);
        if ($urandom_range(0, 3) == 0) begin
          fork
            begin
              cq_hold = 1'b1;
              repeat ($urandom_range(20, 300)) @(negedge clk);
              cq_hold = 1'b0;
            end
          join_none
        end
        push_qcfg(stop ? QOP_STOP : QOP_DISABLE, t);
        // a frame arriving after the receivers stored the push is refused
        repeat (10) @(negedge clk);
        if ($urandom_range(0, 1) != 0) send_q(t, 64, FATE_DROP);
        wait_ack(50000, $sformatf("random round %0d", r));
        wait_port_done(t);
        if (stop && $urandom_range(0, 2) == 0) begin
          push_qcfg(QOP_DISABLE, t);
          wait_ack(50000, $sformatf("random round %0d, disable after the stop", r));
        end
        if ($urandom_range(0, 1) != 0) repeat ($urandom_range(1, 300)) @(negedge clk);
        q_enable(t, 8 + $urandom_range(0, 3));
        post(t, 32);
      end
      wait_idle(200000);
      foreach (tq[k]) auto_post[tq[k]] = 1'b0;
      b_lat_max = 60;
      $display("random operations: %0d rounds, %0d drains acknowledged", rounds, n_qack);
    end

    // ---------------------------------------------------------------- end checks
    wait_idle(50000);
    foreach (frames[id]) begin
      rxd_frame f;
      f = frames[id];
      if (f.fate == FATE_DELIVER && !f.delivered)
        fail($sformatf(
             "frame %0d of queue %0d (enable %0d of %0d, %0d bytes) lost",
             id,
             f.qid,
             f.life,
             life[f.qid],
             f.len
             ));
      if (f.fate == FATE_DROP && f.delivered) fail($sformatf("frame %0d delivered", id));
    end
    for (int q = 0; q < NQ; q++) begin
      if (n_sent[q] != n_deliv[q] + n_drop[q])
        fail($sformatf(
             "queue %0d: %0d frames sent, %0d completed, %0d dropped",
             q,
             n_sent[q],
             n_deliv[q],
             n_drop[q]
             ));
    end
    reg_read(ebt_regmap_pkg::REG_RXB_FREE, 0, data_rd);
    if (data_rd != NumCells) fail($sformatf("cells leaked: %0d free of %0d", data_rd, NumCells));
    if (n_wr_outst != 0) fail($sformatf("%0d payload writes without a response", n_wr_outst));
    if (drain_q >= 0 || n_qack != n_drains)
      fail($sformatf("%0d disables and stops pushed, %0d acknowledged", n_drains, n_qack));
    $display("frames %0d, completions %0d, drains %0d acknowledged", n_sent_all, n_cmpl, n_qack);
    $display("TEST PASSED");
    $finish;
  end

endmodule
