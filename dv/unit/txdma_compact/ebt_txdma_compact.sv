// ebt_txdma_compact: ebt_txdma in the Single-25G Compact configuration, for lint only.
// Function: pass-through wrapper so that lint tools elaborate the unit with CFG_COMPACT.
// Latency:  none.
// Handshakes: those of ebt_txdma.
module ebt_txdma_compact
  import ebt_pkg::*;
#(
  localparam ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_COMPACT,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           DataW    = Cfg.data_w,
  localparam int unsigned           KeepW    = DataW / 8
) (
  input  logic                         core_clk,
  input  logic                         core_rst_n,
  // Jobs from txsched, per port
  input  logic                         txsched_txdma_job_valid    [NumPorts],
  output logic                         txsched_txdma_job_ready    [NumPorts],
  input  ebt_tx_job_t                  txsched_txdma_job          [NumPorts],
  // Queue configuration pushes from qm (no ready)
  input  logic                         qm_all_qcfg_valid,
  input  ebt_qcfg_t                    qm_all_qcfg,
  // Descriptor requests to dfetch
  output logic                         txdma_dfetch_desc_req_valid,
  input  logic                         txdma_dfetch_desc_req_ready,
  output ebt_tx_desc_req_t             txdma_dfetch_desc_req,
  // Descriptor responses from dfetch (no ready)
  input  logic                         dfetch_txdma_desc_rsp_valid,
  input  ebt_tx_desc_rsp_t             dfetch_txdma_desc_rsp,
  // AXI read client: address
  output logic                         txdma_axi_ar_valid,
  input  logic                         txdma_axi_ar_ready,
  output ebt_axi_req_t                 txdma_axi_ar,
  // AXI read client: data (no ready)
  input  logic                         axi_txdma_r_valid,
  input  logic             [DataW-1:0] axi_txdma_r_data,
  input  ebt_axi_rinfo_t               axi_txdma_r,
  // Job meta to txoff, per port
  output logic                         txdma_txoff_meta_valid     [NumPorts],
  input  logic                         txdma_txoff_meta_ready     [NumPorts],
  output ebt_tx_meta_t                 txdma_txoff_meta           [NumPorts],
  // Packet beats to txoff, per port
  output logic                         txdma_txoff_valid          [NumPorts],
  input  logic                         txdma_txoff_ready          [NumPorts],
  output logic             [DataW-1:0] txdma_txoff_data           [NumPorts],
  output logic             [KeepW-1:0] txdma_txoff_keep           [NumPorts],
  output logic                         txdma_txoff_last           [NumPorts],
  output logic                         txdma_txoff_err            [NumPorts],
  // Charges to txsched, per port (no ready)
  output logic                         txdma_txsched_charge_valid [NumPorts],
  output ebt_tx_charge_t               txdma_txsched_charge       [NumPorts],
  // Segmentation context freed by a queue operation, per port (pulse)
  output logic                         txdma_txsched_ctx_free     [NumPorts],
  // Queue error reports to qm
  output logic                         txdma_qm_qerr_valid,
  input  logic                         txdma_qm_qerr_ready,
  output ebt_qerr_t                    txdma_qm_qerr
);

  ebt_txdma #(
    .Cfg(Cfg)
  ) u_txdma (
    .core_clk                   (core_clk),
    .core_rst_n                 (core_rst_n),
    .txsched_txdma_job_valid    (txsched_txdma_job_valid),
    .txsched_txdma_job_ready    (txsched_txdma_job_ready),
    .txsched_txdma_job          (txsched_txdma_job),
    .qm_all_qcfg_valid          (qm_all_qcfg_valid),
    .qm_all_qcfg                (qm_all_qcfg),
    .txdma_dfetch_desc_req_valid(txdma_dfetch_desc_req_valid),
    .txdma_dfetch_desc_req_ready(txdma_dfetch_desc_req_ready),
    .txdma_dfetch_desc_req      (txdma_dfetch_desc_req),
    .dfetch_txdma_desc_rsp_valid(dfetch_txdma_desc_rsp_valid),
    .dfetch_txdma_desc_rsp      (dfetch_txdma_desc_rsp),
    .txdma_axi_ar_valid         (txdma_axi_ar_valid),
    .txdma_axi_ar_ready         (txdma_axi_ar_ready),
    .txdma_axi_ar               (txdma_axi_ar),
    .axi_txdma_r_valid          (axi_txdma_r_valid),
    .axi_txdma_r_data           (axi_txdma_r_data),
    .axi_txdma_r                (axi_txdma_r),
    .txdma_txoff_meta_valid     (txdma_txoff_meta_valid),
    .txdma_txoff_meta_ready     (txdma_txoff_meta_ready),
    .txdma_txoff_meta           (txdma_txoff_meta),
    .txdma_txoff_valid          (txdma_txoff_valid),
    .txdma_txoff_ready          (txdma_txoff_ready),
    .txdma_txoff_data           (txdma_txoff_data),
    .txdma_txoff_keep           (txdma_txoff_keep),
    .txdma_txoff_last           (txdma_txoff_last),
    .txdma_txoff_err            (txdma_txoff_err),
    .txdma_txsched_charge_valid (txdma_txsched_charge_valid),
    .txdma_txsched_charge       (txdma_txsched_charge),
    .txdma_txsched_ctx_free     (txdma_txsched_ctx_free),
    .txdma_qm_qerr_valid        (txdma_qm_qerr_valid),
    .txdma_qm_qerr_ready        (txdma_qm_qerr_ready),
    .txdma_qm_qerr              (txdma_qm_qerr)
  );

endmodule
