// ebt_cmpl: completion and interrupt engine of Ebbtide-NIC.
// Function: accepts one operation per cycle into the per-queue state pipeline
//           (ebt_cmpl_qstate): completion requests (round robin among the TX ports and
//           RX), configuration pushes, CQDB re-arms, moderation timer expiries and drain
//           requests. Completions are placed in ring order with their phase and combined
//           into 64-byte lines (ebt_cmpl_wc), written through the AXI write client
//           (ebt_cmpl_wr); interrupts are moderated per queue and sent as MSI writes only
//           after the write responses of the completions they report (ebt_cmpl_msi).
//           Function-level reset: completion requests of a function in reset are taken at
//           once, past the arbiter, and discarded; its lines and waiting interrupts are
//           discarded, its interrupts dropped; its function scrub (ebt_cmpl_fscrub, many
//           functions at once) clears its vectors and waits for its own bursts only.
// Latency:  completion request to AW on an idle block: 9 cycles.
// Handshakes: as in the inter-unit interface specification. qm_all_qcfg has no ready: a
//           push is held in a register and enters the pipeline with top priority in the
//           next cycle (init done), whatever the room: it ends at p1 and needs no skid slot.
module ebt_cmpl
  import ebt_pkg::*;
  import ebt_cmpl_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           DataW    = Cfg.data_w
) (
  input  logic                         core_clk,
  // The bound checkers sample the reset in disable iff as well.
  /* verilator lint_off SYNCASYNCNET */
  input  logic                         core_rst_n,
  /* verilator lint_on SYNCASYNCNET */
  // completion requests
  input  logic                         txoff_cmpl_req_valid   [    NumPorts],
  output logic                         txoff_cmpl_req_ready   [    NumPorts],
  input  ebt_cmpl_req_t                txoff_cmpl_req         [    NumPorts],
  input  logic                         rxdma_cmpl_req_valid,
  output logic                         rxdma_cmpl_req_ready,
  input  ebt_cmpl_req_t                rxdma_cmpl_req,
  // queue configuration, doorbells, drain
  input  logic                         qm_all_qcfg_valid,
  input  ebt_qcfg_t                    qm_all_qcfg,
  input  logic                         qm_cmpl_cqdb_valid,
  output logic                         qm_cmpl_cqdb_ready,
  input  ebt_cq_db_t                   qm_cmpl_cqdb,
  input  logic                         qm_cmpl_drain_valid,
  output logic                         qm_cmpl_drain_ready,
  input  ebt_qack_t                    qm_cmpl_drain,
  output logic                         cmpl_qm_qack_valid,
  output ebt_qack_t                    cmpl_qm_qack,
  output logic                         cmpl_qm_qerr_valid,
  input  logic                         cmpl_qm_qerr_ready,
  output ebt_qerr_t                    cmpl_qm_qerr,
  // function table and function-level reset scrub
  input  ebt_func_cfg_t                fm_all_func_cfg        [Cfg.num_func],
  input  logic                         fm_all_flr_scrub_valid,
  input  logic           [ FUNC_W-1:0] fm_all_flr_scrub_func,
  input  logic                         fm_all_flr_scrub_tmo,
  output logic                         cmpl_fm_scrub_done,
  output logic           [ FUNC_W-1:0] cmpl_fm_scrub_done_func,
  // function events and MSI errors
  input  logic                         fm_cmpl_fn_msi_valid,
  output logic                         fm_cmpl_fn_msi_ready,
  input  ebt_fn_msi_t                  fm_cmpl_fn_msi,
  output logic                         cmpl_fm_msi_err_valid,
  output logic           [ FUNC_W-1:0] cmpl_fm_msi_err_func,
  // register bus
  input  logic                         regs_cmpl_req_valid,
  output logic                         regs_cmpl_req_ready,
  input  ebt_reg_req_t                 regs_cmpl_req,
  output logic                         cmpl_regs_rsp_valid,
  output ebt_reg_rsp_t                 cmpl_regs_rsp,
  // AXI write client
  output logic                         cmpl_axi_aw_valid,
  input  logic                         cmpl_axi_aw_ready,
  output ebt_axi_req_t                 cmpl_axi_aw,
  output logic                         cmpl_axi_w_valid,
  input  logic                         cmpl_axi_w_ready,
  output logic           [  DataW-1:0] cmpl_axi_w_data,
  output logic           [DataW/8-1:0] cmpl_axi_w_strb,
  output logic                         cmpl_axi_w_last,
  input  logic                         axi_cmpl_b_valid,
  input  ebt_axi_binfo_t               axi_cmpl_b
);

  localparam int unsigned NumReq = NumPorts + 1;
  localparam int unsigned QW = ebt_cfg_pkg::idx_w(Cfg.num_txq);
  localparam int unsigned SkidCntW = $clog2(CM_SKID_DEPTH + 1);
  localparam int unsigned NumFunc = Cfg.num_func;
  localparam int unsigned FW = ebt_cfg_pkg::idx_w(NumFunc);

  if (!ebt_cfg_pkg::cfg_ok(Cfg)) begin : g_bad_cfg
    $error("ebt_cmpl: inconsistent configuration");
  end

  logic clk;
  logic rst_n;
  assign clk   = core_clk;
  assign rst_n = core_rst_n;

  // Functions in reset.
  logic [NumFunc-1:0] flr_active;

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      flr_active[f] = fm_all_func_cfg[f].flr_active;
    end
  end

  // -------------------------------------------------------------- moderation tick
  logic [          7:0] tick_div;
  logic [MOD_TMR_W-1:0] tick_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_div <= '0;
      tick_now <= '0;
    end else begin
      tick_div <= tick_div + 1'b1;
      if (tick_div == 8'(CM_TICK_CYCLES - 1)) begin
        tick_now <= tick_now + 1'b1;
      end
    end
  end

  // -------------------------------------------------------------- configuration hold
  logic      cfg_hold;
  ebt_qcfg_t cfg_q;
  logic      cfg_take;
  logic      cfg_needs_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_hold <= 1'b0;
    end else if (qm_all_qcfg_valid) begin
      cfg_hold <= 1'b1;
    end else if (cfg_take) begin
      cfg_hold <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (qm_all_qcfg_valid) begin
      cfg_q <= qm_all_qcfg;
    end
  end

  // Only an enable and a scrub change cmpl's state (cmpl keeps the enable epoch).
  assign cfg_needs_op = (cfg_q.op == QOP_ENABLE) || (cfg_q.op == QOP_SCRUB);

  // -------------------------------------------------------------- input arbitration
  logic                               init_busy;
  logic          [               2:0] inflight;
  logic          [      SkidCntW-1:0] skid_count;
  logic                               room;
  logic                               in_valid;
  ebt_cmpl_pop_t                      in_op;
  logic                               tfire_valid;
  logic                               tfire_ready;
  logic          [      CM_KEY_W-1:0] tfire_key;
  logic                               drain_idle;
  logic                               drain_take;
  logic          [        NumReq-1:0] req_valid;
  ebt_cmpl_req_t                      req_in      [NumReq];
  logic          [        NumReq-1:0] req_grant;
  logic          [$clog2(NumReq)-1:0] req_idx;
  logic                               req_any;
  logic                               req_take;
  // The function is read per source (for the reset discard); the queue state has it too.
  /* verilator lint_off UNUSEDSIGNAL */
  ebt_cmpl_req_t                      req_sel;
  /* verilator lint_on UNUSEDSIGNAL */
  // Per source: a request of a function in reset (dropped), or a live one.
  logic          [        NumReq-1:0] req_drop;
  logic          [        NumReq-1:0] req_live;

  // The drain's queue key: the request ({rx, qid}, laid out as the key, checked below) with
  // the queue bits above the configuration's queue count cleared. It is formed as a mask of
  // the whole request, not as the {rx, qid} concatenation of the other operations' keys: the
  // simulator was seen to drop the RX bit of that concatenation when it is written into the
  // operation's key field, which crosses a 32-bit word of the operation.
  localparam logic [CM_KEY_W-1:0] DrainKeyMask = {1'b1, QID_W'((1 << QW) - 1)};
  localparam int unsigned DrainReqW = $bits(ebt_qack_t);
  localparam ebt_qack_t DrainRxProbe = '{rx: 1'b1, qid: '0};
  localparam logic [CM_KEY_W-1:0] DrainRxBits = CM_KEY_W'(DrainRxProbe);

  if ((DrainReqW != CM_KEY_W) || (DrainRxBits != {1'b1, QID_W'(0)})) begin : g_bad_drain_key
    $error("ebt_cmpl: the drain request's layout is not the queue key's ({rx, qid})");
  end

  logic [CM_KEY_W-1:0] drain_key;
  assign drain_key = qm_cmpl_drain & DrainKeyMask;

  // Every operation in p0..p3 may still reach the skid FIFO (a configuration operation
  // ends at p1 and is not counted in inflight).
  assign room      = !init_busy && ((4'(skid_count) + 4'(inflight)) < 4'(CM_SKID_DEPTH));

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      req_valid[p] = txoff_cmpl_req_valid[p];
      req_in[p]    = txoff_cmpl_req[p];
    end
    req_valid[NumPorts] = rxdma_cmpl_req_valid;
    req_in[NumPorts]    = rxdma_cmpl_req;
  end

  // A request of a function in reset is taken and discarded in the cycle it is presented,
  // past the arbiter, so it never waits behind another source's request that waits for
  // room; only live requests are arbitrated.
  always_comb begin
    for (int i = 0; i < NumReq; i++) begin
      req_drop[i] = req_valid[i] && flr_active[req_in[i].func[FW-1:0]];
    end
  end
  assign req_live = req_valid & ~req_drop;

  ebt_rr_arb #(
    .N(NumReq)
  ) u_req_arb (
    .clk         (clk),
    .rst_n       (rst_n),
    .req         (req_live),
    .grant_accept(req_take),
    .grant       (req_grant),
    .grant_idx   (req_idx),
    .grant_valid (req_any)
  );

  assign req_sel = req_in[req_idx];

  always_comb begin
    cfg_take           = 1'b0;
    tfire_ready        = 1'b0;
    drain_take         = 1'b0;
    qm_cmpl_cqdb_ready = 1'b0;
    req_take           = 1'b0;
    in_valid           = 1'b0;
    in_op              = '0;
    in_op.op           = CMO_CMPL;
    in_op.qop          = cfg_q.op;
    if (cfg_hold && !init_busy && !cfg_needs_op) begin
      cfg_take = 1'b1;
    end else if (cfg_hold && !init_busy) begin
      // Independent of room: the push ends at p1 and takes no skid FIFO slot.
      cfg_take  = 1'b1;
      in_valid  = 1'b1;
      in_op.op  = CMO_CFG;
      in_op.key = {cfg_q.rx, QID_W'(cfg_q.qid[QW-1:0])};
    end else if (tfire_valid && room) begin
      tfire_ready = 1'b1;
      in_valid    = 1'b1;
      in_op.op    = CMO_TFIRE;
      in_op.key   = tfire_key;
    end else if (qm_cmpl_drain_valid && drain_idle && room) begin
      drain_take = 1'b1;
      in_valid   = 1'b1;
      in_op.op   = CMO_DRAIN;
      in_op.key  = drain_key;
    end else if (qm_cmpl_cqdb_valid && !qm_cmpl_cqdb.arm) begin
      qm_cmpl_cqdb_ready = 1'b1;
    end else if (qm_cmpl_cqdb_valid && room) begin
      qm_cmpl_cqdb_ready = 1'b1;
      in_valid           = 1'b1;
      in_op.op           = CMO_ARM;
      in_op.key          = {qm_cmpl_cqdb.rx, QID_W'(qm_cmpl_cqdb.qid[QW-1:0])};
      in_op.cons         = qm_cmpl_cqdb.cons_idx;
    end else if (req_any && room) begin
      req_take    = 1'b1;
      in_valid    = 1'b1;
      in_op.op    = CMO_CMPL;
      in_op.key   = {req_sel.rx, QID_W'(req_sel.qid[QW-1:0])};
      in_op.epoch = req_sel.epoch;
      in_op.entry = req_sel.entry;
    end
  end

  assign qm_cmpl_drain_ready = drain_take;
  for (genvar p = 0; p < NumPorts; p++) begin : g_tx_ready
    assign txoff_cmpl_req_ready[p] = req_drop[p] || (req_take && req_grant[p]);
  end
  assign rxdma_cmpl_req_ready = req_drop[NumPorts] || (req_take && req_grant[NumPorts]);

  // -------------------------------------------------------------- units
  logic                            st_valid;
  ebt_cmpl_wop_t                   st_wop;
  logic                            st_dead;
  logic                            en_valid;
  logic           [  CM_KEY_W-1:0] en_key;
  logic                            issue_ok;
  logic                            issue_ok_wc;
  logic                            wr_idle;
  logic           [  CM_SEQ_W-1:0] issue_seq;
  logic           [  CM_SEQ_W-1:0] retire_seq;
  logic                            flush_take;
  logic                            line_valid_f1;
  logic           [ CM_BASE_W-1:0] line_addr_f1;
  logic           [           3:0] line_mask_f1;
  logic           [         511:0] line_data_f1;
  logic           [  CM_KEY_W-1:0] line_key_f1;
  logic           [RING_IDX_W-1:0] line_idx_f1;
  logic           [    FUNC_W-1:0] line_func_f1;
  logic                            msia_valid;
  ebt_cmpl_msiw_t                  msia;
  logic                            msib_valid;
  ebt_cmpl_msiw_t                  msib;
  logic                            msia_room;
  logic                            msib_room;
  logic                            drain_seen;
  logic           [  CM_KEY_W-1:0] q_key;
  logic                            q_open;
  logic                            msi_issue_valid;
  logic                            msi_issue_ready;
  logic           [    FUNC_W-1:0] msi_issue_func;
  logic           [    ADDR_W-1:0] msi_issue_addr;
  logic           [          31:0] msi_issue_data;
  logic           [  CM_SEQ_W-1:0] msia_pushed;
  logic           [  CM_SEQ_W-1:0] msib_pushed;
  logic           [  CM_SEQ_W-1:0] msia_popped;
  logic           [  CM_SEQ_W-1:0] msib_popped;
  logic                            engine_idle;
  logic           [    FUNC_W-1:0] engine_func;
  logic           [   NumFunc-1:0] fn_outst_zero;
  logic                            orphan_valid;
  logic           [    FUNC_W-1:0] orphan_func;
  logic           [    FUNC_W-1:0] f_key;
  logic                            f_open;
  logic                            vscrub_valid;
  logic                            vscrub_done;

  ebt_cmpl_qstate #(
    .Cfg(Cfg)
  ) u_qstate (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_op      (in_op),
    .in_qcfg    (cfg_q),
    .tick_now   (tick_now),
    .init_busy  (init_busy),
    .inflight   (inflight),
    .out_valid  (st_valid),
    .out_wop    (st_wop),
    .out_dead   (st_dead),
    .flr_active (flr_active),
    .en_valid   (en_valid),
    .en_key     (en_key),
    .tfire_valid(tfire_valid),
    .tfire_ready(tfire_ready),
    .tfire_key  (tfire_key)
  );

  // A flush that carries an interrupt needs room in the attached-interrupt FIFO; with
  // the FIFO full every flush waits (rare: one interrupt per queue until re-armed).
  assign issue_ok_wc = issue_ok && msia_room;

  ebt_cmpl_wc #(
    .Cfg(Cfg)
  ) u_wc (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (st_valid),
    .in_wop       (st_wop),
    .in_dead      (st_dead),
    .skid_count   (skid_count),
    .issue_ok     (issue_ok_wc),
    .wr_idle      (wr_idle),
    .issue_seq    (issue_seq),
    .msib_room    (msib_room),
    .flush_take   (flush_take),
    .line_valid_f1(line_valid_f1),
    .line_addr_f1 (line_addr_f1),
    .line_mask_f1 (line_mask_f1),
    .line_data_f1 (line_data_f1),
    .line_key_f1  (line_key_f1),
    .line_idx_f1  (line_idx_f1),
    .line_func_f1 (line_func_f1),
    .msia_valid   (msia_valid),
    .msia         (msia),
    .msib_valid   (msib_valid),
    .msib         (msib),
    .drain_seen   (drain_seen),
    .q_key        (q_key),
    .q_open       (q_open),
    .flr_active   (flr_active),
    .f_key        (f_key),
    .f_open       (f_open)
  );

  ebt_cmpl_wr #(
    .Cfg(Cfg)
  ) u_wr (
    .clk                  (clk),
    .rst_n                (rst_n),
    .issue_ok             (issue_ok),
    .wr_idle              (wr_idle),
    .issue_seq            (issue_seq),
    .retire_seq           (retire_seq),
    .flush_take           (flush_take),
    .line_valid_f1        (line_valid_f1),
    .line_addr_f1         (line_addr_f1),
    .line_mask_f1         (line_mask_f1),
    .line_data_f1         (line_data_f1),
    .line_key_f1          (line_key_f1),
    .line_idx_f1          (line_idx_f1),
    .line_func_f1         (line_func_f1),
    .msi_issue_valid      (msi_issue_valid),
    .msi_issue_ready      (msi_issue_ready),
    .msi_issue_func       (msi_issue_func),
    .msi_issue_addr       (msi_issue_addr),
    .msi_issue_data       (msi_issue_data),
    .en_valid             (en_valid),
    .en_key               (en_key),
    .cmpl_axi_aw_valid    (cmpl_axi_aw_valid),
    .cmpl_axi_aw_ready    (cmpl_axi_aw_ready),
    .cmpl_axi_aw          (cmpl_axi_aw),
    .cmpl_axi_w_valid     (cmpl_axi_w_valid),
    .cmpl_axi_w_ready     (cmpl_axi_w_ready),
    .cmpl_axi_w_data      (cmpl_axi_w_data),
    .cmpl_axi_w_strb      (cmpl_axi_w_strb),
    .cmpl_axi_w_last      (cmpl_axi_w_last),
    .axi_cmpl_b_valid     (axi_cmpl_b_valid),
    .axi_cmpl_b           (axi_cmpl_b),
    .cmpl_qm_qerr_valid   (cmpl_qm_qerr_valid),
    .cmpl_qm_qerr_ready   (cmpl_qm_qerr_ready),
    .cmpl_qm_qerr         (cmpl_qm_qerr),
    .cmpl_fm_msi_err_valid(cmpl_fm_msi_err_valid),
    .cmpl_fm_msi_err_func (cmpl_fm_msi_err_func),
    .fn_outst_zero        (fn_outst_zero),
    .orphan_valid         (orphan_valid),
    .orphan_func          (orphan_func)
  );

  ebt_cmpl_msi #(
    .Cfg(Cfg)
  ) u_msi (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_cmpl_req_valid (regs_cmpl_req_valid),
    .regs_cmpl_req_ready (regs_cmpl_req_ready),
    .regs_cmpl_req       (regs_cmpl_req),
    .cmpl_regs_rsp_valid (cmpl_regs_rsp_valid),
    .cmpl_regs_rsp       (cmpl_regs_rsp),
    .fm_cmpl_fn_msi_valid(fm_cmpl_fn_msi_valid),
    .fm_cmpl_fn_msi_ready(fm_cmpl_fn_msi_ready),
    .fm_cmpl_fn_msi      (fm_cmpl_fn_msi),
    .msia_valid          (msia_valid),
    .msia                (msia),
    .msib_valid          (msib_valid),
    .msib                (msib),
    .msia_room           (msia_room),
    .msib_room           (msib_room),
    .retire_seq          (retire_seq),
    .msi_issue_valid     (msi_issue_valid),
    .msi_issue_ready     (msi_issue_ready),
    .msi_issue_func      (msi_issue_func),
    .msi_issue_addr      (msi_issue_addr),
    .msi_issue_data      (msi_issue_data),
    .msia_pushed         (msia_pushed),
    .msib_pushed         (msib_pushed),
    .msia_popped         (msia_popped),
    .msib_popped         (msib_popped),
    .engine_idle         (engine_idle),
    .engine_func         (engine_func),
    .flr_active          (flr_active),
    .vscrub_valid        (vscrub_valid),
    .vscrub_func         (f_key),
    .vscrub_done         (vscrub_done)
  );

  ebt_cmpl_fscrub #(
    .NumFunc(NumFunc)
  ) u_fscrub (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .fm_all_flr_scrub_valid (fm_all_flr_scrub_valid),
    .fm_all_flr_scrub_func  (fm_all_flr_scrub_func),
    .fm_all_flr_scrub_tmo   (fm_all_flr_scrub_tmo),
    .cmpl_fm_scrub_done     (cmpl_fm_scrub_done),
    .cmpl_fm_scrub_done_func(cmpl_fm_scrub_done_func),
    .f_key                  (f_key),
    .f_open                 (f_open),
    .engine_idle            (engine_idle),
    .engine_func            (engine_func),
    .fn_outst_zero          (fn_outst_zero),
    .orphan_valid           (orphan_valid),
    .orphan_func            (orphan_func),
    .vscrub_valid           (vscrub_valid),
    .vscrub_done            (vscrub_done)
  );

  ebt_cmpl_drain u_drain (
    .clk               (clk),
    .rst_n             (rst_n),
    .drain_take        (drain_take),
    .drain_q           (qm_cmpl_drain),
    .drain_idle        (drain_idle),
    .drain_seen        (drain_seen),
    .q_key             (q_key),
    .q_open            (q_open),
    .msia_pushed       (msia_pushed),
    .msib_pushed       (msib_pushed),
    .msia_popped       (msia_popped),
    .msib_popped       (msib_popped),
    .engine_idle       (engine_idle),
    .issue_seq         (issue_seq),
    .retire_seq        (retire_seq),
    .cmpl_qm_qack_valid(cmpl_qm_qack_valid),
    .cmpl_qm_qack      (cmpl_qm_qack)
  );

endmodule
