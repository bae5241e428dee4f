// ebt_stats_chk: concurrent assertions of ebt_stats, bound to every instance.
// Function: register target answers exactly once per request, one request open at a time;
//           counter-pipeline read requests hold until taken, at most one pipeline asked at a
//           time, and a pipeline answers only a read it took; the observed channels hold
//           valid and payload until ready (the counts rely on one handshake per event).
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_stats_chk
  import ebt_pkg::*;
  import ebt_stats_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           NumPipes = num_pipes(Cfg.num_ports)
) (
  input logic          core_clk,
  input logic          core_rst_n,
  input logic          regs_stats_req_valid,
  input logic          regs_stats_req_ready,
  input logic          stats_regs_rsp_valid,
  input logic          pipe_rd_valid         [NumPipes],
  input logic          pipe_rd_ready         [NumPipes],
  input logic          pipe_rsp_valid        [NumPipes],
  input logic          txdma_txoff_meta_valid[NumPorts],
  input logic          txdma_txoff_meta_ready[NumPorts],
  input ebt_tx_meta_t  txdma_txoff_meta      [NumPorts],
  input logic          txoff_cmpl_req_valid  [NumPorts],
  input logic          txoff_cmpl_req_ready  [NumPorts],
  input ebt_cmpl_req_t txoff_cmpl_req        [NumPorts],
  input logic          rxdma_cmpl_req_valid,
  input logic          rxdma_cmpl_req_ready,
  input ebt_cmpl_req_t rxdma_cmpl_req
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

  a_rxcmpl_stable :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    rxdma_cmpl_req_valid && !rxdma_cmpl_req_ready |=>
      rxdma_cmpl_req_valid && $stable(
    rxdma_cmpl_req
  ));

endmodule
