// ebt_fm: function manager of Ebbtide-NIC: function table, function registers, mailboxes.
// Function: holds the resources the PF assigns to every function (queue ranges, stream ID,
//           enable, RX discard) and broadcasts them as fm_all_func_cfg with a change pulse.
//           Register target "fm": FN_* in every page and FN_TXQ, FN_RXQ, FN_STREAM, FN_CFG,
//           FN_FLR in the PF region (function = FSEL). Queue and MSI-write errors update the
//           function's error state (ebt_fm_err). Mailboxes: 16 words each way per function in
//           one single-port RAM (ebt_fm_mbox); a send raises an event MSI at the receiver.
//           Function-level reset (FN_FLR by the PF, FN_CTRL by the function) is sequenced by
//           ebt_fm_flr; its function scrub clears the mailboxes, error state and event vector.
// Latency:  register request to response: 2 cycles (the mailbox RAM is read in the cycle
//           the request arrives); a table write shows on fm_all_func_cfg 1 cycle after the
//           request is registered.
// Handshakes: register bus: ready but during a mailbox walk (NumFunc x 32 cycles from the
//           reset's release, 32 after a function scrub), one request per cycle, answers in
//           order (no ready); FLR channels: see ebt_fm_flr.
module ebt_fm
  import ebt_pkg::*;
  import ebt_regmap_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg     = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumFunc = Cfg.num_func,
  localparam int unsigned           OutstW  = AXI_ID_W + 1
) (
  input  logic                        core_clk,
  input  logic                        core_rst_n,
  // register bus
  input  logic                        regs_fm_req_valid,
  output logic                        regs_fm_req_ready,
  input  ebt_reg_req_t                regs_fm_req,
  output logic                        fm_regs_rsp_valid,
  output ebt_reg_rsp_t                fm_regs_rsp,
  // function table
  output ebt_func_cfg_t               fm_all_func_cfg        [NumFunc],
  // queue errors from qm
  input  logic                        qm_fm_fn_err_valid,
  output logic                        qm_fm_fn_err_ready,
  input  ebt_fn_err_t                 qm_fm_fn_err,
  // event MSIs to cmpl and MSI write errors from cmpl
  output logic                        fm_cmpl_fn_msi_valid,
  input  logic                        fm_cmpl_fn_msi_ready,
  output ebt_fn_msi_t                 fm_cmpl_fn_msi,
  input  logic                        cmpl_fm_msi_err_valid,
  input  logic          [ FUNC_W-1:0] cmpl_fm_msi_err_func,
  // function-level reset: queue scrub (qm), drain conditions, function scrub
  output logic                        fm_qm_flr_valid,
  input  logic                        fm_qm_flr_ready,
  output logic          [ FUNC_W-1:0] fm_qm_flr_func,
  input  logic                        qm_fm_flr_done,
  input  logic          [ OutstW-1:0] axi_fm_rd_outst        [NumFunc],
  input  logic          [ OutstW-1:0] axi_fm_wr_outst        [NumFunc],
  input  logic                        rxbuf_fm_idle          [NumFunc],
  input  logic          [NumFunc-1:0] txdma_fm_tx_busy,
  output logic          [NumFunc-1:0] fm_txdma_flr_walked,
  input  logic          [NumFunc-1:0] rxclass_fm_scrub_busy,
  output logic                        fm_all_flr_scrub_valid,
  output logic          [ FUNC_W-1:0] fm_all_flr_scrub_func,
  output logic                        fm_all_flr_scrub_tmo,
  input  logic                        cmpl_fm_scrub_done,
  input  logic          [ FUNC_W-1:0] cmpl_fm_scrub_done_func,
  input  logic                        stats_fm_scrub_done
);

  localparam int unsigned FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc);
  localparam int unsigned CauseW = 2 ** $bits(ebt_qerr_cause_e);

  if (!ebt_cfg_pkg::cfg_ok(Cfg)) begin : g_bad_cfg
    $error("ebt_fm: inconsistent configuration");
  end
  if (CauseW != REG_FN_ERR_CAUSE_CAUSE_W) begin : g_bad_cause
    $error("ebt_fm: FN_ERR_CAUSE has one bit per ebt_qerr_cause_e value");
  end

  // ---------------------------------------------------------------------------------------
  // Request stage s0
  // ---------------------------------------------------------------------------------------
  logic                        req_valid_s0;
  ebt_reg_req_t                req_s0;
  logic         [FuncIdxW-1:0] func_s0;

  logic                        mbox_scrub_busy;

  // The mailbox RAM is walked after reset and by a function scrub: requests wait meanwhile.
  assign regs_fm_req_ready = !mbox_scrub_busy;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      req_valid_s0 <= 1'b0;
    end else begin
      req_valid_s0 <= regs_fm_req_valid && regs_fm_req_ready;
    end
  end

  always_ff @(posedge core_clk) begin
    if (regs_fm_req_valid && regs_fm_req_ready) begin
      req_s0 <= regs_fm_req;
    end
  end

  assign func_s0 = req_s0.func[FuncIdxW-1:0];

  // Write decode. Byte strobes are treated as all ones.
  logic wr_s0;
  logic wr_txq_s0;
  logic wr_rxq_s0;
  logic wr_stream_s0;
  logic wr_cfg_s0;
  logic wr_flr_s0;
  logic wr_vec_s0;
  logic wr_cause_s0;
  logic wr_ctrl_s0;

  assign wr_s0        = req_valid_s0 && req_s0.wr;
  assign wr_txq_s0    = wr_s0 && (req_s0.addr == REG_FN_TXQ);
  assign wr_rxq_s0    = wr_s0 && (req_s0.addr == REG_FN_RXQ);
  assign wr_stream_s0 = wr_s0 && (req_s0.addr == REG_FN_STREAM);
  assign wr_cfg_s0    = wr_s0 && (req_s0.addr == REG_FN_CFG);
  assign wr_flr_s0    = wr_s0 && (req_s0.addr == REG_FN_FLR) && req_s0.wdata[REG_FN_FLR_REQ_LSB];
  assign wr_vec_s0    = wr_s0 && (req_s0.addr == REG_FN_EVENT_VEC);
  assign wr_cause_s0  = wr_s0 && (req_s0.addr == REG_FN_ERR_CAUSE);
  assign wr_ctrl_s0   = wr_s0 && (req_s0.addr == REG_FN_CTRL) && req_s0.wdata[REG_FN_CTRL_FLR_LSB];

  // ---------------------------------------------------------------------------------------
  // Function table and per-function register state
  // ---------------------------------------------------------------------------------------
  logic          [   VEC_W-1:0] fn_event_vec   [NumFunc];
  logic          [  CauseW-1:0] fn_err_cause   [NumFunc];
  logic          [        31:0] fn_err_count   [NumFunc];
  logic                         err_set_valid;
  logic          [FuncIdxW-1:0] err_set_func;
  logic          [  CauseW-1:0] err_set_cause;

  // Next table entry of every function: the written fields of the addressed one change.
  ebt_func_cfg_t                cfg_next       [NumFunc];
  // Function-level reset state.
  logic          [ NumFunc-1:0] flr_active;
  logic          [ NumFunc-1:0] flr_busy;
  logic          [ NumFunc-1:0] flr_done;
  logic          [ NumFunc-1:0] flr_timeout;
  logic                         flr_end_valid;
  logic          [FuncIdxW-1:0] flr_end_func;
  logic                         own_scrub_done;
  logic                         scrub_hit      [NumFunc];

  // The function scrub clears the event vector and the error causes of its function.
  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      scrub_hit[f] = fm_all_flr_scrub_valid
                  && (fm_all_flr_scrub_func[FuncIdxW-1:0] == FuncIdxW'(f));
    end
  end

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      cfg_next[f] = fm_all_func_cfg[f];
      if (func_s0 == FuncIdxW'(f)) begin
        if (wr_txq_s0) begin
          cfg_next[f].txq_base  = req_s0.wdata[REG_FN_TXQ_BASE_LSB+:QID_W];
          cfg_next[f].txq_count = req_s0.wdata[REG_FN_TXQ_COUNT_LSB+:QID_W+1];
        end
        if (wr_rxq_s0) begin
          cfg_next[f].rxq_base  = req_s0.wdata[REG_FN_RXQ_BASE_LSB+:QID_W];
          cfg_next[f].rxq_count = req_s0.wdata[REG_FN_RXQ_COUNT_LSB+:QID_W+1];
        end
        if (wr_stream_s0) begin
          cfg_next[f].stream_id = req_s0.wdata[REG_FN_STREAM_STREAM_ID_LSB+:STREAM_ID_W];
        end
        if (wr_cfg_s0) begin
          cfg_next[f].enable     = req_s0.wdata[REG_FN_CFG_ENABLE_LSB];
          cfg_next[f].rx_discard = req_s0.wdata[REG_FN_CFG_RX_DISCARD_LSB];
        end
      end
      cfg_next[f].flr_active = flr_active[f];
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int f = 0; f < NumFunc; f++) begin
        fm_all_func_cfg[f] <= '0;
      end
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        fm_all_func_cfg[f] <= cfg_next[f];
      end
    end
  end

  // Event vector and error causes (set by events, cleared by W1C and by the FLR scrub).
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int f = 0; f < NumFunc; f++) begin
        fn_event_vec[f] <= '0;
        fn_err_cause[f] <= '0;
      end
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        logic [CauseW-1:0] clr;
        logic [CauseW-1:0] set;
        clr = (wr_cause_s0 && (func_s0 == FuncIdxW'(f)))
              ? req_s0.wdata[REG_FN_ERR_CAUSE_CAUSE_LSB+:CauseW] : '0;
        set = (err_set_valid && (err_set_func == FuncIdxW'(f))) ? err_set_cause : '0;
        fn_err_cause[f] <= scrub_hit[f] ? '0 : ((fn_err_cause[f] & ~clr) | set);
        if (scrub_hit[f]) begin
          fn_event_vec[f] <= '0;
        end else if (wr_vec_s0 && (func_s0 == FuncIdxW'(f))) begin
          fn_event_vec[f] <= req_s0.wdata[REG_FN_EVENT_VEC_VECTOR_LSB+:VEC_W];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Mailboxes
  // ---------------------------------------------------------------------------------------
  logic [31:0] mbox_rdata_s0;
  logic mbox_msi_valid;
  logic [FuncIdxW-1:0] mbox_msi_func;

  ebt_fm_mbox #(
    .NumFunc(NumFunc)
  ) u_mbox (
    .core_clk         (core_clk),
    .core_rst_n       (core_rst_n),
    .regs_fm_req_valid(regs_fm_req_valid && regs_fm_req_ready),
    .regs_fm_req      (regs_fm_req),
    .req_valid_s0     (req_valid_s0),
    .req_s0           (req_s0),
    .mbox_rdata_s0    (mbox_rdata_s0),
    .mbox_msi_valid   (mbox_msi_valid),
    .mbox_msi_func    (mbox_msi_func),
    .scrub_valid      (fm_all_flr_scrub_valid),
    .scrub_func       (fm_all_flr_scrub_func[FuncIdxW-1:0]),
    .scrub_busy       (mbox_scrub_busy),
    .scrub_done       (own_scrub_done)
  );

  // ---------------------------------------------------------------------------------------
  // Read data and response (s1)
  // ---------------------------------------------------------------------------------------
  logic [31:0] rdata_s0;
  ebt_func_cfg_t cfg_s0;

  assign cfg_s0 = fm_all_func_cfg[func_s0];

  always_comb begin
    rdata_s0 = mbox_rdata_s0;  // zero unless the request is a mailbox word or control read
    case (req_s0.addr)
      REG_FN_STATUS: begin
        rdata_s0[REG_FN_STATUS_ERROR_LSB]    = (fn_err_cause[func_s0] != '0);
        rdata_s0[REG_FN_STATUS_FLR_DONE_LSB] = flr_done[func_s0];
        rdata_s0[REG_FN_STATUS_FLR_BUSY_LSB] = flr_busy[func_s0];
      end
      REG_FN_EVENT_VEC: begin
        rdata_s0[REG_FN_EVENT_VEC_VECTOR_LSB+:VEC_W] = fn_event_vec[func_s0];
      end
      REG_FN_ERR_CAUSE: begin
        rdata_s0[REG_FN_ERR_CAUSE_CAUSE_LSB+:CauseW] = fn_err_cause[func_s0];
      end
      REG_FN_ERR_COUNT: begin
        rdata_s0 = fn_err_count[func_s0];
      end
      REG_FN_TXQ_INFO: begin
        rdata_s0[REG_FN_TXQ_INFO_COUNT_LSB+:QID_W+1] = cfg_s0.txq_count;
      end
      REG_FN_RXQ_INFO: begin
        rdata_s0[REG_FN_RXQ_INFO_COUNT_LSB+:QID_W+1] = cfg_s0.rxq_count;
      end
      REG_FN_TXQ: begin
        rdata_s0[REG_FN_TXQ_BASE_LSB+:QID_W]    = cfg_s0.txq_base;
        rdata_s0[REG_FN_TXQ_COUNT_LSB+:QID_W+1] = cfg_s0.txq_count;
      end
      REG_FN_RXQ: begin
        rdata_s0[REG_FN_RXQ_BASE_LSB+:QID_W]    = cfg_s0.rxq_base;
        rdata_s0[REG_FN_RXQ_COUNT_LSB+:QID_W+1] = cfg_s0.rxq_count;
      end
      REG_FN_STREAM: begin
        rdata_s0[REG_FN_STREAM_STREAM_ID_LSB+:STREAM_ID_W] = cfg_s0.stream_id;
      end
      REG_FN_CFG: begin
        rdata_s0[REG_FN_CFG_ENABLE_LSB]     = cfg_s0.enable;
        rdata_s0[REG_FN_CFG_RX_DISCARD_LSB] = cfg_s0.rx_discard;
      end
      REG_FN_FLR: begin
        rdata_s0[REG_FN_FLR_DONE_LSB]    = flr_done[func_s0];
        rdata_s0[REG_FN_FLR_BUSY_LSB]    = flr_busy[func_s0];
        rdata_s0[REG_FN_FLR_TIMEOUT_LSB] = flr_timeout[func_s0];
      end
      default: ;
    endcase
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fm_regs_rsp_valid <= 1'b0;
    end else begin
      fm_regs_rsp_valid <= req_valid_s0;
    end
  end

  always_ff @(posedge core_clk) begin
    if (req_valid_s0) begin
      fm_regs_rsp.rdata <= req_s0.wr ? '0 : rdata_s0;
      fm_regs_rsp.err   <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Error events and event MSIs
  // ---------------------------------------------------------------------------------------
  ebt_fm_err #(
    .NumFunc(NumFunc)
  ) u_err (
    .core_clk             (core_clk),
    .core_rst_n           (core_rst_n),
    .qm_fm_fn_err_valid   (qm_fm_fn_err_valid),
    .qm_fm_fn_err_ready   (qm_fm_fn_err_ready),
    .qm_fm_fn_err         (qm_fm_fn_err),
    .cmpl_fm_msi_err_valid(cmpl_fm_msi_err_valid),
    .cmpl_fm_msi_err_func (cmpl_fm_msi_err_func),
    .fm_cmpl_fn_msi_valid (fm_cmpl_fn_msi_valid),
    .fm_cmpl_fn_msi_ready (fm_cmpl_fn_msi_ready),
    .fm_cmpl_fn_msi       (fm_cmpl_fn_msi),
    .mbox_msi_valid       (mbox_msi_valid),
    .mbox_msi_func        (mbox_msi_func),
    .flr_end_valid        (flr_end_valid),
    .flr_active           (flr_active),
    .scrub_valid          (fm_all_flr_scrub_valid),
    .scrub_func           (fm_all_flr_scrub_func[FuncIdxW-1:0]),
    .fn_event_vec         (fn_event_vec),
    .err_set_valid        (err_set_valid),
    .err_set_func         (err_set_func),
    .err_set_cause        (err_set_cause),
    .err_count            (fn_err_count)
  );

  // ---------------------------------------------------------------------------------------
  // Function-level reset sequence
  // ---------------------------------------------------------------------------------------
  logic [NumFunc-1:0] rxbuf_idle_vec;
  logic [NumFunc-1:0] tx_busy;  // transmit work of the function in txdma or txoff
  logic [NumFunc-1:0] tbl_flr_active;

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      rxbuf_idle_vec[f] = rxbuf_fm_idle[f];
      tbl_flr_active[f] = fm_all_func_cfg[f].flr_active;
    end
    tx_busy = txdma_fm_tx_busy;
  end

  ebt_fm_flr #(
    .NumFunc(NumFunc)
  ) u_flr (
    .core_clk               (core_clk),
    .core_rst_n             (core_rst_n),
    .flr_req_valid          (wr_flr_s0 || wr_ctrl_s0),
    .flr_req_func           (func_s0),
    .tbl_flr_active         (tbl_flr_active),
    .fm_qm_flr_valid        (fm_qm_flr_valid),
    .fm_qm_flr_ready        (fm_qm_flr_ready),
    .fm_qm_flr_func         (fm_qm_flr_func),
    .qm_fm_flr_done         (qm_fm_flr_done),
    .axi_fm_rd_outst        (axi_fm_rd_outst),
    .axi_fm_wr_outst        (axi_fm_wr_outst),
    .rxbuf_fm_idle          (rxbuf_idle_vec),
    .tx_busy                (tx_busy),
    .rxclass_busy           (rxclass_fm_scrub_busy),
    .fm_all_flr_scrub_valid (fm_all_flr_scrub_valid),
    .fm_all_flr_scrub_func  (fm_all_flr_scrub_func),
    .fm_all_flr_scrub_tmo   (fm_all_flr_scrub_tmo),
    .cmpl_fm_scrub_done     (cmpl_fm_scrub_done),
    .cmpl_fm_scrub_done_func(cmpl_fm_scrub_done_func),
    .stats_fm_scrub_done    (stats_fm_scrub_done),
    .own_scrub_done         (own_scrub_done),
    .flr_active             (flr_active),
    .flr_busy               (flr_busy),
    .flr_done               (flr_done),
    .flr_timeout            (flr_timeout),
    .flr_walked             (fm_txdma_flr_walked),
    .flr_end_valid          (flr_end_valid),
    .flr_end_func           (flr_end_func)
  );

  // pf, function bits above the table width, write strobes and the table's flr_active
  // (read from the sequencer) are not needed here.
  logic unused_in;
  assign unused_in = ^{req_s0.pf, req_s0.wstrb, req_s0.func, cfg_s0.flr_active, flr_end_func,
                       fm_all_flr_scrub_func};

endmodule
