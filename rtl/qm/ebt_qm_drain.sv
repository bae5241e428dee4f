// ebt_qm_drain: queue disable sequencing of the queue manager, one disable at a time.
// Function: disables queued by Q_CTRL writes wait in a FIFO. For the head: a COP_DSTART
//           context operation gives the queue its new epoch and pushes QOP_DISABLE; the
//           engine then collects the drain acknowledgements (TX: dfetch and the txsched
//           instance of the queue's port; RX: dfetch and rxdma), asks cmpl to drain the
//           queue's completions, waits for cmpl's acknowledgement and issues COP_DDONE,
//           which sets Q_STATUS.drained. A function-level reset that scrubs the queue
//           abandons its disable: a drain start that finds the queue no longer draining is
//           skipped, and a scrub of the queue being drained ends the wait for the drain set
//           (late acknowledgements are ignored); a completion drain already requested is
//           still waited for. An abandoned disable is popped without COP_DDONE.
// Latency:  set by the units' drains; the engine adds about ten cycles.
// Handshakes: dis_op valid/ready to the context pipeline; qm_cmpl_drain valid/ready;
//           acknowledgements have no ready.
module ebt_qm_drain
  import ebt_pkg::*;
  import ebt_qm_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           DisCntW  = $clog2(QM_DIS_DEPTH + 1)
) (
  input  logic                      clk,
  input  logic                      rst_n,
  // disable requests from the context pipeline
  input  logic                      dis_push_valid,
  input  logic       [QM_KEY_W-1:0] dis_push_key,
  output logic       [ DisCntW-1:0] dis_count,
  // context operations
  output logic                      drn_op_valid,
  input  logic                      drn_op_ready,
  output ebt_qm_op_t                drn_op,
  input  logic                      dstart_done,
  input  logic                      dstart_skip,
  input  logic       [  PORT_W-1:0] dstart_port,
  input  logic                      ddone,
  // a queue scrubbed by a function-level reset
  input  logic                      scrub_applied,
  input  logic       [QM_KEY_W-1:0] scrub_key,
  // drain acknowledgements
  input  logic                      dfetch_qm_qack_valid,
  input  ebt_qack_t                 dfetch_qm_qack,
  input  logic                      txsched_qm_qack_valid[NumPorts],
  input  ebt_qack_t                 txsched_qm_qack      [NumPorts],
  input  logic                      rxdma_qm_qack_valid,
  input  ebt_qack_t                 rxdma_qm_qack,
  // completion drain
  output logic                      qm_cmpl_drain_valid,
  input  logic                      qm_cmpl_drain_ready,
  output ebt_qack_t                 qm_cmpl_drain,
  input  logic                      cmpl_qm_qack_valid,
  input  ebt_qack_t                 cmpl_qm_qack
);

  typedef enum logic [2:0] {
    D_IDLE  = 3'd0,  // wait for a disable
    D_START = 3'd1,  // COP_DSTART issued or waiting to issue; wait for it at c2
    D_ACKS  = 3'd2,  // collect the drain set's acknowledgements
    D_CMPL  = 3'd3,  // request cmpl's drain
    D_CWAIT = 3'd4,  // wait for cmpl's acknowledgement
    D_DONE  = 3'd5,  // issue COP_DDONE
    D_DWAIT = 3'd6,  // wait for COP_DDONE at c2
    D_POP   = 3'd7   // abandoned by a scrub: drop the disable
  } ebt_qm_drain_state_e;

  ebt_qm_drain_state_e                d_state;
  ebt_qm_drain_state_e                d_state_next;
  logic                               fifo_valid;
  logic                [QM_KEY_W-1:0] fifo_key;
  logic                               start_issued;
  logic                               ack_fetch;
  logic                               ack_unit;
  logic                               abandon;
  logic                               abandon_now;
  logic                [  PORT_W-1:0] drn_port;
  ebt_qack_t                          cur_q;
  logic                               unit_ack_now;
  logic                               fetch_ack_now;
  // Room is credited at c0 (dis_count); ebt_qm_ctx_chk checks it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               dis_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  ebt_fifo #(
    .Width(QM_KEY_W),
    .Depth(QM_DIS_DEPTH)
  ) u_dis_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (dis_push_valid),
    .in_ready  (dis_in_ready),
    .in_data   (dis_push_key),
    .out_valid (fifo_valid),
    .out_ready (ddone || (d_state == D_POP)),
    .out_data  (fifo_key),
    .fifo_count(dis_count)
  );

  assign cur_q         = '{rx: fifo_key[QM_KEY_W-1], qid: fifo_key[QID_W-1:0]};

  // Acknowledgements of the queue being drained.
  assign fetch_ack_now = dfetch_qm_qack_valid && (dfetch_qm_qack == cur_q);

  always_comb begin
    unit_ack_now = 1'b0;
    if (cur_q.rx) begin
      unit_ack_now = rxdma_qm_qack_valid && (rxdma_qm_qack == cur_q);
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if ((PORT_W'(p) == drn_port) && txsched_qm_qack_valid[p]
            && (txsched_qm_qack[p] == cur_q)) begin
          unit_ack_now = 1'b1;
        end
      end
    end
  end

  // A scrub of the head queue while its disable is under way.
  assign abandon_now = scrub_applied && (scrub_key == fifo_key) && (d_state != D_IDLE);

  always_comb begin
    d_state_next = d_state;
    case (d_state)
      D_IDLE:  d_state_next = fifo_valid ? D_START : D_IDLE;
      D_START: begin
        if (dstart_done) begin
          d_state_next = dstart_skip ? D_POP : D_ACKS;
        end else if (!start_issued && abandon) begin
          d_state_next = D_POP;
        end
      end
      D_ACKS: begin
        if (abandon || abandon_now) begin
          d_state_next = D_POP;
        end else if ((ack_fetch || fetch_ack_now) && (ack_unit || unit_ack_now)) begin
          d_state_next = D_CMPL;
        end
      end
      D_CMPL:  d_state_next = qm_cmpl_drain_ready ? D_CWAIT : D_CMPL;
      D_CWAIT: begin
        if (cmpl_qm_qack_valid && (cmpl_qm_qack == cur_q)) begin
          d_state_next = (abandon || abandon_now) ? D_POP : D_DONE;
        end
      end
      D_DONE:  d_state_next = drn_op_ready ? D_DWAIT : (abandon ? D_POP : D_DONE);
      D_DWAIT: d_state_next = ddone ? D_IDLE : D_DWAIT;
      D_POP:   d_state_next = D_IDLE;
      default: d_state_next = D_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_state      <= D_IDLE;
      start_issued <= 1'b0;
      ack_fetch    <= 1'b0;
      ack_unit     <= 1'b0;
      drn_port     <= '0;
      abandon      <= 1'b0;
    end else begin
      d_state <= d_state_next;
      if (d_state == D_IDLE) begin
        start_issued <= 1'b0;
        ack_fetch    <= 1'b0;
        ack_unit     <= 1'b0;
        abandon      <= 1'b0;
      end else if (abandon_now) begin
        abandon <= 1'b1;
      end
      if ((d_state == D_START) && drn_op_valid && drn_op_ready) begin
        start_issued <= 1'b1;
      end
      if ((d_state == D_START) && dstart_done) begin
        drn_port <= dstart_port;
      end
      if ((d_state == D_START) || (d_state == D_ACKS)) begin
        if (fetch_ack_now) begin
          ack_fetch <= 1'b1;
        end
        if (unit_ack_now && (d_state == D_ACKS)) begin
          ack_unit <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    drn_op = '0;
    drn_op.key = fifo_key;
    drn_op.op = (d_state == D_DONE) ? COP_DDONE : COP_DSTART;
    drn_op.fill_op = COP_DB;
    drn_op.word = QR_CTRL;
    drn_op.may_push = (d_state != D_DONE);
    // An operation issued in the cycle of the scrub is ordered behind it and finds the
    // queue no longer draining (skip, or a COP_DDONE without effect).
    drn_op_valid    = ((d_state == D_START) && !start_issued && !abandon)
                   || ((d_state == D_DONE) && !abandon);
  end

  assign qm_cmpl_drain_valid = (d_state == D_CMPL);
  assign qm_cmpl_drain       = cur_q;

endmodule
