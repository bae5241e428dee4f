// ebt_rxclass_compact: ebt_rxclass in the Single-25G Compact configuration, for lint.
// Function: wrapper only; every port passes through.
// Latency:  as ebt_rxclass.
// Handshakes: as ebt_rxclass.
module ebt_rxclass_compact
  import ebt_pkg::*;
  import ebt_cfg_pkg::*;
  import ebt_rxclass_pkg::*;
#(
  localparam ebt_cfg_t    Cfg      = CFG_COMPACT,
  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned NumFunc  = Cfg.num_func
) (
  input  logic                                     core_clk,
  input  logic                                     core_rst_n,
  input  logic                                     rxparse_rxclass_hdr_valid[NumPorts],
  output logic                                     rxparse_rxclass_hdr_ready[NumPorts],
  input  ebt_rx_hdr_t                              rxparse_rxclass_hdr      [NumPorts],
  input  logic                                     regs_rxclass_req_valid,
  output logic                                     regs_rxclass_req_ready,
  input  ebt_reg_req_t                             regs_rxclass_req,
  output logic                                     rxclass_regs_rsp_valid,
  output ebt_reg_rsp_t                             rxclass_regs_rsp,
  input  ebt_func_cfg_t                            fm_all_func_cfg          [ NumFunc],
  output logic                                     rxclass_rxbuf_cls_valid  [NumPorts],
  input  logic                                     rxclass_rxbuf_cls_ready  [NumPorts],
  output ebt_rx_cls_t                              rxclass_rxbuf_cls        [NumPorts],
  output logic                      [   QID_W-1:0] rxclass_rxbuf_defq       [ NumFunc],
  output logic                                     rxclass_rxem_lk_valid    [NumPorts],
  output ebt_rxem_pkg::ebt_em_key_t                rxclass_rxem_lk_key      [NumPorts],
  input  logic                                     rxem_rxclass_res_valid   [NumPorts],
  input  logic                                     rxem_rxclass_res_hit     [NumPorts],
  input  ebt_rxem_pkg::ebt_em_act_t                rxem_rxclass_res_act     [NumPorts],
  output logic                                     rxclass_rxem_req_valid,
  output ebt_reg_req_t                             rxclass_rxem_req,
  input  logic                                     rxem_rxclass_rsp_valid,
  input  ebt_reg_rsp_t                             rxem_rxclass_rsp,
  input  logic                      [ NumFunc-1:0] rxem_rxclass_walk_busy,
  output logic                                     rxclass_hash_valid       [NumPorts],
  output logic                      [        63:0] rxclass_hash_map         [NumPorts],
  output logic                      [RSS_IN_W-1:0] rxclass_hash_in          [NumPorts],
  output logic                      [ NumFunc-1:0] rxclass_hash_bank,
  output ebt_rss_key_wr_t                          rxclass_hash_key_wr,
  output ebt_rss_ind_wr_t                          rxclass_hash_ind_wr,
  input  logic                      [        31:0] hash_rxclass_hash        [NumPorts],
  input  ebt_rss_ind_words_t                       hash_rxclass_ind         [NumPorts],
  output logic                      [ NumFunc-1:0] rxclass_fm_scrub_busy
);

  ebt_rxclass #(
    .Cfg(Cfg)
  ) u_rxclass (
    .core_clk                 (core_clk),
    .core_rst_n               (core_rst_n),
    .rxparse_rxclass_hdr_valid(rxparse_rxclass_hdr_valid),
    .rxparse_rxclass_hdr_ready(rxparse_rxclass_hdr_ready),
    .rxparse_rxclass_hdr      (rxparse_rxclass_hdr),
    .regs_rxclass_req_valid   (regs_rxclass_req_valid),
    .regs_rxclass_req_ready   (regs_rxclass_req_ready),
    .regs_rxclass_req         (regs_rxclass_req),
    .rxclass_regs_rsp_valid   (rxclass_regs_rsp_valid),
    .rxclass_regs_rsp         (rxclass_regs_rsp),
    .fm_all_func_cfg          (fm_all_func_cfg),
    .rxclass_rxbuf_cls_valid  (rxclass_rxbuf_cls_valid),
    .rxclass_rxbuf_cls_ready  (rxclass_rxbuf_cls_ready),
    .rxclass_rxbuf_cls        (rxclass_rxbuf_cls),
    .rxclass_rxbuf_defq       (rxclass_rxbuf_defq),
    .rxclass_rxem_lk_valid    (rxclass_rxem_lk_valid),
    .rxclass_rxem_lk_key      (rxclass_rxem_lk_key),
    .rxem_rxclass_res_valid   (rxem_rxclass_res_valid),
    .rxem_rxclass_res_hit     (rxem_rxclass_res_hit),
    .rxem_rxclass_res_act     (rxem_rxclass_res_act),
    .rxclass_rxem_req_valid   (rxclass_rxem_req_valid),
    .rxclass_rxem_req         (rxclass_rxem_req),
    .rxem_rxclass_rsp_valid   (rxem_rxclass_rsp_valid),
    .rxem_rxclass_rsp         (rxem_rxclass_rsp),
    .rxem_rxclass_walk_busy   (rxem_rxclass_walk_busy),
    .rxclass_hash_valid       (rxclass_hash_valid),
    .rxclass_hash_map         (rxclass_hash_map),
    .rxclass_hash_in          (rxclass_hash_in),
    .rxclass_hash_bank        (rxclass_hash_bank),
    .rxclass_hash_key_wr      (rxclass_hash_key_wr),
    .rxclass_hash_ind_wr      (rxclass_hash_ind_wr),
    .hash_rxclass_hash        (hash_rxclass_hash),
    .hash_rxclass_ind         (hash_rxclass_ind),
    .rxclass_fm_scrub_busy    (rxclass_fm_scrub_busy)
  );

endmodule
