// ebt_qm: queue manager of Ebbtide-NIC.
// Function: register target "qm" (doorbells, QSEL, queue configuration window, DB_DROPPED).
//           Front end s0/s1 translates function-relative queues (ownership check against
//           the function table) and sends context operations to ebt_qm_ctx (32-entry
//           write-back cache over the context SRAM). Doorbell coalescing toward dfetch in
//           ebt_qm_notify, disables and error stops in ebt_qm_drain (error reports are
//           arbitrated round robin). CQDB goes to cmpl after translation.
//           Function-level reset: ebt_qm_flr walks the function's queues (QOP_SCRUB each);
//           doorbells and window accesses of a function in reset are dropped and counted.
// Latency:  request accepted at edge t: a doorbell or local register answer is valid after
//           edge t+2 (posted, one per cycle sustained); a window read answers from c2, after
//           edge t+5 on a hit (about ten more on a miss), and holds the bus meanwhile.
//           Doorbell accepted at edge t: fetch request valid after edge t+8 on a hit.
// Handshakes: as in the inter-unit interface specification; responses have no ready.
module ebt_qm
  import ebt_pkg::*;
  import ebt_qm_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumFunc  = Cfg.num_func,
  localparam int unsigned           NumPorts = Cfg.num_ports
) (
  input  logic                        core_clk,
  // The bound checkers sample the reset in disable iff as well.
  /* verilator lint_off SYNCASYNCNET */
  input  logic                        core_rst_n,
  /* verilator lint_on SYNCASYNCNET */
  // register bus
  input  logic                        regs_qm_req_valid,
  output logic                        regs_qm_req_ready,
  input  ebt_reg_req_t                regs_qm_req,
  output logic                        qm_regs_rsp_valid,
  output ebt_reg_rsp_t                qm_regs_rsp,
  // function table
  input  ebt_func_cfg_t               fm_all_func_cfg      [ NumFunc],
  // queue configuration push
  output logic                        qm_all_qcfg_valid,
  output ebt_qcfg_t                   qm_all_qcfg,
  // doorbells
  output logic                        qm_dfetch_fetch_valid,
  input  logic                        qm_dfetch_fetch_ready,
  output ebt_fetch_req_t              qm_dfetch_fetch,
  output logic                        qm_cmpl_cqdb_valid,
  input  logic                        qm_cmpl_cqdb_ready,
  output ebt_cq_db_t                  qm_cmpl_cqdb,
  // drain acknowledgements and completion drain
  input  logic                        dfetch_qm_qack_valid,
  input  ebt_qack_t                   dfetch_qm_qack,
  input  logic                        txsched_qm_qack_valid[NumPorts],
  input  ebt_qack_t                   txsched_qm_qack      [NumPorts],
  input  logic                        rxdma_qm_qack_valid,
  input  ebt_qack_t                   rxdma_qm_qack,
  output logic                        qm_cmpl_drain_valid,
  input  logic                        qm_cmpl_drain_ready,
  output ebt_qack_t                   qm_cmpl_drain,
  input  logic                        cmpl_qm_qack_valid,
  input  ebt_qack_t                   cmpl_qm_qack,
  // error reports
  input  logic                        dfetch_qm_qerr_valid,
  output logic                        dfetch_qm_qerr_ready,
  input  ebt_qerr_t                   dfetch_qm_qerr,
  input  logic                        txdma_qm_qerr_valid,
  output logic                        txdma_qm_qerr_ready,
  input  ebt_qerr_t                   txdma_qm_qerr,
  input  logic                        rxdma_qm_qerr_valid,
  output logic                        rxdma_qm_qerr_ready,
  input  ebt_qerr_t                   rxdma_qm_qerr,
  input  logic                        cmpl_qm_qerr_valid,
  output logic                        cmpl_qm_qerr_ready,
  input  ebt_qerr_t                   cmpl_qm_qerr,
  // function error notification
  output logic                        qm_fm_fn_err_valid,
  input  logic                        qm_fm_fn_err_ready,
  output ebt_fn_err_t                 qm_fm_fn_err,
  // function-level reset: queue scrub walk
  input  logic                        fm_qm_flr_valid,
  output logic                        fm_qm_flr_ready,
  input  logic           [FUNC_W-1:0] fm_qm_flr_func,
  output logic                        qm_fm_flr_done
);

  localparam int unsigned NumQ = Cfg.num_txq;
  localparam int unsigned QW = ebt_cfg_pkg::idx_w(NumQ);
  localparam int unsigned FW = ebt_cfg_pkg::idx_w(NumFunc);
  localparam int unsigned NumErr = 4;  // dfetch, txdma, rxdma, cmpl
  localparam int unsigned DisCntW = $clog2(QM_DIS_DEPTH + 1);

  if (!ebt_cfg_pkg::cfg_ok(Cfg)) begin : g_bad_cfg
    $error("ebt_qm: inconsistent configuration");
  end

  logic clk;
  logic rst_n;
  assign clk   = core_clk;
  assign rst_n = core_rst_n;

  // -------------------------------------------------------------- front end
  typedef enum logic [2:0] {
    FC_LOCAL = 3'd0,  // answered by the front end (QSEL, DB_DROPPED, unlisted)
    FC_DB    = 3'd1,  // TXDB or RXDB
    FC_CQDB  = 3'd2,  // CQDB
    FC_QRD   = 3'd3,  // queue window read
    FC_QWR   = 3'd4   // queue window write
  } ebt_qm_fe_class_e;

  logic                              in_ready;
  logic                              in_accept;
  logic                              rd_block;
  logic                              init_busy;
  logic                              s0_valid;
  ebt_reg_req_t                      s0_req;
  logic                              s0_adv;
  ebt_qm_reg_e                       s0_word;
  ebt_qm_fe_class_e                  s0_cls;
  logic                              s0_rx;
  logic             [     QID_W-1:0] s0_rel;
  logic             [        FW-1:0] s0_fidx;
  // Only the queue ranges and the enable of the function table entry are used.
  /* verilator lint_off UNUSEDSIGNAL */
  ebt_func_cfg_t                     s0_fcfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [       QID_W:0] qsel_q        [NumFunc];
  logic                              s1_valid;
  // Byte strobes are not used: every write is a full word.
  /* verilator lint_off UNUSEDSIGNAL */
  ebt_reg_req_t                      s1_req;
  /* verilator lint_on UNUSEDSIGNAL */
  ebt_qm_fe_class_e                  s1_cls;
  logic                              s1_rx;
  logic             [     QID_W-1:0] s1_rel;
  logic             [       QID_W:0] s1_count;
  logic             [     QID_W-1:0] s1_base;
  logic                              s1_fn_ok;
  logic                              s1_adv;
  logic                              s1_owned;
  logic             [       QID_W:0] s1_abs;
  logic                              fe_op_valid;
  logic                              fe_op_ready;
  ebt_qm_op_t                        fe_op;
  logic                              cq_in_valid;
  logic                              cq_in_ready;
  logic             [REG_DATA_W-1:0] db_dropped    [NumFunc];
  logic                              s1_rsp;
  logic             [REG_DATA_W-1:0] s1_rdata;
  logic                              ctx_rsp_valid;
  logic             [REG_DATA_W-1:0] ctx_rsp_rdata;

  logic                              in_qwin_read;
  assign in_qwin_read = !regs_qm_req.wr && !regs_qm_req.pf
                     && (regs_qm_req.addr[5:2] >= 4'(QR_RING_LO));

  assign in_ready = (!s0_valid || s0_adv) && !rd_block && !init_busy;
  assign regs_qm_req_ready = in_ready;
  assign in_accept = regs_qm_req_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      s1_valid <= 1'b0;
      rd_block <= 1'b0;
    end else begin
      if (in_accept) begin
        s0_valid <= 1'b1;
      end else if (s0_adv) begin
        s0_valid <= 1'b0;
      end
      if (s0_adv) begin
        s1_valid <= 1'b1;
      end else if (s1_adv) begin
        s1_valid <= 1'b0;
      end
      // A window read holds the bus until its answer, so answers stay in order.
      if (in_accept && in_qwin_read) begin
        rd_block <= 1'b1;
      end else if (ctx_rsp_valid || (s1_adv && (s1_cls == FC_QRD) && !s1_owned)) begin
        rd_block <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_accept) begin
      s0_req <= regs_qm_req;
    end
  end

  // s0: decode, function table entry and QSEL.
  assign s0_word = ebt_qm_reg_e'(s0_req.addr[5:2]);
  assign s0_fidx = s0_req.func[FW-1:0];
  assign s0_fcfg = fm_all_func_cfg[s0_fidx];
  assign s0_adv  = s0_valid && (!s1_valid || s1_adv);

  always_comb begin
    s0_cls = FC_LOCAL;
    s0_rx  = qsel_q[s0_fidx][QID_W];
    s0_rel = qsel_q[s0_fidx][QID_W-1:0];
    if (!s0_req.pf) begin
      case (s0_word)
        QR_TXDB, QR_RXDB: begin
          s0_cls = s0_req.wr ? FC_DB : FC_LOCAL;
          s0_rx  = (s0_word == QR_RXDB);
          s0_rel = s0_req.wdata[16+:QID_W];
        end
        QR_CQDB: begin
          s0_cls = s0_req.wr ? FC_CQDB : FC_LOCAL;
          s0_rx  = s0_req.wdata[30];
          s0_rel = s0_req.wdata[16+:QID_W];
        end
        QR_DB_DROPPED, QR_QSEL: begin
          s0_cls = FC_LOCAL;
        end
        QR_STATUS, QR_PROD: begin
          s0_cls = s0_req.wr ? FC_LOCAL : FC_QRD;
        end
        default: begin
          s0_cls = s0_req.wr ? FC_QWR : FC_QRD;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NumFunc; f++) begin
        qsel_q[f] <= '0;
      end
    end else if (s0_adv && !s0_req.pf && s0_req.wr && (s0_word == QR_QSEL)) begin
      qsel_q[s0_fidx] <= {s0_req.wdata[16], s0_req.wdata[QID_W-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (s0_adv) begin
      s1_req   <= s0_req;
      s1_cls   <= s0_cls;
      s1_rx    <= s0_rx;
      s1_rel   <= s0_rel;
      s1_count <= s0_rx ? s0_fcfg.rxq_count : s0_fcfg.txq_count;
      s1_base  <= s0_rx ? s0_fcfg.rxq_base : s0_fcfg.txq_base;
      s1_fn_ok <= s0_fcfg.enable && !s0_fcfg.flr_active;
    end
  end

  // s1: ownership and translation.
  assign s1_abs   = {1'b0, s1_base} + {1'b0, s1_rel};
  assign s1_owned = s1_fn_ok && ({1'b0, s1_rel} < s1_count) && (s1_abs < (QID_W + 1)'(NumQ));

  always_comb begin
    fe_op          = '0;
    fe_op.op       = (s1_cls == FC_DB) ? COP_DB : (s1_cls == FC_QRD) ? COP_RD : COP_WR;
    fe_op.fill_op  = COP_DB;
    fe_op.key      = {s1_rx, QID_W'(s1_abs[QW-1:0])};
    fe_op.func     = s1_req.func;
    fe_op.word     = ebt_qm_reg_e'(s1_req.addr[5:2]);
    fe_op.data     = s1_req.wdata;
    fe_op.may_push = (s1_cls == FC_QWR) && (s1_req.addr[5:2] == 4'(QR_CTRL));
  end

  assign fe_op_valid = s1_valid && s1_owned
                    && ((s1_cls == FC_DB) || (s1_cls == FC_QRD) || (s1_cls == FC_QWR));
  assign cq_in_valid = s1_valid && s1_owned && (s1_cls == FC_CQDB);

  always_comb begin
    s1_adv = s1_valid;
    if (fe_op_valid) begin
      s1_adv = fe_op_ready;
    end else if (cq_in_valid) begin
      s1_adv = cq_in_ready;
    end
  end

  // Answers of the front end: everything but an owned window read.
  assign s1_rsp = s1_adv && !((s1_cls == FC_QRD) && s1_owned);

  always_comb begin
    s1_rdata = '0;
    if (!s1_req.wr && !s1_req.pf) begin
      if (s1_req.addr[5:2] == 4'(QR_QSEL)) begin
        s1_rdata = REG_DATA_W'({
          qsel_q[s1_req.func[FW-1:0]][QID_W], 6'd0, qsel_q[s1_req.func[FW-1:0]][QID_W-1:0]
        });
      end else if (s1_req.addr[5:2] == 4'(QR_DB_DROPPED)) begin
        s1_rdata = db_dropped[s1_req.func[FW-1:0]];
      end
    end
  end

  // Doorbells and window accesses to a queue the function does not own are counted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NumFunc; f++) begin
        db_dropped[f] <= '0;
      end
    end else if (s1_adv && !s1_owned && (s1_cls != FC_LOCAL)) begin
      db_dropped[s1_req.func[FW-1:0]] <= db_dropped[s1_req.func[FW-1:0]] + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_regs_rsp_valid <= 1'b0;
    end else begin
      qm_regs_rsp_valid <= s1_rsp || ctx_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_rsp || ctx_rsp_valid) begin
      qm_regs_rsp.rdata <= ctx_rsp_valid ? ctx_rsp_rdata : s1_rdata;
      qm_regs_rsp.err   <= 1'b0;
    end
  end

  // -------------------------------------------------------------- completion doorbell
  logic             quiet;
  logic             cq_out_valid;
  ebt_cq_db_t       cq_out;
  ebt_cq_db_t       cq_in;
  logic             cq_load;
  logic       [2:0] cq_count;  // observed by ebt_qm_chk

  assign cq_in = '{
      rx: s1_rx,
      arm: s1_req.wdata[31],
      qid: QID_W'(s1_abs[QW-1:0]),
      cons_idx: s1_req.wdata[RING_IDX_W-1:0]
    };

  ebt_fifo #(
    .Width($bits(ebt_cq_db_t)),
    .Depth(4)
  ) u_cq_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (cq_in_valid),
    .in_ready  (cq_in_ready),
    .in_data   (cq_in),
    .out_valid (cq_out_valid),
    .out_ready (cq_load),
    .out_data  (cq_out),
    .fifo_count(cq_count)
  );

  // The output register loads only while quiet, so an enable reaches cmpl first.
  assign cq_load = cq_out_valid && quiet && (!qm_cmpl_cqdb_valid || qm_cmpl_cqdb_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_cmpl_cqdb_valid <= 1'b0;
    end else if (cq_load) begin
      qm_cmpl_cqdb_valid <= 1'b1;
    end else if (qm_cmpl_cqdb_ready) begin
      qm_cmpl_cqdb_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cq_load) begin
      qm_cmpl_cqdb <= cq_out;
    end
  end

  // -------------------------------------------------------------- error reports
  logic       [        NumErr-1:0] err_req;
  logic       [        NumErr-1:0] err_grant;
  logic                            err_grant_valid;
  logic       [$clog2(NumErr)-1:0] err_grant_idx;
  ebt_qerr_t                       err_in          [NumErr];
  ebt_qerr_t                       err_sel;
  logic                            err_op_valid;
  logic                            err_op_ready;
  ebt_qm_op_t                      err_op;

  always_comb begin
    err_req[0] = dfetch_qm_qerr_valid;
    err_req[1] = txdma_qm_qerr_valid;
    err_req[2] = rxdma_qm_qerr_valid;
    err_req[3] = cmpl_qm_qerr_valid;
    err_in[0]  = dfetch_qm_qerr;
    err_in[1]  = txdma_qm_qerr;
    err_in[2]  = rxdma_qm_qerr;
    err_in[3]  = cmpl_qm_qerr;
  end

  ebt_rr_arb #(
    .N(NumErr)
  ) u_err_arb (
    .clk         (clk),
    .rst_n       (rst_n),
    .req         (err_req),
    .grant_accept(err_op_ready),
    .grant       (err_grant),
    .grant_idx   (err_grant_idx),
    .grant_valid (err_grant_valid)
  );

  assign err_sel      = err_in[err_grant_idx];
  assign err_op_valid = err_grant_valid;

  always_comb begin
    err_op          = '0;
    err_op.op       = COP_ERR;
    err_op.fill_op  = COP_DB;
    err_op.word     = QR_STATUS;
    err_op.key      = {err_sel.rx, QID_W'(err_sel.qid[QW-1:0])};
    err_op.data     = {12'd0, err_sel.cause, err_sel.idx};
    err_op.may_push = 1'b1;
  end

  assign dfetch_qm_qerr_ready = err_grant[0] && err_op_ready;
  assign txdma_qm_qerr_ready  = err_grant[1] && err_op_ready;
  assign rxdma_qm_qerr_ready  = err_grant[2] && err_op_ready;
  assign cmpl_qm_qerr_ready   = err_grant[3] && err_op_ready;

  // -------------------------------------------------------------- context, drain, notify
  logic                                    drn_op_valid;
  logic                                    drn_op_ready;
  ebt_qm_op_t                              drn_op;
  logic                                    prod_wr_valid;
  logic       [              QM_KEY_W-1:0] prod_wr_key;
  logic       [            RING_IDX_W-1:0] prod_wr_data;
  logic                                    pend_set;
  logic                                    dis_push_valid;
  logic       [              QM_KEY_W-1:0] dis_push_key;
  logic       [               DisCntW-1:0] dis_count;
  logic                                    dstart_done;
  logic                                    dstart_skip;
  logic       [                PORT_W-1:0] dstart_port;
  logic                                    ddone;
  logic                                    stop_set_valid;
  logic       [              QM_KEY_W-1:0] stop_set_key;
  logic                                    flr_op_valid;
  logic                                    flr_op_ready;
  ebt_qm_op_t                              flr_op;
  logic                                    scrub_applied;
  logic       [              QM_KEY_W-1:0] scrub_key;
  logic       [$clog2(QM_OUT_DEPTH+1)-1:0] qcfg_count;
  logic                                    qcfg_sent;

  ebt_qm_ctx #(
    .Cfg(Cfg)
  ) u_ctx (
    .clk               (clk),
    .rst_n             (rst_n),
    .err_op_valid      (err_op_valid),
    .err_op_ready      (err_op_ready),
    .err_op            (err_op),
    .drn_op_valid      (drn_op_valid),
    .drn_op_ready      (drn_op_ready),
    .drn_op            (drn_op),
    .flr_op_valid      (flr_op_valid),
    .flr_op_ready      (flr_op_ready),
    .flr_op            (flr_op),
    .fe_op_valid       (fe_op_valid),
    .fe_op_ready       (fe_op_ready),
    .fe_op             (fe_op),
    .init_busy         (init_busy),
    .rsp_valid         (ctx_rsp_valid),
    .rsp_rdata         (ctx_rsp_rdata),
    .prod_wr_valid     (prod_wr_valid),
    .prod_wr_key       (prod_wr_key),
    .prod_wr_data      (prod_wr_data),
    .pend_set          (pend_set),
    .qm_all_qcfg_valid (qm_all_qcfg_valid),
    .qm_all_qcfg       (qm_all_qcfg),
    .qm_fm_fn_err_valid(qm_fm_fn_err_valid),
    .qm_fm_fn_err_ready(qm_fm_fn_err_ready),
    .qm_fm_fn_err      (qm_fm_fn_err),
    .dis_push_valid    (dis_push_valid),
    .dis_push_key      (dis_push_key),
    .dis_count         (dis_count),
    .dstart_done       (dstart_done),
    .dstart_skip       (dstart_skip),
    .dstart_port       (dstart_port),
    .ddone             (ddone),
    .stop_set_valid    (stop_set_valid),
    .stop_set_key      (stop_set_key),
    .scrub_applied     (scrub_applied),
    .scrub_key         (scrub_key),
    .qcfg_count        (qcfg_count),
    .qcfg_sent         (qcfg_sent),
    .quiet             (quiet)
  );

  ebt_qm_drain #(
    .Cfg(Cfg)
  ) u_drain (
    .clk                  (clk),
    .rst_n                (rst_n),
    .dis_push_valid       (dis_push_valid),
    .dis_push_key         (dis_push_key),
    .dis_count            (dis_count),
    .stop_set_valid       (stop_set_valid),
    .stop_set_key         (stop_set_key),
    .drn_op_valid         (drn_op_valid),
    .drn_op_ready         (drn_op_ready),
    .drn_op               (drn_op),
    .dstart_done          (dstart_done),
    .dstart_skip          (dstart_skip),
    .dstart_port          (dstart_port),
    .ddone                (ddone),
    .scrub_applied        (scrub_applied),
    .scrub_key            (scrub_key),
    .dfetch_qm_qack_valid (dfetch_qm_qack_valid),
    .dfetch_qm_qack       (dfetch_qm_qack),
    .txsched_qm_qack_valid(txsched_qm_qack_valid),
    .txsched_qm_qack      (txsched_qm_qack),
    .rxdma_qm_qack_valid  (rxdma_qm_qack_valid),
    .rxdma_qm_qack        (rxdma_qm_qack),
    .qm_cmpl_drain_valid  (qm_cmpl_drain_valid),
    .qm_cmpl_drain_ready  (qm_cmpl_drain_ready),
    .qm_cmpl_drain        (qm_cmpl_drain),
    .cmpl_qm_qack_valid   (cmpl_qm_qack_valid),
    .cmpl_qm_qack         (cmpl_qm_qack)
  );

  ebt_qm_flr #(
    .Cfg(Cfg)
  ) u_flr (
    .clk            (clk),
    .rst_n          (rst_n),
    .fm_qm_flr_valid(fm_qm_flr_valid),
    .fm_qm_flr_ready(fm_qm_flr_ready),
    .fm_qm_flr_func (fm_qm_flr_func),
    .qm_fm_flr_done (qm_fm_flr_done),
    .fm_all_func_cfg(fm_all_func_cfg),
    .s1_owned_valid (s1_valid && s1_fn_ok),
    .s1_func        (s1_req.func),
    .flr_op_valid   (flr_op_valid),
    .flr_op_ready   (flr_op_ready),
    .flr_op         (flr_op),
    .scrub_applied  (scrub_applied),
    .qcfg_count     (qcfg_count),
    .qcfg_send      (qcfg_sent)
  );

  ebt_qm_notify #(
    .Cfg(Cfg)
  ) u_notify (
    .clk                  (clk),
    .rst_n                (rst_n),
    .prod_wr_valid        (prod_wr_valid),
    .prod_wr_key          (prod_wr_key),
    .prod_wr_data         (prod_wr_data),
    .pend_set             (pend_set),
    .quiet                (quiet),
    .qm_dfetch_fetch_valid(qm_dfetch_fetch_valid),
    .qm_dfetch_fetch_ready(qm_dfetch_fetch_ready),
    .qm_dfetch_fetch      (qm_dfetch_fetch)
  );

endmodule
