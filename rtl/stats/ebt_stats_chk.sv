// ebt_stats_chk: concurrent assertions of ebt_stats, bound to every instance.
// Function: register target answers exactly once per request, one request open at a time;
//           counter-pipeline read requests hold until taken, at most one pipeline asked at a
//           time, and a pipeline answers only a read it took; the observed channels hold
//           valid and payload until ready (the counts rely on one handshake per event); every
//           RX drop event of a function leaves the range stage two cycles after it came
//           (unless that function's scrub was requested in its cycle), with its function, and
//           with its queue exactly when the queue lies in the function's RX range.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_stats_chk
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
  import ebt_stats_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg        = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts   = Cfg.num_ports,
  localparam int unsigned           NumFunc    = Cfg.num_func,
  localparam int unsigned           NumPipes   = num_pipes(Cfg.num_ports),
  localparam int unsigned           NumDropSrc = NumPorts + 3
) (
  input logic                         core_clk,
  input logic                         core_rst_n,
  // function table and scrub requests
  input ebt_func_cfg_t                fm_all_func_cfg       [   NumFunc],
  input logic                         fm_all_flr_scrub_valid,
  input logic            [FUNC_W-1:0] fm_all_flr_scrub_func,
  // RX drop events as they come (rxbuf's, then rxdma's) and as the range stage sends them
  input logic                         drop_in_valid         [NumDropSrc],
  input ebt_rxbuf_drop_t              drop_in               [NumDropSrc],
  input logic                         rxd_valid_s1          [NumDropSrc],
  input ebt_stats_key_t               rxd_key_s1            [NumDropSrc],
  input logic                         regs_stats_req_valid,
  input logic                         regs_stats_req_ready,
  input logic                         stats_regs_rsp_valid,
  input logic                         pipe_rd_valid         [  NumPipes],
  input logic                         pipe_rd_ready         [  NumPipes],
  input logic                         pipe_rsp_valid        [  NumPipes],
  input logic                         txdma_txoff_meta_valid[  NumPorts],
  input logic                         txdma_txoff_meta_ready[  NumPorts],
  input ebt_tx_meta_t                 txdma_txoff_meta      [  NumPorts],
  input logic                         txoff_cmpl_req_valid  [  NumPorts],
  input logic                         txoff_cmpl_req_ready  [  NumPorts],
  input ebt_cmpl_req_t                txoff_cmpl_req        [  NumPorts],
  input logic                         rxdma_cmpl_req_valid,
  input logic                         rxdma_cmpl_req_ready,
  input ebt_cmpl_req_t                rxdma_cmpl_req
);
  // Checks start the cycle after reset release. A flop keeps core_rst_n an asynchronous-only net.
  logic chk_on;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chk_on <= 1'b0;
    end else begin
      chk_on <= 1'b1;
    end
  end

  // Register requests open (taken, not yet answered).
  logic [1:0] reg_open;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      reg_open <= '0;
    end else begin
      reg_open <= reg_open + 2'(regs_stats_req_valid && regs_stats_req_ready) -
                  2'(stats_regs_rsp_valid);
    end
  end

  a_reg_one_open :
  assert property (@(posedge core_clk) disable iff (!chk_on) reg_open <= 2'd1);
  a_reg_rsp_open :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    stats_regs_rsp_valid |-> (reg_open == 2'd1));
  a_reg_ready_idle :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    regs_stats_req_ready |-> (reg_open == 2'd0));

  // Pipeline read requests.
  logic [NumPipes-1:0] rd_valid_vec;
  always_comb begin
    for (int i = 0; i < NumPipes; i++) begin
      rd_valid_vec[i] = pipe_rd_valid[i];
    end
  end

  a_pipe_rd_onehot :
  assert property (@(posedge core_clk) disable iff (!chk_on) $onehot0(rd_valid_vec));

  for (genvar i = 0; i < NumPipes; i++) begin : g_pipe
    logic [1:0] rd_open;
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        rd_open <= '0;
      end else begin
        rd_open <= rd_open + 2'(pipe_rd_valid[i] && pipe_rd_ready[i]) - 2'(pipe_rsp_valid[i]);
      end
    end
    a_rd_stable :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      pipe_rd_valid[i] && !pipe_rd_ready[i] |=> pipe_rd_valid[i]);
    a_rsp_taken :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      pipe_rsp_valid[i] |-> (rd_open == 2'd1));
    a_rd_one_open :
    assert property (@(posedge core_clk) disable iff (!chk_on) rd_open <= 2'd1);
  end

  // Observed channels: one handshake per event. The previous cycle's payload is kept in
  // explicit flops (sampled-value functions inside a generate loop are not used here).
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic          meta_hold;
    logic          cmpl_hold;
    ebt_tx_meta_t  meta_prev;
    ebt_cmpl_req_t cmpl_prev;
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        meta_hold <= 1'b0;
        cmpl_hold <= 1'b0;
      end else begin
        meta_hold <= txdma_txoff_meta_valid[p] && !txdma_txoff_meta_ready[p];
        cmpl_hold <= txoff_cmpl_req_valid[p] && !txoff_cmpl_req_ready[p];
      end
    end
    always_ff @(posedge core_clk) begin
      meta_prev <= txdma_txoff_meta[p];
      cmpl_prev <= txoff_cmpl_req[p];
    end
    a_meta_stable :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      meta_hold |-> txdma_txoff_meta_valid[p] && (txdma_txoff_meta[p] == meta_prev));
    a_txcmpl_stable :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      cmpl_hold |-> txoff_cmpl_req_valid[p] && (txoff_cmpl_req[p] == cmpl_prev));
  end

  // RX drop events: an independent account of each event through the observe and range
  // stages. The range is taken from the table in the cycle after the handshake, as the unit
  // page states; the queue is the function's when it is a queue of the configuration and
  // lies at most rxq_count - 1 above rxq_base, counted around the end of the queue numbers.
  for (genvar d = 0; d < NumDropSrc; d++) begin : g_drop
    logic                         ev1_valid;
    logic                         ev1_scrub;  // its function's scrub request in its cycle
    ebt_rxbuf_drop_t              ev1;
    logic                         ev2_valid;
    logic                         ev2_scrub;
    logic                         ev2_qen;
    logic            [ QID_W-1:0] ev2_qid;
    logic            [FUNC_W-1:0] ev2_func;
    ebt_func_cfg_t                cfg1;
    logic            [   QID_W:0] above1;
    logic                         own1;
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        ev1_valid <= 1'b0;
        ev2_valid <= 1'b0;
      end else begin
        ev1_valid <= drop_in_valid[d] && (drop_in[d].cause != RXB_DROP_NO_DEST);
        ev2_valid <= ev1_valid;
      end
    end
    assign cfg1 = fm_all_func_cfg[ev1.func[ebt_cfg_pkg::idx_w(NumFunc)-1:0]];
    assign above1 = (ev1.qid >= cfg1.rxq_base) ?
                    (QID_W + 1)'(ev1.qid) - (QID_W + 1)'(cfg1.rxq_base) :
                    (QID_W + 1)'(ev1.qid) + (QID_W + 1)'(1 << QID_W) -
                    (QID_W + 1)'(cfg1.rxq_base);
    assign own1 = (int'(ev1.qid) < int'(Cfg.num_rxq)) && (above1 < cfg1.rxq_count);
    always_ff @(posedge core_clk) begin
      ev1       <= drop_in[d];
      ev1_scrub <= fm_all_flr_scrub_valid && (fm_all_flr_scrub_func == drop_in[d].func);
      ev2_scrub <= ev1_scrub;
      ev2_qen   <= own1 && (ev1.cause != RXB_DROP_REPLICA);
      ev2_qid   <= ev1.qid;
      ev2_func  <= ev1.func;
    end
    // Only the queue fields of the table and the event's function, queue and cause are used.
    logic unused_ev;
    assign unused_ev = ^{ev1, cfg1};
    a_drop_range :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      rxd_valid_s1[d] |-> ev2_valid && !ev2_scrub && (rxd_key_s1[d].func == ev2_func) &&
        (rxd_key_s1[d].qen == ev2_qen) && (!ev2_qen || (rxd_key_s1[d].qid == ev2_qid)));
    // rxbuf's events are all counted; rxdma's may be of an older incarnation (dropped).
    if (d < NumPorts + 2) begin : g_buf
      a_drop_kept :
      assert property (@(posedge core_clk) disable iff (!chk_on)
        ev2_valid && !ev2_scrub |-> rxd_valid_s1[d]);
    end
  end

  a_rxcmpl_stable :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    rxdma_cmpl_req_valid && !rxdma_cmpl_req_ready |=>
      rxdma_cmpl_req_valid && $stable(
    rxdma_cmpl_req
  ));

endmodule
