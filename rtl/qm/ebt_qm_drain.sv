// ebt_qm_drain: disable and error stop sequencing of the queue manager, one queue at a time.
// Function: disables queued by Q_CTRL writes wait in a FIFO; error stops wait in two
//           stop-pending bitmaps (TX, RX; ebt_bitmap_rr, never full). The engine takes the
//           FIFO head or a granted stop, alternating when both wait (and TX with RX stops),
//           into its own register. It issues COP_DSTART (disable: new epoch, QOP_DISABLE) or
//           COP_SSTART (stop: new epoch, QOP_STOP), collects the drain acknowledgements
//           (disable: dfetch and txsched of the queue's port, or dfetch and rxdma; stop:
//           txsched of the queue's port or rxdma only), asks cmpl to drain the queue's
//           completions, waits for cmpl's acknowledgement and issues COP_DDONE (drained) or
//           COP_SDONE (error shown, fn_err). A start that finds the queue no longer draining
//           (no longer stopping) is skipped; a scrub of the queue under way ends the wait for
//           the acknowledgements (late ones are ignored); a completion drain already
//           requested is still waited for. An abandoned queue ends without a done operation.
// Latency:  set by the units' drains; the engine adds about ten cycles.
// Handshakes: drn_op valid/ready to the context pipeline; qm_cmpl_drain valid/ready;
//           acknowledgements have no ready; bitmap grants are taken only while idle.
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
  // disable requests and error stops from the context pipeline
  input  logic                      dis_push_valid,
  input  logic       [QM_KEY_W-1:0] dis_push_key,
  output logic       [ DisCntW-1:0] dis_count,
  input  logic                      stop_set_valid,
  input  logic       [QM_KEY_W-1:0] stop_set_key,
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

  localparam int unsigned NumQ = Cfg.num_txq;
  localparam int unsigned QW = ebt_cfg_pkg::idx_w(NumQ);

  ebt_qm_drain_state_e                d_state;
  ebt_qm_drain_state_e                d_state_next;
  logic                               fifo_valid;
  logic                [QM_KEY_W-1:0] fifo_key;
  logic                               fifo_pop;
  logic                               take;
  logic                               take_stop;
  logic                               take_rx;
  logic                               stop_first;  // a stop goes first when both wait
  logic                               rx_first;  // an RX stop goes first when both wait
  logic                               cur_stop;  // the queue under way is an error stop
  logic                [QM_KEY_W-1:0] cur_key;
  logic                               start_issued;
  logic                               ack_fetch;
  logic                               ack_unit;
  logic                               acks_in;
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
    .out_ready (fifo_pop),
    .out_data  (fifo_key),
    .fifo_count(dis_count)
  );

  // -------------------------------------------------------------- stop-pending bitmaps
  logic [QW-1:0] set_q;
  logic          set_rx;
  logic          bm_set        [2];
  logic          bm_grant_valid[2];
  logic          bm_grant_ready[2];
  logic [QW-1:0] bm_grant_idx  [2];
  logic          stop_valid;

  assign set_q  = stop_set_key[QW-1:0];
  assign set_rx = stop_set_key[QM_KEY_W-1];

  for (genvar d = 0; d < 2; d++) begin : g_dir
    // A queue waiting in the grant register is already pending: absorb the set.
    assign bm_set[d] = stop_set_valid && (set_rx == d[0])
                    && !(bm_grant_valid[d] && (bm_grant_idx[d] == set_q));

    ebt_bitmap_rr #(
      .N   (NumQ),
      .Ways(32)
    ) u_stop (
      .clk        (clk),
      .rst_n      (rst_n),
      .set_valid  (bm_set[d]),
      .set_idx    (set_q),
      .clr_valid  (1'b0),
      .clr_idx    ('0),
      .grant_valid(bm_grant_valid[d]),
      .grant_ready(bm_grant_ready[d]),
      .grant_idx  (bm_grant_idx[d])
    );
  end

  // -------------------------------------------------------------- take the next queue
  // Both sources are flops (FIFO head, bitmap grant registers); the choice is registered.
  assign stop_valid        = bm_grant_valid[0] || bm_grant_valid[1];
  assign take              = (d_state == D_IDLE) && (fifo_valid || stop_valid);
  assign take_stop         = stop_valid && (stop_first || !fifo_valid);
  assign take_rx           = bm_grant_valid[1] && (rx_first || !bm_grant_valid[0]);

  assign fifo_pop          = take && !take_stop;
  assign bm_grant_ready[0] = take && take_stop && !take_rx;
  assign bm_grant_ready[1] = take && take_stop && take_rx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_first <= 1'b0;
      rx_first   <= 1'b0;
      cur_stop   <= 1'b0;
    end else if (take) begin
      stop_first <= !take_stop;
      cur_stop   <= take_stop;
      if (take_stop) begin
        rx_first <= !take_rx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      cur_key <= take_stop ? {take_rx, QID_W'(bm_grant_idx[take_rx])} : fifo_key;
    end
  end

  assign cur_q         = '{rx: cur_key[QM_KEY_W-1], qid: cur_key[QID_W-1:0]};

  // -------------------------------------------------------------- acknowledgements
  // dfetch acknowledges disables only; its acknowledgement is not waited for on a stop.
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

  assign acks_in     = (cur_stop || ack_fetch || fetch_ack_now) && (ack_unit || unit_ack_now);

  // A scrub of the queue under way.
  assign abandon_now = scrub_applied && (scrub_key == cur_key) && (d_state != D_IDLE);

  always_comb begin
    d_state_next = d_state;
    case (d_state)
      D_IDLE:  d_state_next = take ? D_START : D_IDLE;
      D_START: begin
        if (dstart_done) begin
          d_state_next = dstart_skip ? D_IDLE : D_ACKS;
        end else if (!start_issued && abandon) begin
          d_state_next = D_IDLE;
        end
      end
      D_ACKS: begin
        if (abandon || abandon_now) begin
          d_state_next = D_IDLE;
        end else if (acks_in) begin
          d_state_next = D_CMPL;
        end
      end
      D_CMPL:  d_state_next = qm_cmpl_drain_ready ? D_CWAIT : D_CMPL;
      D_CWAIT: begin
        if (cmpl_qm_qack_valid && (cmpl_qm_qack == cur_q)) begin
          d_state_next = (abandon || abandon_now) ? D_IDLE : D_DONE;
        end
      end
      D_DONE:  d_state_next = drn_op_ready ? D_DWAIT : (abandon ? D_IDLE : D_DONE);
      D_DWAIT: d_state_next = ddone ? D_IDLE : D_DWAIT;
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
      // The queue's push leaves after its start reaches c2: acknowledgements count from then.
      if (d_state == D_ACKS) begin
        if (fetch_ack_now) begin
          ack_fetch <= 1'b1;
        end
        if (unit_ack_now) begin
          ack_unit <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    drn_op         = '0;
    drn_op.key     = cur_key;
    drn_op.fill_op = COP_DB;
    drn_op.word    = QR_CTRL;
    if (d_state == D_DONE) begin
      drn_op.op = cur_stop ? COP_SDONE : COP_DDONE;
    end else begin
      drn_op.op = cur_stop ? COP_SSTART : COP_DSTART;
    end
    // Every start pushes; a stop's done notifies fm (fn_err room).
    drn_op.may_push = (d_state != D_DONE) || cur_stop;
    // An operation issued in the cycle of the scrub is ordered behind it and finds the
    // queue neither draining nor stopping (skip, or a done operation without effect).
    drn_op_valid    = ((d_state == D_START) && !start_issued && !abandon)
                   || ((d_state == D_DONE) && !abandon);
  end

  assign qm_cmpl_drain_valid = (d_state == D_CMPL);
  assign qm_cmpl_drain       = cur_q;

endmodule
