// ebt_qm_ctx: queue context store: 32-entry write-back cache over the context SRAM.
// Function: every operation on a queue context (doorbell, window read/write, error report,
//           drain and stop steps) flows in order through a three-stage pipeline: c0 tag compare
//           (tag CAM in flops), c1 read of the line RAM, c2 modify and write back with
//           one-cycle forwarding. A miss goes to the miss queue; the miss handler
//           (ebt_qm_miss) evicts a victim and fills the line with in-order pipeline
//           operations, so a hit and an eviction of the same line cannot lose an update.
//           A Q_STATUS read of an enabled queue whose enable push has not yet reached every
//           unit (still queued, or sent less than QCFG_GAP cycles ago: a key shadow of the
//           qcfg FIFO) reads enable_pend instead of enabled.
// Latency:  op accepted at edge t: registered into c0 at t, outputs at the end of c2
//           (edge t+3) on a hit.
// Handshakes: four op requesters (valid/ready, priority miss handler > error > drain >
//           FLR walk and front end, the last two alternating when both wait); qcfg push (no
//           ready, one per QCFG_GAP cycles); fn_err valid/ready.
module ebt_qm_ctx
  import ebt_pkg::*;
  import ebt_qm_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg     = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           DisCntW = $clog2(QM_DIS_DEPTH + 1),
  localparam int unsigned           OutCntW = $clog2(QM_OUT_DEPTH + 1)
) (
  input  logic                         clk,
  input  logic                         rst_n,
  // operation requesters
  input  logic                         err_op_valid,
  output logic                         err_op_ready,
  input  ebt_qm_op_t                   err_op,
  input  logic                         drn_op_valid,
  output logic                         drn_op_ready,
  input  ebt_qm_op_t                   drn_op,
  input  logic                         flr_op_valid,
  output logic                         flr_op_ready,
  input  ebt_qm_op_t                   flr_op,
  input  logic                         fe_op_valid,
  output logic                         fe_op_ready,
  input  ebt_qm_op_t                   fe_op,
  output logic                         init_busy,
  // queue window read response
  output logic                         rsp_valid,
  output logic        [REG_DATA_W-1:0] rsp_rdata,
  // producer index updates to the notifier
  output logic                         prod_wr_valid,
  output logic        [  QM_KEY_W-1:0] prod_wr_key,
  output logic        [RING_IDX_W-1:0] prod_wr_data,
  output logic                         pend_set,
  // queue configuration push
  output logic                         qm_all_qcfg_valid,
  output ebt_qcfg_t                    qm_all_qcfg,
  // function error notification
  output logic                         qm_fm_fn_err_valid,
  input  logic                         qm_fm_fn_err_ready,
  output ebt_fn_err_t                  qm_fm_fn_err,
  // drain engine
  output logic                         dis_push_valid,
  output logic        [  QM_KEY_W-1:0] dis_push_key,
  input  logic        [   DisCntW-1:0] dis_count,
  output logic                         dstart_done,
  output logic                         dstart_skip,
  output logic        [    PORT_W-1:0] dstart_port,
  output logic                         ddone,
  output logic                         stop_set_valid,
  output logic        [  QM_KEY_W-1:0] stop_set_key,
  // FLR walk: a scrub applied at c2 (its key), qcfg FIFO occupancy and sends
  output logic                         scrub_applied,
  output logic        [  QM_KEY_W-1:0] scrub_key,
  output logic        [   OutCntW-1:0] qcfg_count,
  output logic                         qcfg_sent,
  // no push queued or in flight (fetch and cqdb outputs wait for it)
  output logic                         quiet
);

  localparam int unsigned MissCntW = $clog2(QM_MISS_DEPTH + 1);
  localparam logic TwoPorts = (Cfg.num_ports > 1);

  // -------------------------------------------------------------- c0 input arbitration
  logic                      miss_op_valid;
  ebt_qm_op_t                miss_op;
  logic       [MissCntW-1:0] mq_count;
  logic       [         4:0] pend_push;
  logic       [ OutCntW-1:0] fnerr_count;
  logic                      key_ok;
  logic                      push_ok;
  logic                      c0_in_valid;
  ebt_qm_op_t                c0_in_op;
  logic                      c0_in_push;
  logic                      c2_push_done;

  // Keyed operations may end in the miss queue: at most three are in c0..c2.
  assign key_ok = (mq_count <= MissCntW'(QM_MISS_DEPTH - 4)) && !init_busy;
  assign push_ok = ((OutCntW + 1)'(qcfg_count) + (OutCntW + 1)'(pend_push)
                    < (OutCntW + 1)'(QM_OUT_DEPTH))
                && ((OutCntW + 1)'(fnerr_count) + (OutCntW + 1)'(pend_push)
                    < (OutCntW + 1)'(QM_OUT_DEPTH))
                && ((DisCntW + 1)'(dis_count) + (DisCntW + 1)'(pend_push)
                    < (DisCntW + 1)'(QM_DIS_DEPTH));

  // The FLR walk and the front end alternate when both can go, so that other functions'
  // queue operations keep flowing during a walk.
  logic flr_go;
  logic fe_go;
  logic flr_first;

  assign flr_go = flr_op_valid && key_ok && push_ok;
  assign fe_go  = fe_op_valid && key_ok && (push_ok || !fe_op.may_push);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flr_first <= 1'b0;
    end else if (flr_op_ready) begin
      flr_first <= 1'b0;
    end else if (fe_op_ready) begin
      flr_first <= 1'b1;
    end
  end

  always_comb begin
    err_op_ready = 1'b0;
    drn_op_ready = 1'b0;
    flr_op_ready = 1'b0;
    fe_op_ready  = 1'b0;
    c0_in_valid  = 1'b0;
    c0_in_op     = fe_op;
    if (miss_op_valid) begin
      c0_in_valid = 1'b1;
      c0_in_op    = miss_op;
    end else if (err_op_valid && key_ok && push_ok) begin
      err_op_ready = 1'b1;
      c0_in_valid  = 1'b1;
      c0_in_op     = err_op;
    end else if (drn_op_valid && key_ok && (push_ok || !drn_op.may_push)) begin
      drn_op_ready = 1'b1;
      c0_in_valid  = 1'b1;
      c0_in_op     = drn_op;
    end else if (flr_go && (flr_first || !fe_go)) begin
      flr_op_ready = 1'b1;
      c0_in_valid  = 1'b1;
      c0_in_op     = flr_op;
    end else if (fe_go) begin
      fe_op_ready = 1'b1;
      c0_in_valid = 1'b1;
      c0_in_op    = fe_op;
    end
  end

  assign c0_in_push = c0_in_valid && c0_in_op.may_push && !c0_in_op.replay
                   && (c0_in_op.op != COP_FILL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_push <= '0;
    end else begin
      pend_push <= pend_push + 5'(c0_in_push) - 5'(c2_push_done);
    end
  end

  // -------------------------------------------------------------- pipeline registers
  logic                      c0_valid;
  ebt_qm_op_t                c0_op;
  logic                      c1_valid;
  ebt_qm_op_t                c1_op;
  logic                      c1_hit;
  logic       [QM_WAY_W-1:0] c1_way;
  logic                      c2_valid;
  ebt_qm_op_t                c2_op;
  logic                      c2_hit;
  logic       [QM_WAY_W-1:0] c2_way;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c0_valid <= 1'b0;
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
    end else begin
      c0_valid <= c0_in_valid;
      c1_valid <= c0_valid;
      c2_valid <= c1_valid;
    end
  end

  // -------------------------------------------------------------- c0: tag compare
  logic [QM_KEY_W-1:0] tag_key                                              [QM_WAYS];
  logic [ QM_WAYS-1:0] tag_valid;
  logic [ QM_WAYS-1:0] c0_match;
  logic                c0_found;
  logic [QM_WAY_W-1:0] c0_match_way;
  logic                c0_line_op;  // operates on a given way (evict, fill)

  always_comb begin
    for (int w = 0; w < QM_WAYS; w++) begin
      c0_match[w] = tag_valid[w] && (tag_key[w] == c0_op.key);
    end
  end

  ebt_prio_enc #(
    .N(QM_WAYS)
  ) u_match_enc (
    .req  (c0_match),
    .found(c0_found),
    .idx  (c0_match_way)
  );

  assign c0_line_op = (c0_op.op == COP_EVICT) || (c0_op.op == COP_FILL);

  // The tag CAM changes only at c0, in operation order: an eviction invalidates its way
  // before any younger operation compares, a fill installs before any younger compare.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= '0;
    end else if (c0_valid && (c0_op.op == COP_EVICT)) begin
      tag_valid[c0_op.way] <= 1'b0;
    end else if (c0_valid && (c0_op.op == COP_FILL)) begin
      tag_valid[c0_op.way] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (c0_valid && (c0_op.op == COP_FILL)) begin
      tag_key[c0_op.way] <= c0_op.key;
    end
  end

  always_ff @(posedge clk) begin
    if (c0_in_valid) begin
      c0_op <= c0_in_op;
    end
    if (c0_valid) begin
      c1_op  <= c0_op;
      c1_hit <= c0_line_op || c0_found;
      c1_way <= c0_line_op ? c0_op.way : c0_match_way;
    end
    if (c1_valid) begin
      c2_op  <= c1_op;
      c2_hit <= c1_hit;
      c2_way <= c1_way;
    end
  end

  // -------------------------------------------------------------- c1: line RAM read
  logic        line_rd_en;
  ebt_qm_ctx_t line_rd_data;
  logic        line_wr_en;
  ebt_qm_ctx_t line_wr_data;

  assign line_rd_en = c1_valid && c1_hit && (c1_op.op != COP_FILL);

  ebt_ram_1r1w #(
    .Width(QM_CTX_W),
    .Depth(QM_WAYS)
  ) u_line_ram (
    .clk    (clk),
    .wr_en  (line_wr_en),
    .wr_addr(c2_way),
    .wr_data(line_wr_data),
    .rd_en  (line_rd_en),
    .rd_addr(c1_way),
    .rd_data(line_rd_data)
  );

  // -------------------------------------------------------------- c2: modify
  logic                       fwd_valid;
  logic        [QM_WAY_W-1:0] fwd_way;
  ebt_qm_ctx_t                fwd_data;
  ebt_qm_ctx_t                fill_data;
  ebt_qm_ctx_t                c2_base;
  ebt_qm_cop_e                c2_eff_op;
  logic                       c2_normal;
  logic                       mq_has_key;
  logic                       c2_apply;
  logic                       c2_to_miss;
  logic                       c2_replay_done;
  logic                       c2_replay_miss;
  logic                       c2_evict;

  // A read issued in the cycle its way is written returns the old word: forward.
  assign c2_base   = (c2_op.op == COP_FILL) ? fill_data
                   : (fwd_valid && (fwd_way == c2_way)) ? fwd_data : line_rd_data;
  assign c2_eff_op = (c2_op.op == COP_FILL) ? c2_op.fill_op : c2_op.op;
  assign c2_normal = !c2_op.replay && (c2_op.op != COP_FILL) && (c2_op.op != COP_EVICT);
  assign c2_evict = c2_valid && (c2_op.op == COP_EVICT);

  // A hit must still wait when an older operation of the same queue sits in the miss queue.
  always_comb begin
    c2_apply       = 1'b0;
    c2_to_miss     = 1'b0;
    c2_replay_done = 1'b0;
    c2_replay_miss = 1'b0;
    if (c2_valid && (c2_op.op == COP_FILL)) begin
      c2_apply = 1'b1;
    end else if (c2_valid && c2_op.replay) begin
      c2_apply       = c2_hit;
      c2_replay_done = c2_hit;
      c2_replay_miss = !c2_hit;
    end else if (c2_valid && c2_normal) begin
      c2_apply   = c2_hit && !mq_has_key;
      c2_to_miss = !c2_apply;
    end
  end

  // A drain start that finds its queue scrubbed pushes nothing: its credit returns too.
  assign c2_push_done = c2_apply && c2_op.may_push;

  // Effects of one operation on its context.
  ebt_qm_ctx_t c2_new;
  logic        c2_mod;
  logic        qcfg_push;
  ebt_qop_e    qcfg_op;
  logic        fnerr_push;
  ebt_fn_err_t fnerr_data;
  logic        c2_dis_push;
  logic        c2_stop_set;
  logic        c2_enable;
  logic        c2_stopping;
  localparam int unsigned QErrCauseW = $bits(ebt_qerr_cause_e);
  logic [REG_DATA_W-1:0] c2_rdata;
  logic [QErrCauseW-1:0] c2_err_cause;

  assign c2_err_cause = c2_op.data[16+:QErrCauseW];
  assign c2_stopping  = ctx_stopping(c2_base);
  assign c2_rdata     = ctx_reg_read(c2_base, c2_op.word);

  // Q_STATUS reads the queue's real state: an enabled queue whose QOP_ENABLE push is still
  // queued, or was sent less than QCFG_GAP cycles ago, reads enable_pend instead of enabled
  // (the push is in every unit from the QCFG_GAP-th cycle after its send, when qm also
  // forms the queue's first fetch notification).
  logic                  c2_en_pend;
  logic [REG_DATA_W-1:0] c2_status_fix;
  always_comb begin
    c2_status_fix = c2_rdata;
    if (c2_op.word == QR_STATUS) begin
      c2_status_fix[ebt_regmap_pkg::REG_Q_STATUS_ENABLED_LSB] =
          (c2_base.state == QS_ENABLED) && !c2_en_pend;
      c2_status_fix[ebt_regmap_pkg::REG_Q_STATUS_ENABLE_PEND_LSB] =
          (c2_base.state == QS_ENABLED) && c2_en_pend;
    end
  end

  always_comb begin
    c2_new      = c2_base;
    c2_mod      = 1'b0;
    qcfg_push   = 1'b0;
    qcfg_op     = QOP_ENABLE;
    fnerr_push  = 1'b0;
    fnerr_data  = '{func: c2_base.func, cause: ebt_qerr_cause_e'(c2_err_cause)};
    c2_dis_push = 1'b0;
    c2_stop_set = 1'b0;
    c2_enable   = 1'b0;
    case (c2_eff_op)
      // A stopping queue ignores doorbells, as a stopped one does.
      COP_DB: begin
        if ((c2_base.state == QS_ENABLED) && !c2_base.err) begin
          c2_new.prod = c2_op.data[RING_IDX_W-1:0];
          c2_mod      = 1'b1;
        end
      end
      COP_WR: begin
        if (c2_op.word != QR_CTRL) begin
          c2_new = ctx_cfg_write(c2_base, c2_op.word, c2_op.data, TwoPorts);
          c2_mod = 1'b1;
        end else if (c2_op.data[0] && ((c2_base.state == QS_DISABLED)
                                       || (c2_base.state == QS_ERROR))) begin
          c2_mod         = 1'b1;
          c2_new.func    = c2_op.func;
          c2_new.drained = 1'b0;
          if (ctx_cfg_ok(c2_base, c2_op.key[QM_KEY_W-1])) begin
            c2_enable        = 1'b1;
            c2_new.state     = QS_ENABLED;
            c2_new.epoch     = c2_base.epoch + 1'b1;
            c2_new.prod      = '0;
            c2_new.err       = 1'b0;
            c2_new.err_cause = QERR_NONE;
            c2_new.err_idx   = '0;
            qcfg_push        = 1'b1;
            qcfg_op          = QOP_ENABLE;
          end else begin
            c2_new.state     = QS_ERROR;
            c2_new.err       = 1'b1;
            c2_new.err_cause = QERR_BAD_CFG;
            c2_new.err_idx   = '0;
            fnerr_push       = 1'b1;
            fnerr_data       = '{func: c2_op.func, cause: QERR_BAD_CFG};
          end
        end else if (!c2_op.data[0] && ((c2_base.state == QS_ENABLED)
                                        || (c2_base.state == QS_ERROR))) begin
          // A disable of a stopping queue shows its error at once (the stop is skipped).
          c2_mod         = 1'b1;
          c2_new.state   = QS_DRAINING;
          c2_new.drained = 1'b0;
          c2_dis_push    = 1'b1;
          fnerr_push     = c2_stopping;
          fnerr_data     = '{func: c2_base.func, cause: c2_base.err_cause};
        end
      end
      // The first error of an enabled queue is recorded, hidden, and the queue waits for
      // the drain engine's stop; no push and no notification yet.
      COP_ERR: begin
        if ((c2_base.state == QS_ENABLED) && !c2_base.err) begin
          c2_mod           = 1'b1;
          c2_new.err       = 1'b1;
          c2_new.err_cause = ebt_qerr_cause_e'(c2_err_cause);
          c2_new.err_idx   = c2_op.data[RING_IDX_W-1:0];
          c2_stop_set      = 1'b1;
        end else if ((c2_base.state == QS_DRAINING) && !c2_base.err) begin
          // Already stopping: record and notify, the disable's epoch stands.
          c2_mod           = 1'b1;
          c2_new.err       = 1'b1;
          c2_new.err_cause = ebt_qerr_cause_e'(c2_err_cause);
          c2_new.err_idx   = c2_op.data[RING_IDX_W-1:0];
          fnerr_push       = 1'b1;
        end
      end
      // A queue scrubbed by a function-level reset is no longer draining: its disable
      // is abandoned (the drain engine skips it).
      COP_DSTART: begin
        if (c2_base.state == QS_DRAINING) begin
          c2_mod       = 1'b1;
          c2_new.epoch = c2_base.epoch + 1'b1;
          qcfg_push    = 1'b1;
          qcfg_op      = QOP_DISABLE;
        end
      end
      COP_DDONE: begin
        if (c2_base.state == QS_DRAINING) begin
          c2_mod         = 1'b1;
          c2_new.state   = QS_DISABLED;
          c2_new.drained = 1'b1;
        end
      end
      // A disable or a scrub since the error report ends the stop: it is skipped.
      COP_SSTART: begin
        if (c2_stopping) begin
          c2_mod       = 1'b1;
          c2_new.epoch = c2_base.epoch + 1'b1;
          qcfg_push    = 1'b1;
          qcfg_op      = QOP_STOP;
        end
      end
      // The stop's drain has ended: the error shows and the function is notified.
      COP_SDONE: begin
        if (c2_stopping) begin
          c2_mod       = 1'b1;
          c2_new.state = QS_ERROR;
          fnerr_push   = 1'b1;
          fnerr_data   = '{func: c2_base.func, cause: c2_base.err_cause};
        end
      end
      // Reset state (all zero: disabled, no configuration) with the epoch advanced.
      COP_SCRUB: begin
        c2_mod       = 1'b1;
        c2_new       = '0;
        c2_new.epoch = c2_base.epoch + 1'b1;
        c2_new.func  = c2_op.func;
        qcfg_push    = 1'b1;
        qcfg_op      = QOP_SCRUB;
      end
      default: begin
        c2_mod = 1'b0;
      end
    endcase
  end

  // Line write: a fill always installs; other operations write what they changed.
  assign line_wr_en   = c2_apply && (c2_mod || (c2_op.op == COP_FILL));
  assign line_wr_data = c2_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid <= 1'b0;
    end else begin
      fwd_valid <= line_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (line_wr_en) begin
      fwd_way  <= c2_way;
      fwd_data <= c2_new;
    end
  end

  // Dirty and referenced bits per way.
  logic [QM_WAYS-1:0] line_dirty;
  logic [QM_WAYS-1:0] line_ref;
  logic               ref_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_dirty <= '0;
    end else if (line_wr_en) begin
      line_dirty[c2_way] <= (c2_op.op == COP_FILL) ? c2_mod : 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_ref <= '0;
    end else begin
      if (ref_clear) begin
        line_ref <= '0;
      end
      if (c2_apply) begin
        line_ref[c2_way] <= 1'b1;
      end
    end
  end

  // -------------------------------------------------------------- outputs of c2
  assign rsp_valid      = c2_apply && (c2_eff_op == COP_RD);
  assign rsp_rdata      = c2_status_fix;
  assign prod_wr_valid  = c2_apply && (((c2_eff_op == COP_DB) && c2_mod) || c2_enable);
  assign prod_wr_key    = c2_op.key;
  assign prod_wr_data   = c2_new.prod;
  assign pend_set       = (c2_eff_op == COP_DB);
  assign dis_push_valid = c2_apply && c2_dis_push;
  assign dis_push_key   = c2_op.key;
  assign dstart_done    = c2_apply && ((c2_eff_op == COP_DSTART) || (c2_eff_op == COP_SSTART));
  assign dstart_skip    = (c2_eff_op == COP_SSTART) ? !c2_stopping : (c2_base.state != QS_DRAINING);
  assign scrub_applied  = c2_apply && (c2_eff_op == COP_SCRUB);
  assign scrub_key      = c2_op.key;
  assign dstart_port    = c2_base.port;
  assign ddone          = c2_apply && ((c2_eff_op == COP_DDONE) || (c2_eff_op == COP_SDONE));
  assign stop_set_valid = c2_apply && c2_stop_set;
  assign stop_set_key   = c2_op.key;

  // -------------------------------------------------------------- qcfg and fn_err FIFOs
  logic            qcfg_out_valid;
  ebt_qcfg_t       qcfg_out;
  logic      [2:0] qcfg_gap;
  logic            qcfg_send;
  logic            qcfg_in_ready;  // room is credited at c0; checked by ebt_qm_chk
  logic            fnerr_in_ready;

  ebt_fifo #(
    .Width($bits(ebt_qcfg_t)),
    .Depth(QM_OUT_DEPTH)
  ) u_qcfg_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (c2_apply && qcfg_push),
    .in_ready  (qcfg_in_ready),
    .in_data   (ctx_qcfg(c2_new, qcfg_op, c2_op.key)),
    .out_valid (qcfg_out_valid),
    .out_ready (qcfg_send),
    .out_data  (qcfg_out),
    .fifo_count(qcfg_count)
  );

  assign qcfg_send         = qcfg_out_valid && (qcfg_gap == '0);
  assign qm_all_qcfg_valid = qcfg_send;
  assign qcfg_sent         = qcfg_send;
  assign qm_all_qcfg       = qcfg_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qcfg_gap <= '0;
    end else if (qcfg_send) begin
      qcfg_gap <= 3'(QCFG_GAP - 1);
    end else if (qcfg_gap != '0) begin
      qcfg_gap <= qcfg_gap - 1'b1;
    end
  end

  // Shadow of the qcfg FIFO's keys: which entries are enable pushes, and of which queue,
  // written and popped with the FIFO (same order, same depth); plus the enable last sent,
  // while its gap runs. A window read compares its key with all of them.
  localparam int unsigned ShPtrW = $clog2(QM_OUT_DEPTH);
  logic [QM_OUT_DEPTH-1:0] sh_en;
  logic [    QM_KEY_W-1:0] sh_key                                       [QM_OUT_DEPTH];
  logic [      ShPtrW-1:0] sh_wr;
  logic [      ShPtrW-1:0] sh_rd;
  logic                    sent_en;  // the push in its gap is an enable
  logic [    QM_KEY_W-1:0] sent_key;
  logic                    sh_push;

  assign sh_push = c2_apply && qcfg_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_en   <= '0;
      sh_wr   <= '0;
      sh_rd   <= '0;
      sent_en <= 1'b0;
    end else begin
      if (sh_push) begin
        sh_wr        <= sh_wr + 1'b1;
        sh_en[sh_wr] <= (qcfg_op == QOP_ENABLE);
      end
      if (qcfg_send) begin
        sh_rd        <= sh_rd + 1'b1;
        // A push and a pop of the same entry cannot meet: the FIFO is not empty at a send.
        sh_en[sh_rd] <= 1'b0;
        sent_en      <= sh_en[sh_rd];
      end else if (qcfg_gap == 3'd1) begin
        sent_en <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sh_push) begin
      sh_key[sh_wr] <= c2_op.key;
    end
    if (qcfg_send) begin
      sent_key <= sh_key[sh_rd];
    end
  end

  always_comb begin
    c2_en_pend = sent_en && (sent_key == c2_op.key);
    for (int e = 0; e < QM_OUT_DEPTH; e++) begin
      c2_en_pend |= sh_en[e] && (sh_key[e] == c2_op.key);
    end
  end

  ebt_fifo #(
    .Width($bits(ebt_fn_err_t)),
    .Depth(QM_OUT_DEPTH)
  ) u_fnerr_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (c2_apply && fnerr_push),
    .in_ready  (fnerr_in_ready),
    .in_data   (fnerr_data),
    .out_valid (qm_fm_fn_err_valid),
    .out_ready (qm_fm_fn_err_ready),
    .out_data  (qm_fm_fn_err),
    .fifo_count(fnerr_count)
  );

  assign quiet = (qcfg_count == '0) && (qcfg_gap == '0) && (pend_push == '0);

  // -------------------------------------------------------------- miss queue and handler
  ebt_qm_miss #(
    .Cfg(Cfg)
  ) u_miss (
    .clk           (clk),
    .rst_n         (rst_n),
    .c2_to_miss    (c2_to_miss),
    .c2_op         (c2_op),
    .c2_replay_done(c2_replay_done),
    .c2_replay_miss(c2_replay_miss),
    .c2_evict      (c2_evict),
    .c2_evict_dirty(line_dirty[c2_way]),
    .c2_evict_data (c2_base),
    .c2_apply      (c2_apply),
    .c2_way        (c2_way),
    .tag_key       (tag_key),
    .tag_valid     (tag_valid),
    .line_ref      (line_ref),
    .ref_clear     (ref_clear),
    .mq_count      (mq_count),
    .mq_has_key    (mq_has_key),
    .miss_op_valid (miss_op_valid),
    .miss_op       (miss_op),
    .fill_data     (fill_data),
    .init_busy     (init_busy)
  );

endmodule
