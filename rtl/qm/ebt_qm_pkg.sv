// ebt_qm_pkg: local types of the queue manager: queue context, register words, cache ops.
// Function: the queue context stored in the context SRAM and the context cache, the
//           register words of the qm target, the operations that flow through the context
//           pipeline, and the field read and write functions of the queue configuration window.
// Latency:  none (package).
// Handshakes: none (package).
package ebt_qm_pkg;

  import ebt_pkg::*;

  localparam int unsigned QM_KEY_W = 1 + QID_W;  // {rx, absolute queue}
  localparam int unsigned QM_WAYS = 32;  // context cache entries
  localparam int unsigned QM_WAY_W = 5;
  localparam int unsigned QM_MISS_DEPTH = 8;  // operations waiting for a fill
  localparam int unsigned QM_OUT_DEPTH = 8;  // qcfg and fn_err output FIFOs
  localparam int unsigned QM_DIS_DEPTH = 16;  // disables waiting for the drain engine
  localparam int unsigned QCFG_GAP = 8;  // cycles between two qcfg pushes
  localparam int unsigned RING_BASE_W = ADDR_W - 6;  // 64-byte aligned ring base

  // Queue state kept in the context.
  typedef enum logic [1:0] {
    QS_DISABLED = 2'd0,  // after reset and after a completed drain
    QS_ENABLED  = 2'd1,  // doorbells accepted; with err set: stopping (error not yet shown)
    QS_DRAINING = 2'd2,  // disable requested; waiting for the drain set and cmpl
    QS_ERROR    = 2'd3   // stopped by an error report or an invalid enable
  } ebt_qm_qstate_e;

  // Queue context, one per TX and RX queue. An all-zero context is a disabled queue.
  typedef struct packed {
    logic [RING_BASE_W-1:0] ring_base;  // descriptor ring base [63:6]
    logic [RING_LOG2_W-1:0] ring_log2;
    logic [RING_BASE_W-1:0] cq_base;    // completion ring base [63:6]
    logic [RING_LOG2_W-1:0] cq_log2;
    logic [MOD_TMR_W-1:0]   mod_timer;
    logic [MOD_CNT_W-1:0]   mod_count;
    logic [VEC_W-1:0]       vector;
    logic [PORT_W-1:0]      port;
    logic [3:0]             buf_log2;
    logic [RING_IDX_W-1:0]  prod;       // producer index last written by a doorbell
    ebt_qm_qstate_e         state;
    logic                   drained;    // the last disable has completed its drain
    logic                   err;        // an error was recorded since the last enable
    ebt_qerr_cause_e        err_cause;
    logic [RING_IDX_W-1:0]  err_idx;
    logic [EPOCH_W-1:0]     epoch;
    logic [FUNC_W-1:0]      func;       // function that enabled the queue
  } ebt_qm_ctx_t;

  localparam int unsigned QM_CTX_W = $bits(ebt_qm_ctx_t);

  // Word index (offset [5:2]) of the qm register target.
  typedef enum logic [3:0] {
    QR_TXDB       = 4'd0,
    QR_RXDB       = 4'd1,
    QR_CQDB       = 4'd2,
    QR_DB_DROPPED = 4'd3,
    QR_QSEL       = 4'd4,
    QR_RING_LO    = 4'd5,
    QR_RING_HI    = 4'd6,
    QR_RING_SIZE  = 4'd7,
    QR_CQ_LO      = 4'd8,
    QR_CQ_HI      = 4'd9,
    QR_CQ_SIZE    = 4'd10,
    QR_IRQ        = 4'd11,
    QR_OPT        = 4'd12,
    QR_CTRL       = 4'd13,
    QR_STATUS     = 4'd14,
    QR_PROD       = 4'd15
  } ebt_qm_reg_e;

  // Operations of the context pipeline.
  typedef enum logic [3:0] {
    COP_DB     = 4'd0,  // TXDB/RXDB: write the producer index, mark the queue pending
    COP_RD     = 4'd1,  // queue window read (register response from the pipeline)
    COP_WR     = 4'd2,  // queue window write (Q_CTRL included)
    COP_ERR    = 4'd3,  // error report: stop the queue
    COP_DSTART = 4'd4,  // drain engine: new epoch, push QOP_DISABLE (if still draining)
    COP_DDONE  = 4'd5,  // drain engine: drain complete (if still draining)
    COP_EVICT  = 4'd6,  // miss handler: invalidate a way and write it back
    COP_FILL   = 4'd7,  // miss handler: install a line and apply the waiting operation
    COP_SCRUB  = 4'd8,  // function-level reset walk: reset state, new epoch, push QOP_SCRUB
    COP_SSTART = 4'd9,  // drain engine: new epoch, push QOP_STOP (if still stopping)
    COP_SDONE  = 4'd10  // drain engine: stop complete: state error, fn_err (if still stopping)
  } ebt_qm_cop_e;

  // States of the drain engine (ebt_qm_drain), one disable or error stop at a time.
  typedef enum logic [2:0] {
    D_IDLE  = 3'd0,  // take a disable or a stop
    D_START = 3'd1,  // COP_DSTART or COP_SSTART issued or waiting to issue; wait for it at c2
    D_ACKS  = 3'd2,  // collect the drain set's acknowledgements
    D_CMPL  = 3'd3,  // request cmpl's drain
    D_CWAIT = 3'd4,  // wait for cmpl's acknowledgement
    D_DONE  = 3'd5,  // issue COP_DDONE or COP_SDONE
    D_DWAIT = 3'd6   // wait for the done operation at c2
  } ebt_qm_drain_state_e;

  typedef struct packed {
    ebt_qm_cop_e           op;
    ebt_qm_cop_e           fill_op;   // COP_FILL: the waiting operation applied on install
    logic                  replay;    // issued from the miss queue head
    logic                  may_push;  // may push qcfg, fn_err or a disable (credited)
    logic [QM_KEY_W-1:0]   key;
    logic [QM_WAY_W-1:0]   way;       // COP_EVICT / COP_FILL
    logic [FUNC_W-1:0]     func;      // requesting function
    ebt_qm_reg_e           word;      // COP_RD / COP_WR
    logic [REG_DATA_W-1:0] data;      // DB: [15:0] prod; WR: wdata; ERR: [19:16] cause,
                                      // [15:0] index
  } ebt_qm_op_t;

  // The functions below read only some fields of their context argument.
  /* verilator lint_off UNUSEDSIGNAL */

  // Configuration check of an enable (a 4-bit log2 is never above 15).
  function automatic logic ctx_cfg_ok(ebt_qm_ctx_t c, logic rx);
    logic ok;
    ok = (c.ring_log2 >= 4'd4);
    ok &= (c.cq_log2 >= 4'd4);
    if (rx) begin
      ok &= (c.buf_log2 >= 4'd8) && (c.buf_log2 <= 4'd14);
    end
    return ok;
  endfunction

  // An enabled queue with a recorded error is stopping: the error shows at the stop's end.
  function automatic logic ctx_stopping(ebt_qm_ctx_t c);
    return (c.state == QS_ENABLED) && c.err;
  endfunction

  // Read of a queue window register from the context (an enabled queue shows no error).
  function automatic logic [REG_DATA_W-1:0] ctx_reg_read(ebt_qm_ctx_t c, ebt_qm_reg_e w);
    logic [REG_DATA_W-1:0] r;
    r = '0;
    case (w)
      QR_RING_LO:   r = {c.ring_base[25:0], 6'd0};
      QR_RING_HI:   r = c.ring_base[57:26];
      QR_RING_SIZE: r = {28'd0, c.ring_log2};
      QR_CQ_LO:     r = {c.cq_base[25:0], 6'd0};
      QR_CQ_HI:     r = c.cq_base[57:26];
      QR_CQ_SIZE:   r = {28'd0, c.cq_log2};
      QR_IRQ:       r = {c.mod_timer, c.mod_count, 4'd0, c.vector};
      QR_OPT:       r = {12'd0, c.buf_log2, 15'd0, c.port};
      QR_CTRL:      r = {31'd0, (c.state == QS_ENABLED) || (c.state == QS_ERROR)};
      QR_STATUS: begin
        if (c.state == QS_ENABLED) begin
          r = {30'd0, c.drained, 1'b1};
        end else begin
          r = {c.err_idx, c.err_cause, 9'd0, c.err, c.drained, 1'b0};
        end
      end
      QR_PROD:      r = {16'd0, c.prod};
      default:      r = '0;
    endcase
    return r;
  endfunction

  // Write of a configuration register of the queue window (Q_CTRL is handled apart).
  function automatic ebt_qm_ctx_t ctx_cfg_write(ebt_qm_ctx_t c, ebt_qm_reg_e w,
                                                logic [REG_DATA_W-1:0] d, logic two_ports);
    ebt_qm_ctx_t n;
    n = c;
    case (w)
      QR_RING_LO:   n.ring_base[25:0] = d[31:6];
      QR_RING_HI:   n.ring_base[57:26] = d;
      QR_RING_SIZE: n.ring_log2 = d[3:0];
      QR_CQ_LO:     n.cq_base[25:0] = d[31:6];
      QR_CQ_HI:     n.cq_base[57:26] = d;
      QR_CQ_SIZE:   n.cq_log2 = d[3:0];
      QR_IRQ: begin
        n.mod_timer = d[31:16];
        n.mod_count = d[15:8];
        n.vector    = d[3:0];
      end
      QR_OPT: begin
        n.buf_log2 = d[19:16];
        n.port     = two_ports ? d[0] : 1'b0;
      end
      default:      n = c;
    endcase
    return n;
  endfunction

  // Queue configuration push of a context.
  function automatic ebt_qcfg_t ctx_qcfg(ebt_qm_ctx_t c, ebt_qop_e op, logic [QM_KEY_W-1:0] key);
    ebt_qcfg_t q;
    q.op        = op;
    q.rx        = key[QM_KEY_W-1];
    q.qid       = key[QID_W-1:0];
    q.func      = c.func;
    q.epoch     = c.epoch;
    q.ring_base = {c.ring_base, 6'd0};
    q.ring_log2 = c.ring_log2;
    q.cq_base   = {c.cq_base, 6'd0};
    q.cq_log2   = c.cq_log2;
    q.vector    = c.vector;
    q.mod_count = c.mod_count;
    q.mod_timer = c.mod_timer;
    q.port      = c.port;
    q.buf_log2  = c.buf_log2;
    return q;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
