// tb_rxbuf: unit test of the receive buffer (ebt_rxbuf) and DMA writer (ebt_rxdma) pair.
// Function: drives frames, classifications and statuses on every port, models dfetch's RX
//           descriptor cache and an AXI memory (random ready, random and reordered write
//           responses, error injection), and checks every completion against the frames
//           sent (payload in host memory, length, buffer count, descriptor index, fields),
//           that no completion precedes a write response of its frame, the admission
//           outcome the test's model predicts (quota, pool, same-cycle admissions at the
//           quota edge), drop counts, drain acknowledgements, write-error stop, and that
//           every cell and every accounted cell is returned at the end; the function-level
//           reset drain signal (rxbuf_fm_idle) is low while a function holds cells and high
//           once a queue scrub has freed them; a queue eligible while the writer is held and
//           scrubbed, then enabled again at once, is not selected before its new buffers.
// Latency:  measures frame end to queue event and selection to payload AW on an idle block.
// Handshakes: every testbench output is driven at the falling edge and every handshake is
//           sampled one time unit later.
module tb_rxbuf #(
  parameter int CfgSel = 0
);
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
  import rxb_tb_pkg::*;

  localparam ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(CfgSel));
  localparam int NP = Cfg.num_ports;
  localparam int DW = Cfg.data_w;
  localparam int BB = DW / 8;
  localparam int NF = Cfg.num_func;
  localparam int NQ = Cfg.num_rxq;
  localparam int QPF = NQ / NF;
  localparam int CellB = Cfg.rx_cell_bytes;
  localparam int NumCells = Cfg.rxbuf_bytes / CellB;
  localparam int R = (Cfg.max_frame_bytes + CellB - 1) / CellB;
  localparam int HdrBeats = (CfgSel == 0) ? 3 : 10;
  localparam int RowW = 4 * DW;
  localparam int NumDrop = NP + 2;
  localparam longint Base = 64'h0000_0010_0000_0000;
  localparam int QInit = (CfgSel == 0) ? 4 * R : 2 * R;  // initial quota per function
  localparam int DefqRel = (CfgSel == 0) ? 3 : 0;  // default queue of a function, relative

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
  logic                         rxdma_drop_valid;
  ebt_rxbuf_drop_t              rxdma_drop;
  // No function is reset here: generations stay zero and rxdma's is not checked.
  logic                         rxdma_drop_gen;
  logic                         func_gen         [     NF];
  ebt_rxbuf_drop_t              drop             [NumDrop];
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
    end
  end

  // ------------------------------------------------------------------ test state
  rxb_frame frames[int];  // every frame sent, by id
  rxb_frame txq[NP][$];  // frames waiting for their first beat
  rxb_frame fbq[NP][$];  // first beat sent, classification pending
  rxb_frame lbq[NP][$];  // last beat sent, status pending
  rxb_frame admq[NP][$];  // classification taken, decision pending
  int next_id = 1;
  int rate_pct[NP];  // beat valid probability per port
  int ready_pct = 80;  // probability of ready on AW, W, completions
  int b_lat_max = 60;  // write response latency bound
  int bufsz[NQ];  // buffer bytes per queue
  bit qenabled[NQ];
  int epoch[NQ];
  int posted[NQ];  // descriptors posted (ring index of the next)
  int announced[NQ];
  int consumed[NQ];  // descriptors requested by rxdma
  int done_idx[NQ];  // descriptors used by completed frames
  bit auto_post[NQ];  // keep 32 buffers posted
  longint baddr[NQ][32];
  int b_out[NQ][32];  // writes to the buffer without a response yet
  bit b_seen[NQ][32];  // the buffer has been written
  int last_id[NQ][NP];  // per queue and port: completions come in port order
  int drops[8];  // drop events by cause
  int exp_drops[8];
  int rxdma_drops[8];  // rxdma drop events by cause (printed, not predicted here)
  int n_cmpl = 0;
  int n_err_cmpl = 0;
  int n_qerr = 0;
  ebt_qerr_t last_qerr;
  int n_qack = 0;
  int last_qack_q = -1;
  int err_q = -1;  // queue whose buffer answers SLVERR
  longint err_lo = 0;
  longint err_hi = 0;
  int pair_admits = 0;
  int pair_refusals = 0;
  int same_cycle_decisions = 0;
  byte unsigned mem[longint];
  longint last_activity = 0;  // last cycle with a handshake anywhere
  int n_sent = 0;  // frames handed to the port drivers
  int n_cls_done = 0;  // classifications taken
  int n_st_done = 0;  // statuses taken

  always @(posedge clk) begin
    if (aw_valid || w_valid || b_valid || cq_valid || row_valid || deq_valid || qev_valid ||
        av_valid || dreq_valid || drsp_valid) begin
      last_activity <= cycle;
    end
    // port side too: a frame whose status was just taken has not reached the DMA side yet
    for (int p = 0; p < NP; p++) begin
      if (d_valid[p] || cls_valid[p] || st_valid[p]) last_activity <= cycle;
    end
  end

  function automatic int bufs_of(int len, int q);
    return (len + bufsz[q] - 1) / bufsz[q];
  endfunction

  task automatic fail(string msg);
    $display("FAIL at cycle %0d: %s", cycle, msg);
    $fatal(1, msg);
  endtask

  // ------------------------------------------------------------------ port drivers
  for (genvar p = 0; p < NP; p++) begin : g_port
    // data beats
    initial begin
      rxb_frame f;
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
            f.last_cycle = cycle;
            lbq[p].push_back(f);
            f = null;
          end else begin
            beat++;
          end
        end
      end
    end

    // classification records
    initial begin
      rxb_frame f;
      cls_valid[p] = 1'b0;
      cls[p]       = '0;
      f            = null;
      forever begin
        @(negedge clk);
        if ((f == null) && (fbq[p].size() != 0)) begin
          if ((cycle >= fbq[p][0].first_cycle + fbq[p][0].cls_delay) &&
              (cycle >= fbq[p][0].cls_cycle)) begin
            f = fbq[p].pop_front();
          end
        end
        cls_valid[p] = (f != null);
        if (f != null) begin
          cls[p]           = '0;
          cls[p].drop      = f.cls_drop;
          cls[p].replicate = f.replicate;
          cls[p].func_map  = f.replicate ? f.map : (64'(1) << f.func);
          cls[p].func      = FUNC_W'(f.func);
          cls[p].qid       = QID_W'(f.qid);
          cls[p].rss_hash  = f.rss;
          cls[p].hash_type = ebt_hash_type_e'(f.hash_type);
        end
        #1;
        if (cls_valid[p] && cls_ready[p]) begin
          admq[p].push_back(f);
          n_cls_done++;
          f = null;
        end
      end
    end

    // statuses
    initial begin
      rxb_frame f;
      st_valid[p] = 1'b0;
      st[p]       = '0;
      f           = null;
      forever begin
        @(negedge clk);
        if ((f == null) && (lbq[p].size() != 0)) begin
          if (cycle >= lbq[p][0].last_cycle + lbq[p][0].st_delay) begin
            f = lbq[p].pop_front();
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
          n_st_done++;
          f = null;
        end
      end
    end

    // admission outcome against the model's expectation (observed at the writer's
    // admission handshake)
    always @(posedge clk) begin
      if (rst_n && dut_rxbuf.u_adm.rsp_valid[p]) begin
        rxb_frame f;
        if (admq[p].size() == 0) fail("admission decision without a frame");
        f = admq[p][0];
        f.admits += int'(dut_rxbuf.u_adm.rsp_admit[p]);
        f.resp_left--;
        if (f.resp_left == 0) void'(admq[p].pop_front());
        f.decided  = (f.resp_left == 0);
        f.admitted = (f.admits != 0);
        if (f.replicate && f.decided && f.admits != f.exp_admits)
          fail($sformatf(
               "replicated frame %0d: %0d destinations admitted, model %0d",
               f.id,
               f.admits,
               f.exp_admits
               ));
        if (f.decided)
          case (f.fate)
            FATE_DELIVER, FATE_POST:
            if (!f.admitted) fail($sformatf("frame %0d refused, model admits it", f.id));
            FATE_ADM_DROP:
            if (f.admitted) fail($sformatf("frame %0d admitted, model refuses it", f.id));
            FATE_PAIR:
            if (f.admitted) pair_admits++;
            else pair_refusals++;
            // a stopped queue holds its frames until qm stops it: its quota may fill
            FATE_ANY: if (!f.admitted) exp_drops[int'(RXB_DROP_NO_SPACE)]++;
            default: ;
          endcase
      end
    end
  end

  // decisions of both ports in one cycle (the scenario the quota-edge test needs)
  if (NP > 1) begin : g_same
    always @(posedge clk) begin
      if (rst_n && dut_rxbuf.u_adm.rsp_valid[0] && dut_rxbuf.u_adm.rsp_valid[1]) begin
        same_cycle_decisions++;
      end
    end
  end

  // ------------------------------------------------------------------ drop events
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NumDrop; s++) begin
        if (drop_valid[s]) drops[int'(drop[s].cause)]++;
      end
      if (rxdma_drop_valid) rxdma_drops[int'(rxdma_drop.cause)]++;
    end
  end

  // ------------------------------------------------------------------ queue configuration
  task automatic push_qcfg(ebt_qop_e op, int q, int func, int blog2);
    @(negedge clk);
    qcfg_valid = 1'b1;
    qcfg       = '0;
    qcfg.op    = op;
    qcfg.rx    = 1'b1;
    qcfg.qid   = QID_W'(q);
    qcfg.func  = FUNC_W'(func);
    if (op != QOP_ENABLE) epoch[q] = (epoch[q] + 1) % 16;
    qcfg.epoch    = EPOCH_W'(epoch[q]);
    qcfg.buf_log2 = 4'(blog2);
    @(negedge clk);
    qcfg_valid = 1'b0;
    repeat (8) @(negedge clk);
  endtask

  task automatic q_enable(int q, int blog2);
    bufsz[q]     = 1 << blog2;
    qenabled[q]  = 1'b1;
    posted[q]    = 0;
    announced[q] = 0;
    consumed[q]  = 0;
    done_idx[q]  = 0;
    push_qcfg(QOP_ENABLE, q, q / QPF, blog2);
  endtask

  // Restart a queue without buffers: disable it (drained, acknowledged), then enable it.
  task automatic q_restart(int q, int blog2);
    if (qenabled[q]) begin
      auto_post[q] = 1'b0;
      qenabled[q]  = 1'b0;
      n_qack       = 0;
      push_qcfg(QOP_DISABLE, q, q / QPF, blog2);
      repeat (100) @(negedge clk);
      if (n_qack != 1 || last_qack_q != q) fail($sformatf("queue %0d not drained", q));
    end
    q_enable(q, blog2);
  endtask

  task automatic set_quotas();
    for (int f = 0; f < NF; f++) begin
      reg_write(ebt_regmap_pkg::REG_RXB_QUOTA, f, QInit);
      reg_write(ebt_regmap_pkg::REG_RXB_POOL, f, NumCells);
    end
    reg_write(ebt_regmap_pkg::REG_RXB_POOL_SIZE, 0, NumCells - NF * QInit);
  endtask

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
      baddr[q][slot] = Base + (longint'(q) << 20) + (longint'(slot) << 15) +
        64 * $urandom_range(0, (32768 - bufsz[q]) / 64);
      b_seen[q][slot] = 1'b0;
      posted[q]++;
    end
  endtask

  // availability: newly cached descriptors, the cache holding at most 16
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
          if (qenabled[qq] && n > 0) begin
            av_valid = 1'b1;
            av.qid   = QID_W'(qq);
            av.count = DESC_CNT_W'($urandom_range(1, n));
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

  // descriptor requests and responses (one per cycle, in request order)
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
      dreq_ready = ($urandom_range(99) < 70);
      #1;
      if (dreq_valid && dreq_ready) begin
        int q;
        int n;
        longint at;
        q = int'(dreq.qid);
        n = int'(dreq.count);
        if (n < 1 || n > announced[q] - consumed[q])
          fail(
            $sformatf(
            "descriptor request for %0d of queue %0d, %0d cached", n, q, announced[q] - consumed[q]
            ));
        at = cycle + $urandom_range(1, 4);
        for (int i = 0; i < n; i++) begin
          drq.push_back('{q: q, idx: consumed[q] + i, last: (i == n - 1), at: at});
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
  awrec_t awq                                                             [  $];
  brec_t  bq                                                              [  $];
  bit     tag_busy                                                        [128];
  int     n_wr_outst = 0;  // writes accepted on AW without their response
  int     max_wr_outst = 0;
  longint first_aw_cycle = -1;

  initial begin
    aw_ready = 1'b0;
    forever begin
      @(negedge clk);
      aw_ready = ($urandom_range(99) < ready_pct);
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
        if (first_aw_cycle < 0) first_aw_cycle = cycle;
        if ((a.addr % BB) != 0) fail("unaligned payload write");
        if ((a.addr % 4096) + a.beats * BB > 4096) fail("write crosses a 4 KB boundary");
        if (a.q < 0 || a.q >= NQ) fail("write outside the buffers");
        if (a.addr < baddr[a.q][a.slot] || a.addr + a.beats * BB > baddr[a.q][a.slot] + bufsz[a.q])
          fail($sformatf("write %h outside its buffer", a.addr));
        if (int'(aw.func) != a.q / QPF) fail("AW function is not the queue's owner");
        if (tag_busy[a.tag]) fail("write tag reused while outstanding");
        tag_busy[a.tag] = 1'b1;
        n_wr_outst++;
        if (n_wr_outst > max_wr_outst) max_wr_outst = n_wr_outst;
        if (n_wr_outst > int'(Cfg.rx_wr_outst))
          fail($sformatf("%0d payload writes outstanding, limit %0d", n_wr_outst, Cfg.rx_wr_outst));
        b_out[a.q][a.slot]++;
        b_seen[a.q][a.slot] = 1'b1;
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
      w_ready = ($urandom_range(99) < ready_pct);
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

  // write responses in any order among those due
  initial begin
    b_valid = 1'b0;
    b       = '0;
    forever begin
      @(negedge clk);
      b_valid = 1'b0;
      if (bq.size() != 0) begin
        int pick;
        int due  [$];
        foreach (bq[i]) if (bq[i].at <= cycle) due.push_back(i);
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

  // ------------------------------------------------------------------ completions
  initial begin
    cq_ready = 1'b0;
    forever begin
      @(negedge clk);
      cq_ready = ($urandom_range(99) < ready_pct);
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
    rxb_frame f;
    e    = ebt_rx_cmpl_t'(c.entry);
    q    = int'(c.qid);
    didx = int'(e.desc_idx);
    nb   = int'(e.buf_count);
    n_cmpl++;
    if (!c.rx) fail("completion is not RX");
    if (!qenabled[q]) fail($sformatf("completion for disabled queue %0d", q));
    if (int'(c.epoch) != epoch[q]) fail("completion with a stale epoch");
    if (int'(c.func) != q / QPF) fail("completion function is not the queue's owner");
    if (e.phase) fail("completion request with the phase bit set");
    // every payload write of the frame has its response
    for (int k = 0; k < nb; k++) begin
      int slot;
      slot = (didx + k) % 32;
      if (!b_seen[q][slot]) fail($sformatf("completion for unwritten buffer %0d/%0d", q, slot));
      if (b_out[q][slot] != 0) fail($sformatf("completion before the write response (q %0d)", q));
    end
    if (didx != done_idx[q])
      fail($sformatf("queue %0d: descriptor index %0d, expected %0d", q, didx, done_idx[q]));
    done_idx[q] = didx + nb;
    if (e.flags.dma_err) begin
      n_err_cmpl++;
      if (q != err_q) fail("unexpected DMA error completion");
    end else begin
      a0 = baddr[q][didx%32];
      id = 0;
      for (int i = 0; i < 4; i++) id |= int'(mem.exists(a0 + i) ? mem[a0+i] : 8'h00) << (8 * i);
      if (!frames.exists(id)) begin
        foreach (frames[k])
        if (frames[k].qid == q && !frames[k].delivered)
          $display(
            "  pending frame %0d len %0d port %0d first %0d",
            k,
            frames[k].len,
            frames[k].port,
            frames[k].first_cycle
          );
        $display("  completion len %0d bufs %0d idx %0d addr %h", e.length, nb, didx, a0);
        foreach (frames[k])
        if (frames[k].len == int'(e.length))
          $display(
            "  frame %0d q %0d port %0d first %0d last %0d delivered %0d",
            k,
            frames[k].qid,
            frames[k].port,
            frames[k].first_cycle,
            frames[k].last_cycle,
            frames[k].delivered
          );
        for (int i = 0; i < 8; i++) $display("  mem %h", mem.exists(a0 + i) ? mem[a0+i] : 8'hxx);
        fail($sformatf("completion for unknown frame %0d (q %0d)", id, q));
      end
      f = frames[id];
      if (f.replicate) begin
        int hit[$];
        int got[$];
        hit = f.rep_q.find_index(x) with (x == q);
        got = f.rep_got.find_index(x) with (x == q);
        if (hit.size() == 0) fail($sformatf("replica of frame %0d on queue %0d", id, q));
        if (got.size() != 0) fail($sformatf("second replica of frame %0d on queue %0d", id, q));
        f.rep_got.push_back(q);
        if (f.rep_got.size() == f.rep_q.size()) f.delivered = 1'b1;
      end else if (f.delivered) begin
        fail($sformatf("frame %0d completed twice", id));
      end
      if (f.fate != FATE_DELIVER && f.fate != FATE_PAIR && f.fate != FATE_ANY)
        fail($sformatf("frame %0d completed, model drops it", id));
      if (!f.admitted) fail($sformatf("frame %0d completed without admission", id));
      if (!f.replicate) f.delivered = 1'b1;
      if (!f.replicate && f.qid != q) fail("frame completed on the wrong queue");
      if (f.id < last_id[q][f.port]) fail("frames of one port completed out of order");
      last_id[q][f.port] = f.id;
      if (int'(e.length) != f.len)
        fail($sformatf("frame %0d length %0d, sent %0d", id, e.length, f.len));
      if (nb != bufs_of(f.len, q)) fail("buffer count");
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
    if (auto_post[q]) post(q, 32);
  endtask

  initial begin
    qerr_ready = 1'b0;
    forever begin
      @(negedge clk);
      qerr_ready = ($urandom_range(99) < 50);
      #1;
      if (qerr_valid && qerr_ready) begin
        n_qerr++;
        last_qerr = qerr;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && qack_valid) begin
      n_qack++;
      last_qack_q = int'(qack.qid);
    end
  end

  // ------------------------------------------------------------------ frame utilities
  function automatic rxb_frame mk(int port, int q, int len, fate_e fate);
    rxb_frame f;
    f = new(next_id, port, q / QPF, q, len);
    next_id++;
    f.fate       = fate;
    f.cls_delay  = $urandom_range(0, HdrBeats + 16);
    f.st_delay   = $urandom_range(0, 16);
    frames[f.id] = f;
    return f;
  endfunction

  task automatic send(rxb_frame f);
    txq[f.port].push_back(f);
    n_sent++;
  endtask

  task automatic wait_idle(int max_cycles);
    longint t0;
    bit idle;
    t0 = cycle;
    do begin
      @(negedge clk);
      idle = 1'b1;
      for (int p = 0; p < NP; p++) begin
        if (txq[p].size() || fbq[p].size() || lbq[p].size() || admq[p].size()) idle = 1'b0;
      end
      if (awq.size() || bq.size() || cq_valid) idle = 1'b0;
      // buffers posted that the descriptor cache model has still to announce
      for (int q = 0; q < NQ; q++) begin
        if (qenabled[q] && posted[q] > announced[q] && announced[q] - consumed[q] < 16) idle = 1'b0;
      end
      if (cycle - last_activity < 300) idle = 1'b0;
      if (n_cls_done != n_sent || n_st_done != n_sent) idle = 1'b0;
      if (cycle - t0 > max_cycles) fail("watchdog: traffic did not drain");
    end while (!idle);
  endtask

  function automatic int rand_len();
    int r;
    r = $urandom_range(0, 99);
    if (r < 10) return $urandom_range(4, 63);
    if (r < 40) return $urandom_range(60, 256);
    if (r < 70) return $urandom_range(257, 1024);
    return $urandom_range(1025, 1522);
  endfunction

  // ------------------------------------------------------------------ limits under traffic
  // The test's own accounting, from the receive buffer's specification: a destination is
  // charged to its quota bucket if its use plus a maximum frame fits RXB_QUOTA, else to its
  // pool bucket if that fits RXB_POOL and the pool's use of all functions plus a maximum
  // frame fits RXB_POOL_SIZE, else refused; on an idle buffer a bucket's use is the cells of
  // the function's stored frames charged to it (RXB_USED, RXB_POOL_USED).
  rxb_frame held             [ $];  // frames held on queues without buffers, in order
  int       held_b           [int];  // their bucket by frame id: 0 quota, 1 pool
  rxb_frame live             [ $];  // traffic of other functions meanwhile
  int       lim_q            [NF];  // limits last written by the test
  int       lim_p            [NF];
  int       lim_ps;
  int       lim_q_max        [NF];  // largest values written in the random part
  int       lim_p_max        [NF];
  int       lim_ps_max;
  int       n_lim_checks = 0;

  function automatic int cells_of(int len);
    int c;
    c = (len + CellB - 1) / CellB;
    return (c > R) ? R : c;
  endfunction

  rxb_frame rep_held[$];  // replicated frames held, every replica charged to the pool

  // cells of stored frames of function f (f < 0: of every function) in bucket b; a replica
  // counts for its own function until it has been delivered on that function's queue
  function automatic int m_use(int f, int b);
    int s;
    s = 0;
    foreach (held[i]) begin
      if ((f < 0 || held[i].func == f) && !held[i].delivered && held_b[held[i].id] == b)
        s += cells_of(held[i].len);
    end
    if (b == 1) begin
      foreach (rep_held[i]) begin
        foreach (rep_held[i].rep_q[k]) begin
          int q;
          int got[$];
          q   = rep_held[i].rep_q[k];
          got = rep_held[i].rep_got.find_index(x) with (x == q);
          if ((f < 0 || q / QPF == f) && got.size() == 0) s += cells_of(rep_held[i].len);
        end
      end
    end
    return s;
  endfunction

  // bucket the specification gives a new frame of function f, -1 when refused
  function automatic int m_predict(int f);
    if (m_use(f, 0) + R <= lim_q[f]) return 0;
    if (m_use(f, 1) + R <= lim_p[f] && m_use(-1, 1) + R <= lim_ps) return 1;
    return -1;
  endfunction

  task automatic set_lim(logic [11:0] addr, int f, int v);
    reg_write(addr, f, v);
    if (addr == ebt_regmap_pkg::REG_RXB_QUOTA) lim_q[f] = v;
    else if (addr == ebt_regmap_pkg::REG_RXB_POOL) lim_p[f] = v;
    else lim_ps = v;
  endtask

  // n frames of other functions (quota buckets only) on port 0
  task automatic send_live(int n);
    for (int i = 0; i < n; i++) begin
      rxb_frame f;
      f = mk(0, (i % 2) * QPF, rand_len(), FATE_ANY);
      live.push_back(f);
      send(f);
    end
  endtask

  // A frame of the queue's function, its fate predicted from the test's accounting, sent with
  // traffic of other functions; returns when the buffer is idle again.
  task automatic send_held(int port, int q, int len);
    rxb_frame f;
    int       b;
    b = m_predict(q / QPF);
    f = mk(port, q, len, (b < 0) ? FATE_ADM_DROP : FATE_DELIVER);
    if (b < 0) begin
      exp_drops[int'(RXB_DROP_NO_SPACE)]++;
    end else begin
      held.push_back(f);
      held_b[f.id] = b;
    end
    send(f);
    send_live(2);
    wait_idle(50000);
    if (f.delivered) fail($sformatf("frame %0d delivered from a queue without buffers", f.id));
  endtask

  // A maximum frame of the queue's function; once its decision is made and while its beats
  // still arrive, a limit is written (the decision stands).
  task automatic send_long_and_write(int q, logic [11:0] addr, int lf, int v);
    rxb_frame f;
    int       b;
    longint   t0;
    b              = m_predict(q / QPF);
    f              = mk(NP - 1, q, Cfg.max_frame_bytes, (b < 0) ? FATE_ADM_DROP : FATE_DELIVER);
    f.cls_delay    = 0;
    rate_pct[NP-1] = 100;
    if (b < 0) begin
      exp_drops[int'(RXB_DROP_NO_SPACE)]++;
    end else begin
      held.push_back(f);
      held_b[f.id] = b;
    end
    send(f);
    if (NP > 1) send_live(3);
    t0 = cycle;
    while (!f.decided) begin
      @(negedge clk);
      if (cycle - t0 > 20000) fail("long frame never decided");
    end
    if (f.last_cycle != 0) fail("long frame ended before the limit was written");
    set_lim(addr, lf, v);
    if (f.last_cycle != 0) fail("long frame ended before the write was answered");
    wait_idle(50000);
    for (int p = 0; p < NP; p++) rate_pct[p] = 60;
  endtask

  // RXB_USED of the given functions and RXB_POOL_USED on an idle buffer against the model
  task automatic check_use(string what);
    int d;
    for (int f = 0; f < NF; f++) begin
      int e;
      if (NF > 8 && f > 4) break;
      e = (m_use(f, 1) << 16) | m_use(f, 0);
      reg_read(ebt_regmap_pkg::REG_RXB_USED, f, d);
      if (d != e) begin
        foreach (frames[id]) begin
          rxb_frame x;
          x = frames[id];
          if (x.func == f && x.admitted && !x.delivered)
            $display(
              "  frame %0d q %0d len %0d fate %0d first %0d last %0d",
              id,
              x.qid,
              x.len,
              x.fate,
              x.first_cycle,
              x.last_cycle
            );
        end
        fail($sformatf("%s: RXB_USED of function %0d %h, expected %h", what, f, d, e));
      end
    end
    reg_read(ebt_regmap_pkg::REG_RXB_POOL_USED, 0, d);
    if (d != m_use(-1, 1))
      fail($sformatf("%s: RXB_POOL_USED %0d, expected %0d", what, d, m_use(-1, 1)));
    n_lim_checks++;
  endtask

  // number of frames of the list delivered
  function automatic int n_delivered(int q);
    int n;
    n = 0;
    foreach (held[i]) if (held[i].qid == q && held[i].delivered) n++;
    return n;
  endfunction

  // buffers for exactly the frames a holding queue still holds: every one delivered
  task automatic drain_all(int q);
    int n;
    n = 0;
    foreach (held[i]) if (held[i].qid == q && !held[i].delivered) n++;
    if (n != 0) drain_some(q, n);
  endtask

  // k more buffers on a holding queue: exactly its next k frames are delivered (every frame
  // fits one 2 KB buffer)
  task automatic drain_some(int q, int k);
    int n0;
    n0 = n_delivered(q);
    post(q, k);
    wait_idle(50000);
    if (n_delivered(q) != n0 + k) begin
      $display("  queue %0d: posted %0d announced %0d consumed %0d done %0d nonempty %0d", q,
               posted[q], announced[q], consumed[q], done_idx[q], dut_rxbuf.u_q.nonempty[q]);
      $display("  enabled %0d auto %0d av_valid %0d av.qid %0d av_ready %0d", qenabled[q],
               auto_post[q], av_valid, av.qid, av_ready);
      foreach (held[i])
      if (held[i].qid == q)
        $display(
          "  frame %0d len %0d admitted %0d delivered %0d first %0d last %0d",
          held[i].id,
          held[i].len,
          held[i].admitted,
          held[i].delivered,
          held[i].first_cycle,
          held[i].last_cycle
        );
      fail($sformatf(
           "queue %0d: %0d frames delivered, %0d buffers posted", q, n_delivered(q) - n0, k));
    end
  endtask

  // ------------------------------------------------------------------ the test
  // ------------------------------------------------------------------ the test
  // ------------------------------------------------------------------ the test
  // ------------------------------------------------------------------ the test
  int       data_rd;
  longint   t_last;
  longint   t_head;
  longint   t_deq;
  int       nfr;
  int       fa;
  int       qa;
  int       qb;
  int       qc;
  int       qd;
  rxb_frame pf      [2];

  // cycle watchdog
  initial begin
    #(10 * 64'd4_000_000);
    fail("watchdog: test did not finish");
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    qcfg_valid = 1'b0;
    qcfg       = '0;
    reg_valid  = 1'b0;
    reg_req    = '0;
    for (int p = 0; p < NP; p++) rate_pct[p] = 50;
    for (int q = 0; q < NQ; q++) begin
      bufsz[q] = 256;
      epoch[q] = 0;
      for (int p = 0; p < NP; p++) last_id[q][p] = 0;
    end
    for (int f = 0; f < NF; f++) begin
      defq[f]           = '0;
      fcfg[f]           = '0;
      fcfg[f].enable    = 1'b1;
      fcfg[f].rxq_base  = QID_W'(f * QPF);
      fcfg[f].rxq_count = (QID_W + 1)'(QPF);
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // ---------------------------------------------------------------- registers
    reg_read(ebt_regmap_pkg::REG_RXB_FREE, 0, data_rd);
    if (data_rd != NumCells) fail($sformatf("RXB_FREE %0d after reset", data_rd));
    set_quotas();
    reg_read(ebt_regmap_pkg::REG_RXB_QUOTA, 1, data_rd);
    if (data_rd != QInit) fail("RXB_QUOTA read back");

    // ---------------------------------------------------------------- idle latency
    // A 64-byte frame on an idle block, its classification at once and its status 12
    // cycles after the last beat (the parse budget): status to queue event, and the
    // selector's grant to payload AW.
    qa = 1 * QPF;
    q_enable(qa, 8);
    post(qa, 8);
    repeat (40) @(negedge clk);
    begin
      rxb_frame f;
      longint   t_st;
      f              = mk(0, qa, 64, FATE_DELIVER);
      f.cls_delay    = 0;
      f.st_delay     = 12;
      rate_pct[0]    = 100;
      first_aw_cycle = -1;
      send(f);
      @(posedge clk iff (d_valid[0] && d_ready[0] && d_last[0]));
      t_last = cycle;
      @(posedge clk iff (st_valid[0] && st_ready[0]));
      t_st = cycle;
      @(posedge clk iff (qev_valid && qev_ready && !qev.flushed));
      t_head = cycle;
      @(posedge clk iff dut_rxdma.grant_valid);
      t_deq = cycle;
      wait_idle(5000);
      $display("latency: last beat to queue event %0d, status to queue event %0d", t_head - t_last,
               t_head - t_st);
      $display("latency: selection to payload AW %0d cycles", first_aw_cycle - t_deq);
      if (t_head - t_st > 8) fail("frame end (status) to enqueue latency over budget");
      if (first_aw_cycle - t_deq > 20) fail("selection to payload AW latency over budget");
      if (!f.delivered) fail("latency frame not delivered");
    end

    // ---------------------------------------------------------------- random traffic
    // Queues of four functions with different buffer sizes, buffers posted as consumed.
    for (int k = 0; k < 8; k++) begin
      int q;
      q = (k % 4) * QPF + (k / 4);
      if (q != qa) q_enable(q, 8 + (k % 7));
      auto_post[q] = 1'b1;
      post(q, 32);
    end
    auto_post[qa] = 1'b1;
    post(qa, 32);
    for (int p = 0; p < NP; p++) rate_pct[p] = (NP > 1) ? 35 : 60;
    nfr = (CfgSel == 0) ? 800 : 300;
    for (int i = 0; i < nfr; i++) begin
      int k;
      k = $urandom_range(0, 7);
      send(mk($urandom_range(0, NP - 1), (k % 4) * QPF + (k / 4), rand_len(), FATE_DELIVER));
    end
    wait_idle(2_000_000);
    foreach (frames[id]) begin
      if (frames[id].fate == FATE_DELIVER && !frames[id].delivered)
        fail($sformatf("frame %0d not delivered", id));
    end
    $display("random traffic: %0d completions", n_cmpl);

    // ---------------------------------------------------------------- line rate
    // 128-byte frames on every port at 100 Gb/s (one per 5.92 cycles per port, preamble and
    // gap included) over 64 queues of 16 functions, write responses after 200 cycles.
    if (CfgSel == 0) begin
      int     nq;
      int     per_port;
      int     c0;
      int     d0;
      longint t0;
      longint t1;
      real    mpps;
      nq       = 64;
      per_port = 1500;
      for (int k = 0; k < nq; k++) begin
        int q;
        q = (k % 16) * QPF + 4 + (k / 16);
        q_enable(q, 8);
        auto_post[q] = 1'b1;
        post(q, 32);
      end
      repeat (400) @(negedge clk);
      ready_pct = 100;
      b_lat_max = 200;
      for (int p = 0; p < NP; p++) rate_pct[p] = 100;
      c0 = n_cmpl;
      d0 = drops[0] + drops[1] + drops[2] + drops[3] + drops[4] + drops[5];
      t0 = cycle;
      for (int i = 0; i < per_port; i++) begin
        while (real'(cycle - t0) < real'(i) * 5.92) @(negedge clk);
        for (int p = 0; p < NP; p++) begin
          int k;
          k = $urandom_range(0, nq - 1);
          send(mk(p, (k % 16) * QPF + 4 + (k / 16), 128, FATE_DELIVER));
        end
      end
      wait_idle(200000);
      t1   = last_activity;
      mpps = real'(n_cmpl - c0) / (real'(t1 - t0) * 2.0e-3);
      $display("line rate: %0d frames in %0d cycles, %0.1f Mpps (offered 168.9)", n_cmpl - c0,
               t1 - t0, mpps);
      if (n_cmpl - c0 != NP * per_port) fail("line rate: frames lost");
      if (drops[0] + drops[1] + drops[2] + drops[3] + drops[4] + drops[5] != d0)
        fail("line rate: frames dropped");
      // the run ends with the last response's latency after the last frame
      if (real'(t1 - t0 - 400) > real'(per_port) * 5.92 * 1.02) fail("line rate not sustained");
      ready_pct = 80;
      b_lat_max = 60;
    end

    // ---------------------------------------------------------------- quota edge, both ports
    fa = 2;
    qb = fa * QPF + 1;
    q_restart(qb, 8);  // no buffers: frames stay stored
    reg_write(ebt_regmap_pkg::REG_RXB_QUOTA, fa, R);
    reg_write(ebt_regmap_pkg::REG_RXB_POOL, fa, 0);
    for (int p = 0; p < NP; p++) rate_pct[p] = 100;
    if (NP > 1) begin
      // only one maximum frame fits the quota: exactly one of two same-cycle frames
      for (int p = 0; p < 2; p++) begin
        pf[p]           = mk(p, qb, 64, FATE_PAIR);
        pf[p].cls_cycle = cycle + 40;
        send(pf[p]);
      end
      wait_idle(5000);
      if (pair_admits != 1 || pair_refusals != 1)
        fail($sformatf("quota edge: %0d admitted, %0d refused", pair_admits, pair_refusals));
      exp_drops[int'(RXB_DROP_NO_SPACE)] += 1;
      // quota 2R+1 with one cell used: both fit together (1 + 2R)
      reg_write(ebt_regmap_pkg::REG_RXB_QUOTA, fa, 2 * R + 1);
      for (int p = 0; p < 2; p++) begin
        pf[p]           = mk(p, qb, 64, FATE_DELIVER);
        pf[p].cls_cycle = cycle + 40;
        send(pf[p]);
      end
      wait_idle(5000);
      // three cells used: 3 + R fits, 3 + 2R does not
      pair_admits   = 0;
      pair_refusals = 0;
      for (int p = 0; p < 2; p++) begin
        pf[p]           = mk(p, qb, 64, FATE_PAIR);
        pf[p].cls_cycle = cycle + 40;
        send(pf[p]);
      end
      wait_idle(5000);
      if (pair_admits != 1 || pair_refusals != 1)
        fail($sformatf("quota edge 2: %0d admitted, %0d refused", pair_admits, pair_refusals));
      exp_drops[int'(RXB_DROP_NO_SPACE)] += 1;
      // pool: quota 0, the pool has room for exactly one maximum frame
      fa = 3;
      qc = fa * QPF + 1;
      q_restart(qc, 8);
      reg_write(ebt_regmap_pkg::REG_RXB_QUOTA, fa, 0);
      reg_write(ebt_regmap_pkg::REG_RXB_POOL, fa, NumCells);
      reg_write(ebt_regmap_pkg::REG_RXB_POOL_SIZE, 0, R);
      pair_admits   = 0;
      pair_refusals = 0;
      for (int p = 0; p < 2; p++) begin
        pf[p]           = mk(p, qc, 64, FATE_PAIR);
        pf[p].cls_cycle = cycle + 40;
        send(pf[p]);
      end
      wait_idle(5000);
      if (pair_admits != 1 || pair_refusals != 1)
        fail($sformatf("pool edge: %0d admitted, %0d refused", pair_admits, pair_refusals));
      exp_drops[int'(RXB_DROP_NO_SPACE)] += 1;
      if (same_cycle_decisions < 4) fail("the same-cycle admissions did not happen");
    end else begin
      // one port: the quota holds one maximum frame, then the trimmed use plus R does not fit
      pf[0] = mk(0, qb, 64, FATE_DELIVER);
      send(pf[0]);
      wait_idle(5000);
      pf[0] = mk(0, qb, 64, FATE_ADM_DROP);
      send(pf[0]);
      wait_idle(5000);
      exp_drops[int'(RXB_DROP_NO_SPACE)] += 1;
      fa = 3;
      qc = fa * QPF + 1;
      q_restart(qc, 8);
      reg_write(ebt_regmap_pkg::REG_RXB_QUOTA, fa, 0);
      reg_write(ebt_regmap_pkg::REG_RXB_POOL, fa, R);
      pf[0] = mk(0, qc, 64, FATE_DELIVER);
      send(pf[0]);
      wait_idle(5000);
      pf[0] = mk(0, qc, 64, FATE_ADM_DROP);
      send(pf[0]);
      wait_idle(5000);
      exp_drops[int'(RXB_DROP_NO_SPACE)] += 1;
    end

    // ---------------------------------------------------------------- isolation
    // Queue qb holds its frames (no buffers) and fills its function's quota; frames to it
    // beyond the quota are dropped while another function's queue keeps flowing.
    reg_write(ebt_regmap_pkg::REG_RXB_POOL_SIZE, 0, NumCells / 2);
    reg_write(ebt_regmap_pkg::REG_RXB_QUOTA, 2, R + 9);
    begin
      int used;
      int q_live;
      used   = (NP > 1) ? 4 : 1;  // cells of frames already stored on qb
      q_live = 0 * QPF + 0;  // random-traffic queue of function 0, buffers posted
      for (int i = 0; i < 16; i++) begin
        rxb_frame f;
        f =
          mk(0, qb, $urandom_range(16, CellB), (used + R <= R + 9) ? FATE_DELIVER : FATE_ADM_DROP);
        if (f.fate == FATE_DELIVER) used++;
        else exp_drops[int'(RXB_DROP_NO_SPACE)]++;
        f.cls_delay = 0;
        send(f);
        for (int j = 0; j < 4; j++) send(mk(NP - 1, q_live, rand_len(), FATE_DELIVER));
        wait_idle(20000);
      end
      // the held frames flow once buffers are posted
      auto_post[qb] = 1'b1;
      auto_post[qc] = 1'b1;
      post(qb, 32);
      post(qc, 32);
      wait_idle(20000);
    end
    set_quotas();

    // ---------------------------------------------------------------- limits under traffic
    // RXB_QUOTA, RXB_POOL and RXB_POOL_SIZE written while frames of the function are stored
    // (queues without buffers), being received and being read, with other functions'
    // traffic flowing; RXB_USED and RXB_POOL_USED read against the test's accounting.
    begin
      int fx;
      int fy;
      int qx;
      int qy;
      int d;
      int d2;
      fx = 2;
      fy = 3;
      qx = fx * QPF + 1;
      qy = fy * QPF + 1;
      q_restart(qx, 11);
      q_restart(qy, 11);
      for (int f = 0; f < NF; f++) begin
        lim_q[f] = QInit;
        lim_p[f] = NumCells;
      end
      lim_ps = NumCells - NF * QInit;
      // other functions: quota buckets only, room for their traffic
      for (int f = 0; f < 2; f++) begin
        set_lim(ebt_regmap_pkg::REG_RXB_QUOTA, f, (CfgSel == 0) ? 16 * R : 3 * R);
        set_lim(ebt_regmap_pkg::REG_RXB_POOL, f, 0);
      end
      for (int p = 0; p < NP; p++) rate_pct[p] = 60;
      wait_idle(20000);
      check_use("idle before");
      // quota bucket only
      set_lim(ebt_regmap_pkg::REG_RXB_QUOTA, fx, 3 * R);
      set_lim(ebt_regmap_pkg::REG_RXB_POOL, fx, 0);
      for (int i = 0; i < R; i++) send_held(i % NP, qx, $urandom_range(16, CellB));
      check_use("quota, R one-cell frames");
      // lowered below the use while a maximum frame decided before the write is received
      send_long_and_write(qx, ebt_regmap_pkg::REG_RXB_QUOTA, fx, 1);
      reg_read(ebt_regmap_pkg::REG_RXB_QUOTA, fx, d);
      if (d != 1) fail("RXB_QUOTA read back after the write under traffic");
      check_use("quota lowered below the use");
      for (int i = 0; i < 3; i++) send_held(i % NP, qx, $urandom_range(16, 3 * CellB));
      if (m_predict(fx) != -1) fail("test: the lowered quota should refuse");
      // the pool takes it while the quota refuses
      set_lim(ebt_regmap_pkg::REG_RXB_POOL, fx, R);
      send_held(0, qx, $urandom_range(16, CellB));
      send_held(NP - 1, qx, $urandom_range(16, CellB));  // pool limit full now
      check_use("pool bucket while the quota refuses");
      // raised: the next decision admits to the quota again
      set_lim(ebt_regmap_pkg::REG_RXB_QUOTA, fx, 3 * R);
      send_held(0, qx, $urandom_range(16, CellB));
      check_use("quota raised");
      // lowered again, then the use falls as frames are read: refused until the use is a
      // maximum frame below the limit; the limit written while frames are being read
      set_lim(ebt_regmap_pkg::REG_RXB_QUOTA, fx, R + 2);
      for (int k = 0; k < 6; k++) begin
        int n;
        int n0;
        n  = (k < 2) ? R / 2 : 1;
        n0 = n_delivered(qx);
        post(qx, n);
        if (k == 3) set_lim(ebt_regmap_pkg::REG_RXB_QUOTA, fx, R + 3);
        wait_idle(50000);
        if (n_delivered(qx) != n0 + n) fail("quota test: frames delivered do not match buffers");
        check_use($sformatf("quota lowered, use falling, step %0d", k));
        send_held(k % NP, qx, $urandom_range(16, CellB));
      end
      if (m_use(fx, 0) + R > lim_q[fx]) fail("test: the use never fell below the limit");
      check_use("quota after the use fell");
      // a write that changes no value changes no count
      reg_read(ebt_regmap_pkg::REG_RXB_USED, fx, d);
      set_lim(ebt_regmap_pkg::REG_RXB_QUOTA, fx, lim_q[fx]);
      set_lim(ebt_regmap_pkg::REG_RXB_POOL, fx, lim_p[fx]);
      set_lim(ebt_regmap_pkg::REG_RXB_POOL_SIZE, 0, lim_ps);
      reg_read(ebt_regmap_pkg::REG_RXB_USED, fx, d2);
      if (d2 != d) fail("a write of the same limit changed RXB_USED");
      // everything of fx read out
      drain_all(qx);
      check_use("quota test drained");

      // pool size lowered below the pool's use, two functions in the pool
      set_lim(ebt_regmap_pkg::REG_RXB_QUOTA, fx, 0);
      set_lim(ebt_regmap_pkg::REG_RXB_QUOTA, fy, 0);
      set_lim(ebt_regmap_pkg::REG_RXB_POOL, fx, NumCells);
      set_lim(ebt_regmap_pkg::REG_RXB_POOL, fy, NumCells);
      set_lim(ebt_regmap_pkg::REG_RXB_POOL_SIZE, 0, 2 * R + 2);
      send_held(0, qx, $urandom_range(16, CellB));
      send_held(NP - 1, qy, $urandom_range(16, CellB));
      check_use("pool, two functions");
      send_long_and_write(qx, ebt_regmap_pkg::REG_RXB_POOL_SIZE, 0, 1);
      check_use("pool size lowered below the use");
      send_held(0, qx, $urandom_range(16, CellB));
      send_held(NP - 1, qy, $urandom_range(16, CellB));
      // the quota of fx raised: its next frame goes to the quota bucket, the pool refuses fy
      set_lim(ebt_regmap_pkg::REG_RXB_QUOTA, fx, 2 * R);
      if (m_predict(fx) != 0 || m_predict(fy) != -1) fail("test: quota raise plan");
      send_held(0, qx, $urandom_range(16, CellB));
      send_held(NP - 1, qy, $urandom_range(16, CellB));
      check_use("quota raised while the pool refuses");
      // still below the use; frames keep their bucket: reading fx's pool frames lowers the
      // pool only, and the pool admits again once its use is a maximum frame below the size
      set_lim(ebt_regmap_pkg::REG_RXB_POOL_SIZE, 0, R + 1);
      drain_some(qx, 1);
      check_use("one pool frame of fx read");
      if (m_predict(fy) != -1) fail("test: pool plan, first frame read");
      send_held(NP - 1, qy, $urandom_range(16, CellB));
      drain_some(qx, 1);
      check_use("the maximum pool frame of fx read");
      if (m_predict(fy) != 1) fail("test: pool plan, maximum frame read");
      send_held(NP - 1, qy, $urandom_range(16, CellB));
      check_use("pool admits again");
      // the pool size raised under traffic: the next decisions use it
      set_lim(ebt_regmap_pkg::REG_RXB_POOL_SIZE, 0, 2 * R + 4);
      send_held(NP - 1, qy, $urandom_range(16, CellB));
      drain_some(qx, 1);
      send_held(NP - 1, qy, $urandom_range(16, CellB));
      send_held(0, qx, $urandom_range(16, CellB));
      check_use("pool size raised");
      drain_all(qx);
      drain_all(qy);
      check_use("pool test drained");

      // random limits of fx and fy and the pool size written every few cycles while frames
      // of fx, fy and others flow; RXB_USED and RXB_POOL_USED never exceed the largest
      // limit written (a frame is admitted only within a limit)
      auto_post[qx] = 1'b1;
      auto_post[qy] = 1'b1;
      post(qx, 32);
      post(qy, 32);
      for (int f = 0; f < NF; f++) begin
        lim_q_max[f] = lim_q[f];
        lim_p_max[f] = lim_p[f];
      end
      lim_ps_max = lim_ps;
      for (int p = 0; p < NP; p++) rate_pct[p] = 90;
      for (int i = 0; i < ((CfgSel == 0) ? 240 : 120); i++) begin
        rxb_frame f;
        int       lf;
        int       v;
        f = mk(i % NP, (i % 3 == 2) ? 0 : ((i % 3 == 0) ? qx : qy), rand_len(), FATE_ANY);
        live.push_back(f);
        send(f);
        repeat ($urandom_range(2, 30)) @(negedge clk);
        lf = (i % 2 == 0) ? fx : fy;
        v  = $urandom_range(0, 4 * R);
        case ($urandom_range(
          0, 3
        ))
          0: set_lim(ebt_regmap_pkg::REG_RXB_QUOTA, lf, v);
          1: set_lim(ebt_regmap_pkg::REG_RXB_POOL, lf, v);
          2: set_lim(ebt_regmap_pkg::REG_RXB_POOL_SIZE, 0, $urandom_range(0, 6 * R));
          default: begin
            reg_read(ebt_regmap_pkg::REG_RXB_USED, lf, d);
            reg_read(ebt_regmap_pkg::REG_RXB_POOL_USED, 0, d2);
            if ((d & 16'hFFFF) > lim_q_max[lf] || (d >> 16) > lim_p_max[lf] || d2 > lim_ps_max)
              fail($sformatf("RXB_USED %h / RXB_POOL_USED %0d above every limit written", d, d2));
          end
        endcase
        lim_q_max[lf] = (lim_q[lf] > lim_q_max[lf]) ? lim_q[lf] : lim_q_max[lf];
        lim_p_max[lf] = (lim_p[lf] > lim_p_max[lf]) ? lim_p[lf] : lim_p_max[lf];
        lim_ps_max    = (lim_ps > lim_ps_max) ? lim_ps : lim_ps_max;
      end
      wait_idle(200000);
      check_use("random limits, drained");
      begin
        int n_adm;
        n_adm = 0;
        foreach (live[i]) begin
          if (!live[i].decided) fail($sformatf("frame %0d never decided", live[i].id));
          if (live[i].admitted && !live[i].delivered)
            fail($sformatf("admitted frame %0d not delivered", live[i].id));
          n_adm += int'(live[i].admitted);
        end
        if (n_adm < live.size() / 4) fail("limits under traffic: too few frames admitted");
        $display("limits under traffic: %0d use checks, %0d of %0d other frames admitted",
                 n_lim_checks, n_adm, live.size());
      end

      // Replicas of frames stored once are each charged to their function's pool bucket, so
      // the pool's use exceeds the cells of the buffer when the PF allows it: every count
      // must hold it (no wrap).
      for (int f = 0; f < 4; f++) begin
        defq[f] = QID_W'(1);
        q_restart(f * QPF + 1, 11);
        set_lim(ebt_regmap_pkg::REG_RXB_QUOTA, f, 0);
        set_lim(ebt_regmap_pkg::REG_RXB_POOL, f, 16'hFFFF);
      end
      set_lim(ebt_regmap_pkg::REG_RXB_POOL_SIZE, 0, 16'hFFFF);
      for (int i = 0; i < rxb_num_shared(NF); i++) begin
        rxb_frame f;
        f            = mk(i % NP, 0, Cfg.max_frame_bytes, FATE_DELIVER);
        f.replicate  = 1'b1;
        f.map        = 64'hF;
        f.resp_left  = 4;
        f.exp_admits = 4;
        for (int k = 0; k < 4; k++) f.rep_q.push_back(k * QPF + 1);
        for (int k = 0; k < 4; k++) if (m_predict(k) != 1) fail("test: replica plan");
        rep_held.push_back(f);
        send(f);
        wait_idle(50000);
      end
      check_use("replicas held, pool use above the buffer's cells");
      reg_read(ebt_regmap_pkg::REG_RXB_POOL_USED, 0, d);
      if ((CfgSel != 0) && d <= NumCells) fail("test: the replica charges should exceed the cells");
      for (int f = 0; f < 4; f++) begin
        auto_post[f*QPF+1] = 1'b1;
        post(f * QPF + 1, 32);
      end
      wait_idle(100000);
      check_use("replicas read");
      for (int f = 0; f < 4; f++) defq[f] = '0;
      for (int p = 0; p < NP; p++) rate_pct[p] = 100;
    end
    set_quotas();

    // ---------------------------------------------------------------- drain with frames held
    qd = 1 * QPF + 1;
    q_restart(qd, 9);
    for (int i = 0; i < 5; i++) begin
      send(mk(i % NP, qd, $urandom_range(60, 2 * CellB), FATE_POST));
      exp_drops[int'(RXB_DROP_QUEUE_OFF)]++;
      // Compact's quota and pool hold fewer than the seven maximum-frame reservations per
      // port that back-to-back frames may charge at once (the receive buffer page,
      // "Admission"): one frame at a time there
      if (CfgSel != 0) wait_idle(20000);
    end
    wait_idle(20000);
    n_qack       = 0;
    qenabled[qd] = 1'b0;
    push_qcfg(QOP_DISABLE, qd, 1, 9);
    repeat (200) @(negedge clk);
    if (n_qack != 1 || last_qack_q != qd) fail("no drain acknowledgement");
    // a frame to the disabled queue is refused at its start
    send(mk(0, qd, 100, FATE_ADM_DROP));
    exp_drops[int'(RXB_DROP_QUEUE_OFF)]++;
    wait_idle(5000);

    // ---------------------------------------------------------------- errored-frame discard
    fcfg[1].rx_discard = 1'b1;
    for (int i = 0; i < 6; i++) begin
      rxb_frame f;
      f = mk(i % NP, qa, rand_len(), (i % 2) ? FATE_POST : FATE_DELIVER);
      if (i % 2) begin
        f.flags = 16'h0040;  // FCS error
        exp_drops[int'(RXB_DROP_ERROR)]++;
      end else begin
        f.flags = 16'h0015;  // checksums good, fragment: not an error
      end
      send(f);
      // Compact's quota holds two maximum-frame reservations: one frame at a time there
      if (CfgSel != 0) wait_idle(20000);
    end
    wait_idle(20000);
    fcfg[1].rx_discard = 1'b0;
    begin
      rxb_frame f;
      f       = mk(0, qa, 200, FATE_DELIVER);
      f.flags = 16'h0042;  // FCS error and IPv4 header checksum bad: delivered
      send(f);
      f          = mk(0, qa, 90, FATE_ADM_DROP);
      f.cls_drop = 1'b1;
      exp_drops[int'(RXB_DROP_NO_DEST)]++;
      send(f);
      wait_idle(20000);
    end

    // ---------------------------------------------------------------- replication
    // Frames subscribed by functions 0 to 3 go once into the buffer and to each function's
    // default queue; function 3's default queue is outside its range, so its replica is
    // refused (counted) and the others delivered; unicast frames run in between.
    for (int f = 0; f < NF; f++) defq[f] = QID_W'(DefqRel);
    defq[3] = QID_W'(QPF + 1);
    for (int f = 0; f < 3; f++) begin
      int q;
      q = f * QPF + DefqRel;
      if (!qenabled[q]) q_enable(q, 8 + f);
      auto_post[q] = 1'b1;
      post(q, 32);
    end
    for (int i = 0; i < 24; i++) begin
      rxb_frame f;
      f            = mk(i % NP, 0, rand_len(), FATE_DELIVER);
      f.replicate  = 1'b1;
      f.map        = 64'hF;
      f.resp_left  = 4;
      f.exp_admits = 3;
      for (int k = 0; k < 3; k++) f.rep_q.push_back(k * QPF + DefqRel);
      exp_drops[int'(RXB_DROP_QUEUE_OFF)]++;
      send(f);
      if (i % 3 == 0) send(mk((i + 1) % NP, qa, rand_len(), FATE_DELIVER));
      // Compact's small quotas hold only a few maximum frames: one frame at a time there
      if (CfgSel != 0) wait_idle(20000);
    end
    wait_idle(50000);
    if (dut_rxbuf.u_q.u_shr.busy != '0) fail("shared-frame slot still held");
    // Function 2's default queue has no buffers: its replicas stay stored while the other
    // replicas of the same frames are written and enough other traffic passes to reuse
    // every free cell; then buffers are posted and the held replicas must be intact.
    begin
      int q2;
      q2 = 2 * QPF + DefqRel;
      q_restart(q2, 8);
      for (int i = 0; i < 6; i++) begin
        rxb_frame f;
        f            = mk(i % NP, 0, $urandom_range(60, 2 * CellB), FATE_DELIVER);
        f.replicate  = 1'b1;
        f.map        = 64'h7;
        f.resp_left  = 3;
        f.exp_admits = 3;
        for (int k = 0; k < 3; k++) f.rep_q.push_back(k * QPF + DefqRel);
        send(f);
        // one at a time: a reservation waiting for its trim must not count against the next
        wait_idle(20000);
      end
      if (dut_rxbuf.u_q.u_shr.busy == '0) fail("replicas waiting on a queue hold no slot");
      for (int i = 0; i < NumCells / R + 8; i++) begin
        send(mk(i % NP, qa, Cfg.max_frame_bytes, FATE_DELIVER));
        if (i % ((CfgSel == 0) ? 4 : 1) == 0) wait_idle(20000);
      end
      wait_idle(200000);
      auto_post[q2] = 1'b1;
      post(q2, 32);
      wait_idle(20000);
      // the same with the queue disabled instead: its replicas are dropped
      q_restart(q2, 8);
      for (int i = 0; i < 4; i++) begin
        rxb_frame f;
        f            = mk(i % NP, 0, $urandom_range(60, 2 * CellB), FATE_DELIVER);
        f.replicate  = 1'b1;
        f.map        = 64'h7;
        f.resp_left  = 3;
        f.exp_admits = 3;
        for (int k = 0; k < 2; k++) f.rep_q.push_back(k * QPF + DefqRel);
        exp_drops[int'(RXB_DROP_QUEUE_OFF)]++;
        send(f);
        wait_idle(20000);
      end
      n_qack       = 0;
      qenabled[q2] = 1'b0;
      push_qcfg(QOP_DISABLE, q2, 2, 8);
      repeat (200) @(negedge clk);
      if (n_qack != 1) fail("no drain acknowledgement for the replica queue");
      if (dut_rxbuf.u_q.u_shr.busy != '0) fail("shared-frame slot held after the flush");
    end

    // ---------------------------------------------------------------- function-level reset
    // Function 1 in reset: its frames are refused at their start; then qm scrubs one of its
    // queues holding frames, which drops them; the function leaves reset and receives again.
    begin
      int qs;
      int free0;
      int free1;
      qs = 1 * QPF + 1;
      q_restart(qs, 8);
      wait_idle(20000);
      repeat (4) @(negedge clk);
      if (!fm_idle[1]) fail("function 1 not idle before holding frames");
      reg_read(ebt_regmap_pkg::REG_RXB_FREE, 0, free0);
      for (int i = 0; i < 3; i++) begin
        send(mk(i % NP, qs, $urandom_range(60, 2 * CellB), FATE_POST));
        exp_drops[int'(RXB_DROP_QUEUE_OFF)]++;
        wait_idle(20000);
      end
      if (fm_idle[1]) fail("function 1 idle while holding frames");
      fcfg[1].flr_active = 1'b1;
      for (int i = 0; i < 3; i++) begin
        send(mk(i % NP, qa, rand_len(), FATE_ADM_DROP));
        exp_drops[int'(RXB_DROP_FUNC_OFF)]++;
      end
      wait_idle(20000);
      qenabled[qs] = 1'b0;
      push_qcfg(QOP_SCRUB, qs, 1, 8);
      repeat (200) @(negedge clk);
      if (!fm_idle[1]) fail("function 1 not idle after the scrub freed its frames");
      reg_read(ebt_regmap_pkg::REG_RXB_FREE, 0, free1);
      if (free1 != free0) fail($sformatf("scrub freed %0d cells short", free0 - free1));
      fcfg[1].flr_active = 1'b0;
      send(mk(0, qa, rand_len(), FATE_DELIVER));
      wait_idle(20000);
    end

    // ---------------------------------------------------------------- scrub of an eligible queue
    // The writer is held (no AW ready) until its selections back up and the search waits for
    // room; queue qs then has a head frame and its buffer cached (eligible, not selected)
    // when qm scrubs it and enables it again at once, without buffers, and a frame of two
    // buffers arrives. The restarted queue must not be selected before its two buffers are
    // cached (receive DMA page, "Selection": eligible only with enough descriptors for the
    // head frame or after a read error): no drop, no completion; once posted, delivered.
    begin
      int qs;
      int fill[$];
      int d0[8];
      rxb_frame f;
      qs = 2 * QPF + 1;
      // six queues of other functions: each holds at most one selection in the writer's
      // queue of selections, which must pass its room mark
      for (int g = 0; g < NF && fill.size() < 6; g++) begin
        if (g == 2) continue;
        for (int r = 0; r < 2 && fill.size() < 6; r++) fill.push_back(g * QPF + QPF - 1 - r);
      end
      foreach (fill[k]) begin
        q_restart(fill[k], 11);
        auto_post[fill[k]] = 1'b1;
        post(fill[k], 32);
      end
      q_restart(qs, 11);
      wait_idle(20000);
      $display("scrub case: writer held from cycle %0d", cycle);
      ready_pct = 0;
      for (int i = 0; i < 8 && dut_rxdma.sel_room; i++) begin
        foreach (fill[k]) send(mk(k % NP, fill[k], $urandom_range(60, 200), FATE_DELIVER));
        repeat (600) @(negedge clk);
      end
      if (dut_rxdma.sel_room) fail("scrub case: the search never waited for room");
      send(mk(0, qs, $urandom_range(60, 200), FATE_POST));
      exp_drops[int'(RXB_DROP_QUEUE_OFF)]++;
      post(qs, 1);
      repeat (600) @(negedge clk);
      if (dut_rxdma.u_sel.elig_cnt[2] == 0)
        fail("scrub case: queue not eligible while the writer is held");
      qenabled[qs] = 1'b0;
      push_qcfg(QOP_SCRUB, qs, 2, 11);
      q_enable(qs, 8);
      d0 = rxdma_drops;
      f  = mk(0, qs, 300 + $urandom_range(0, 150), FATE_DELIVER);
      send(f);
      repeat (600) @(negedge clk);
      ready_pct = 80;
      repeat (3000) @(negedge clk);
      if (rxdma_drops != d0) fail("scrub case: restarted queue's frame dropped by rxdma");
      if (f.delivered) fail("scrub case: frame delivered without its buffers");
      post(qs, 2);
      wait_idle(50000);
      if (!f.delivered) fail("scrub case: frame not delivered after its buffers");
      $display("scrub case: restarted queue's frame delivered with its buffers");
    end

    // ---------------------------------------------------------------- write error
    err_q = 3 * QPF;
    q_restart(err_q, 8);
    post(err_q, 32);
    err_lo = baddr[err_q][2];
    err_hi = baddr[err_q][2] + 256;
    for (int i = 0; i < 8; i++) begin
      rxb_frame f;
      f = mk(0, err_q, $urandom_range(60, 250), (i < 2) ? FATE_DELIVER : FATE_ANY);
      send(f);
    end
    wait_idle(50000);
    if (n_err_cmpl != 1) fail($sformatf("%0d error completions", n_err_cmpl));
    if (n_qerr != 1 || int'(last_qerr.qid) != err_q || last_qerr.cause != QERR_PAY_WR ||
        int'(last_qerr.idx) != 2)
      fail("write error report");
    // qm stops the queue, then the driver disables it: remaining frames are dropped
    qenabled[err_q] = 1'b0;
    push_qcfg(QOP_STOP, err_q, 3, 8);
    n_qack = 0;
    push_qcfg(QOP_DISABLE, err_q, 3, 8);
    repeat (300) @(negedge clk);
    if (n_qack != 1) fail("no drain acknowledgement after the write error");

    // ---------------------------------------------------------------- end checks
    wait_idle(20000);
    foreach (frames[id]) begin
      rxb_frame f;
      f = frames[id];
      if (!f.decided) fail($sformatf("frame %0d never decided", id));
      if (f.fate == FATE_DELIVER && !f.delivered) fail($sformatf("frame %0d lost", id));
      if (f.fate == FATE_PAIR && f.admitted && !f.delivered) fail("pair frame lost");
      if (f.fate == FATE_POST && f.delivered) fail("dropped frame delivered");
    end
    for (int c = 0; c < 8; c++) begin
      if (c == int'(RXB_DROP_QUEUE_OFF)) begin
        // the write-error queue's remaining frames are flushed too
        if (drops[c] < exp_drops[c])
          fail($sformatf("drops cause %0d: %0d, expected %0d", c, drops[c], exp_drops[c]));
      end else if (drops[c] != exp_drops[c]) begin
        fail($sformatf("drops cause %0d: %0d, expected %0d", c, drops[c], exp_drops[c]));
      end
    end
    reg_read(ebt_regmap_pkg::REG_RXB_FREE, 0, data_rd);
    if (data_rd != NumCells) fail($sformatf("cells leaked: %0d free of %0d", data_rd, NumCells));
    if (int'(dut_rxbuf.u_adm.uncom) != NumCells) fail("reservations leaked");
    if (int'(dut_rxbuf.u_adm.pool_used) != 0) fail("common-pool use leaked");
    for (int f = 0; f < NF; f++) begin
      if (dut_rxbuf.u_adm.used_q[f] != 0 || dut_rxbuf.u_adm.used_p[f] != 0)
        fail($sformatf("function %0d accounting leaked", f));
      if (!fm_idle[f]) fail($sformatf("function %0d not idle at the end", f));
    end
    if (n_wr_outst != 0) fail($sformatf("%0d payload writes without a response", n_wr_outst));
    $display("completions %0d, drops %p, payload writes outstanding at most %0d (limit %0d)",
             n_cmpl, drops, max_wr_outst, Cfg.rx_wr_outst);
    $display("rxdma drop events by cause %p", rxdma_drops);
    $display("TEST PASSED");
    $finish;
  end

endmodule
