// ebt_stats_regs_c1: ebt_stats_regs in the Single-25G Compact configuration, as a top for the
// equivalence proof of a planted fault (dv/mutants/eqy/M06.eqy); not part of the design.
// Function: passes every port through to ebt_stats_regs with Cfg = CFG_COMPACT.
// Latency:  that of ebt_stats_regs. Handshakes: those of ebt_stats_regs.
module ebt_stats_regs_c1
  import ebt_pkg::*;
  import ebt_stats_pkg::*;
#(
  localparam ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_COMPACT,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           NumFunc  = Cfg.num_func,
  localparam int unsigned           WordW    = MAX_CNTS * CNT_W,
  localparam int unsigned           NumPipes = num_pipes(Cfg.num_ports)
) (
  input  logic                       clk,
  input  logic                       rst_n,
  // register bus
  input  logic                       regs_stats_req_valid,
  output logic                       regs_stats_req_ready,
  input  ebt_reg_req_t               regs_stats_req,
  output logic                       stats_regs_rsp_valid,
  output ebt_reg_rsp_t               stats_regs_rsp,
  // function table
  input  ebt_func_cfg_t              fm_all_func_cfg     [ NumFunc],
  // counter pipelines
  output logic                       pipe_rd_valid       [NumPipes],
  input  logic                       pipe_rd_ready       [NumPipes],
  output logic          [ QID_W-1:0] pipe_rd_qid,
  output logic          [FUNC_W-1:0] pipe_rd_func,
  input  logic                       pipe_rsp_valid      [NumPipes],
  input  logic          [ WordW-1:0] pipe_rsp_q          [NumPipes],
  input  logic          [ WordW-1:0] pipe_rsp_f          [NumPipes],
  // flop counters
  input  logic          [ CNT_W-1:0] port_drops          [NumPorts],
  input  logic          [LOST_W-1:0] lost_count
);

  ebt_stats_regs #(
    .Cfg(Cfg)
  ) u_regs (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_stats_req_valid(regs_stats_req_valid),
    .regs_stats_req_ready(regs_stats_req_ready),
    .regs_stats_req      (regs_stats_req),
    .stats_regs_rsp_valid(stats_regs_rsp_valid),
    .stats_regs_rsp      (stats_regs_rsp),
    .fm_all_func_cfg     (fm_all_func_cfg),
    .pipe_rd_valid       (pipe_rd_valid),
    .pipe_rd_ready       (pipe_rd_ready),
    .pipe_rd_qid         (pipe_rd_qid),
    .pipe_rd_func        (pipe_rd_func),
    .pipe_rsp_valid      (pipe_rsp_valid),
    .pipe_rsp_q          (pipe_rsp_q),
    .pipe_rsp_f          (pipe_rsp_f),
    .port_drops          (port_drops),
    .lost_count          (lost_count)
  );

endmodule
