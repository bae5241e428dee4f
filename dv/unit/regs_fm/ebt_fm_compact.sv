// ebt_fm_compact: ebt_fm in the Single-25G Compact configuration, for lint only.
// Function: wrapper with the same ports; Cfg = CFG_COMPACT. Latency and handshakes: ebt_fm.
module ebt_fm_compact
  import ebt_pkg::*;
  import ebt_regmap_pkg::*;
#(
  localparam ebt_cfg_pkg::ebt_cfg_t Cfg     = ebt_cfg_pkg::CFG_COMPACT,
  localparam int unsigned           NumFunc = Cfg.num_func,
  localparam int unsigned           OutstW  = ebt_pkg::AXI_ID_W + 1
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
  ebt_fm #(.Cfg(Cfg)) u_fm (.*);
endmodule
