// ebt_qm_flr: queue scrub walk of a function-level reset in the queue manager.
// Function: takes one request of fm (fm_qm_flr) at a time and latches the function's TX and
//           RX queue ranges. It first waits until the front end's s1 stage holds no owned
//           operation of the function (the table already shows flr_active, so no new one can
//           enter), so every older doorbell or window write of the function reaches the
//           context pipeline before the walk. It then issues one COP_SCRUB per TX queue and
//           per RX queue of the ranges (absolute queues below the configuration's count) to
//           the context pipeline, which resets each context with the epoch advanced and
//           pushes QOP_SCRUB. When the last scrub is applied (misses may reorder them) it
//           counts the qcfg pushes ahead of its own and pulses qm_fm_flr_done as that one is
//           sent. The last scrub is applied at least three cycles after its issue, so always
//           in W_APPLY.
// Latency:  about one queue per QCFG_GAP cycles (the push rate), plus the cache misses.
// Handshakes: fm_qm_flr valid/ready (ready while idle); flr_op valid/ready to the context
//           pipeline; scrub_applied, qcfg_send and qm_fm_flr_done are pulses.
module ebt_qm_flr
  import ebt_pkg::*;
  import ebt_qm_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg     = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumFunc = Cfg.num_func,
  localparam int unsigned           OutCntW = $clog2(QM_OUT_DEPTH + 1)
) (
  input  logic                        clk,
  input  logic                        rst_n,
  // request of fm and its end
  input  logic                        fm_qm_flr_valid,
  output logic                        fm_qm_flr_ready,
  input  logic          [ FUNC_W-1:0] fm_qm_flr_func,
  output logic                        qm_fm_flr_done,
  // function table (queue ranges)
  input  ebt_func_cfg_t               fm_all_func_cfg[NumFunc],
  // front end s1: an owned operation of some function waits there
  input  logic                        s1_owned_valid,
  input  logic          [ FUNC_W-1:0] s1_func,
  // context pipeline
  output logic                        flr_op_valid,
  input  logic                        flr_op_ready,
  output ebt_qm_op_t                  flr_op,
  input  logic                        scrub_applied,
  input  logic          [OutCntW-1:0] qcfg_count,
  input  logic                        qcfg_send
);

  localparam int unsigned NumQ = Cfg.num_txq;
  localparam int unsigned QW = ebt_cfg_pkg::idx_w(NumQ);
  localparam int unsigned IssW = QID_W + 2;  // up to 2 * 1024 scrubs

  if (Cfg.num_txq != Cfg.num_rxq) begin : g_bad_queues
    $error("ebt_qm_flr: TX and RX queue counts must be equal");
  end

  typedef enum logic [2:0] {
    W_IDLE  = 3'd0,  // wait for a request
    W_FE    = 3'd1,  // wait until s1 holds no owned operation of the function
    W_TX    = 3'd2,  // issue the TX queues' scrubs
    W_RX    = 3'd3,  // issue the RX queues' scrubs
    W_APPLY = 3'd4,  // wait until every scrub has been applied at c2
    W_PUSH  = 3'd5   // wait until the last scrub's push has been sent
  } ebt_qm_flr_state_e;

  // Walk state (also observed by ebt_qm_flr_chk).
  logic                           walk_active;
  logic              [FUNC_W-1:0] walk_func;
  logic              [ QID_W-1:0] walk_txq_base;
  logic              [   QID_W:0] walk_txq_count;
  logic              [ QID_W-1:0] walk_rxq_base;
  logic              [   QID_W:0] walk_rxq_count;
  ebt_qm_flr_state_e              w_state;
  ebt_qm_flr_state_e              w_state_next;
  logic              [   QID_W:0] w_idx;  // queue of the range being issued
  logic              [   QID_W:0] w_abs;  // absolute queue of w_idx
  logic              [  IssW-1:0] issued;
  logic              [  IssW-1:0] applied;
  logic              [ OutCntW:0] push_left;
  logic                           tx_end;
  logic                           rx_end;
  logic                           last_apply;
  logic                           fe_clear;
  logic                           take;

  assign fm_qm_flr_ready = (w_state == W_IDLE);
  assign take            = fm_qm_flr_valid && fm_qm_flr_ready;
  assign walk_active     = (w_state != W_IDLE);

  // The current range ends at its count or at the configuration's last queue.
  assign w_abs           = {1'b0, (w_state == W_RX) ? walk_rxq_base : walk_txq_base} + w_idx;
  assign tx_end          = (w_idx >= walk_txq_count) || (w_abs >= (QID_W + 1)'(NumQ));
  assign rx_end          = (w_idx >= walk_rxq_count) || (w_abs >= (QID_W + 1)'(NumQ));
  assign fe_clear        = !(s1_owned_valid && (s1_func == walk_func));
  assign last_apply      = scrub_applied && ((applied + 1'b1) == issued);

  always_comb begin
    w_state_next = w_state;
    case (w_state)
      W_IDLE:  if (take) w_state_next = W_FE;
      W_FE:    if (fe_clear) w_state_next = W_TX;
      W_TX:    if (tx_end) w_state_next = W_RX;
      W_RX:    if (rx_end) w_state_next = W_APPLY;
      W_APPLY: begin
        if (issued == '0) begin
          w_state_next = W_IDLE;
        end else if (last_apply) begin
          w_state_next = W_PUSH;
        end
      end
      W_PUSH:  if (qcfg_send && (push_left == (OutCntW + 1)'(1))) w_state_next = W_IDLE;
      default: w_state_next = W_IDLE;
    endcase
  end

  // Scrub operations, one per queue of the ranges.
  always_comb begin
    flr_op          = '0;
    flr_op.op       = COP_SCRUB;
    flr_op.fill_op  = COP_SCRUB;
    flr_op.may_push = 1'b1;
    flr_op.key      = {(w_state == W_RX), QID_W'(w_abs[QW-1:0])};
    flr_op.func     = walk_func;
    flr_op.word     = QR_CTRL;
    flr_op_valid    = ((w_state == W_TX) && !tx_end) || ((w_state == W_RX) && !rx_end);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_state   <= W_IDLE;
      w_idx     <= '0;
      issued    <= '0;
      applied   <= '0;
      push_left <= '0;
    end else begin
      w_state <= w_state_next;
      if (take) begin
        issued  <= '0;
        applied <= '0;
      end else begin
        if (flr_op_valid && flr_op_ready) begin
          issued <= issued + 1'b1;
        end
        if (scrub_applied) begin
          applied <= applied + 1'b1;
        end
      end
      if ((w_state == W_FE) || ((w_state == W_TX) && tx_end)) begin
        w_idx <= '0;
      end else if (flr_op_valid && flr_op_ready) begin
        w_idx <= w_idx + 1'b1;
      end
      // Pushes ahead of the last scrub's, its own included, as it enters the FIFO.
      if ((w_state == W_APPLY) && last_apply) begin
        push_left <= (OutCntW + 1)'(qcfg_count) + 1'b1 - (OutCntW + 1)'(qcfg_send);
      end else if ((w_state == W_PUSH) && qcfg_send) begin
        push_left <= push_left - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      walk_func      <= fm_qm_flr_func;
      walk_txq_base  <= fm_all_func_cfg[fm_qm_flr_func[ebt_cfg_pkg::idx_w(NumFunc)-1:0]].txq_base;
      walk_txq_count <= fm_all_func_cfg[fm_qm_flr_func[ebt_cfg_pkg::idx_w(NumFunc)-1:0]].txq_count;
      walk_rxq_base  <= fm_all_func_cfg[fm_qm_flr_func[ebt_cfg_pkg::idx_w(NumFunc)-1:0]].rxq_base;
      walk_rxq_count <= fm_all_func_cfg[fm_qm_flr_func[ebt_cfg_pkg::idx_w(NumFunc)-1:0]].rxq_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_fm_flr_done <= 1'b0;
    end else begin
      qm_fm_flr_done <= ((w_state == W_APPLY) && (issued == '0))
                     || ((w_state == W_PUSH) && qcfg_send && (push_left == (OutCntW + 1)'(1)));
    end
  end

endmodule
