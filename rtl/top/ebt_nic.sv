// ebt_nic: top level of the Ebbtide-NIC datapath; wiring only.
// Function: instantiates every unit for the configuration chosen by CfgSel (0: Dual-100G
//           Server, 1: Single-25G Compact) and connects the channels by name, as specified
//           in the interface pages: AXI4 manager (DMA and MSI), AXI4-Lite subordinate
//           (registers), and per Ethernet port an AXI4-Stream pair to the MAC.
// Latency:  see the units; the budgets are in the architecture page.
// Handshakes: AXI4, AXI4-Lite and AXI4-Stream on the boundary; valid/ready inside.
// Clocks:   core_clk for everything but the MAC side of each port, which runs on
//           port_clk[p]; frames cross in the port unit's asynchronous FIFOs.
module ebt_nic
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
#(
  parameter int unsigned CfgSel = 0,
  localparam ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(CfgSel)),
  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned NumFunc = Cfg.num_func,
  localparam int unsigned DataW = Cfg.data_w,
  localparam int unsigned StrbW = DataW / 8,
  localparam int unsigned RegAddrW = ebt_cfg_pkg::reg_addr_w(Cfg.num_func)
) (
  // core clock and reset
  input  logic                              core_clk,
  input  logic                              core_rst_n,
  // Ethernet port clocks and resets
  input  logic [   NumPorts-1:0]            port_clk,
  input  logic [   NumPorts-1:0]            port_rst_n,
  // AXI4 manager: write address
  output logic                              m_axi_awvalid,
  input  logic                              m_axi_awready,
  output logic [   AXI_ID_W-1:0]            m_axi_awid,
  output logic [     ADDR_W-1:0]            m_axi_awaddr,
  output logic [  AXI_LEN_W-1:0]            m_axi_awlen,
  output logic [            2:0]            m_axi_awsize,
  output logic [            1:0]            m_axi_awburst,
  output logic [            3:0]            m_axi_awcache,
  output logic [            2:0]            m_axi_awprot,
  output logic [STREAM_ID_W-1:0]            m_axi_awuser,
  // AXI4 manager: write data
  output logic                              m_axi_wvalid,
  input  logic                              m_axi_wready,
  output logic [      DataW-1:0]            m_axi_wdata,
  output logic [      StrbW-1:0]            m_axi_wstrb,
  output logic                              m_axi_wlast,
  // AXI4 manager: write response
  input  logic                              m_axi_bvalid,
  output logic                              m_axi_bready,
  input  logic [   AXI_ID_W-1:0]            m_axi_bid,
  input  logic [            1:0]            m_axi_bresp,
  // AXI4 manager: read address
  output logic                              m_axi_arvalid,
  input  logic                              m_axi_arready,
  output logic [   AXI_ID_W-1:0]            m_axi_arid,
  output logic [     ADDR_W-1:0]            m_axi_araddr,
  output logic [  AXI_LEN_W-1:0]            m_axi_arlen,
  output logic [            2:0]            m_axi_arsize,
  output logic [            1:0]            m_axi_arburst,
  output logic [            3:0]            m_axi_arcache,
  output logic [            2:0]            m_axi_arprot,
  output logic [STREAM_ID_W-1:0]            m_axi_aruser,
  // AXI4 manager: read data
  input  logic                              m_axi_rvalid,
  output logic                              m_axi_rready,
  input  logic [   AXI_ID_W-1:0]            m_axi_rid,
  input  logic [      DataW-1:0]            m_axi_rdata,
  input  logic [            1:0]            m_axi_rresp,
  input  logic                              m_axi_rlast,
  // AXI4-Lite subordinate: registers
  input  logic                              s_axil_awvalid,
  output logic                              s_axil_awready,
  input  logic [   RegAddrW-1:0]            s_axil_awaddr,
  input  logic [            2:0]            s_axil_awprot,
  input  logic                              s_axil_wvalid,
  output logic                              s_axil_wready,
  input  logic [           31:0]            s_axil_wdata,
  input  logic [            3:0]            s_axil_wstrb,
  output logic                              s_axil_bvalid,
  input  logic                              s_axil_bready,
  output logic [            1:0]            s_axil_bresp,
  input  logic                              s_axil_arvalid,
  output logic                              s_axil_arready,
  input  logic [   RegAddrW-1:0]            s_axil_araddr,
  input  logic [            2:0]            s_axil_arprot,
  output logic                              s_axil_rvalid,
  input  logic                              s_axil_rready,
  output logic [           31:0]            s_axil_rdata,
  output logic [            1:0]            s_axil_rresp,
  // MAC TX streams, port_clk[p]
  output logic [   NumPorts-1:0]            mac_tx_tvalid,
  input  logic [   NumPorts-1:0]            mac_tx_tready,
  output logic [   NumPorts-1:0][DataW-1:0] mac_tx_tdata,
  output logic [   NumPorts-1:0][StrbW-1:0] mac_tx_tkeep,
  output logic [   NumPorts-1:0]            mac_tx_tlast,
  output logic [   NumPorts-1:0]            mac_tx_tuser,
  // MAC RX streams, port_clk[p], no tready
  input  logic [   NumPorts-1:0]            mac_rx_tvalid,
  input  logic [   NumPorts-1:0][DataW-1:0] mac_rx_tdata,
  input  logic [   NumPorts-1:0][StrbW-1:0] mac_rx_tkeep,
  input  logic [   NumPorts-1:0]            mac_rx_tlast,
  input  logic [   NumPorts-1:0]            mac_rx_tuser
);

  if (!ebt_cfg_pkg::cfg_ok(Cfg)) begin : g_bad_cfg
    $error("ebt_nic: inconsistent configuration");
  end
  if (CfgSel > 1) begin : g_bad_sel
    $error("ebt_nic: CfgSel must be 0 (Dual-100G Server) or 1 (Single-25G Compact)");
  end

  localparam int unsigned OutstW = AXI_ID_W + 1;  // per-function AXI counts
  localparam int unsigned RowW = RXB_ROW_BEATS * DataW;  // RX buffer row (one cell)
  localparam int unsigned NumDrop = NumPorts + 2;  // RX buffer drop event sources


  // --------------------------------------------------------------------------------------
  // reset synchronizer of the core domain (each port syncs its own resets)
  // --------------------------------------------------------------------------------------
  logic core_rst_n_sync;

  ebt_rst_sync #(
    .Stages(2)
  ) u_core_rst_sync (
    .clk        (core_clk),
    .rst_async_n(core_rst_n),
    .rst_sync_n (core_rst_n_sync)
  );

  // One bit per function (function-level reset state between fm and the units).
  typedef logic [NumFunc-1:0] fn_bits_t;
  // Exact-match lookup key and action (rxclass <-> rxem).
  typedef ebt_rxem_pkg::ebt_em_key_t em_key_t;
  typedef ebt_rxem_pkg::ebt_em_act_t em_act_t;
  // RSS hash unit (rxclass <-> rxclass_hash): Toeplitz input, copy writes, indirection words.
  typedef logic [ebt_rxclass_pkg::RSS_IN_W-1:0] rss_in_t;
  typedef ebt_rxclass_pkg::ebt_rss_key_wr_t rss_key_wr_t;
  typedef ebt_rxclass_pkg::ebt_rss_ind_wr_t rss_ind_wr_t;
  typedef ebt_rxclass_pkg::ebt_rss_ind_words_t rss_ind_t;

  // --------------------------------------------------------------------------------------
  // channels between units (names as in the interface pages)
  // --------------------------------------------------------------------------------------
  logic                          regs_qm_req_valid;
  logic                          regs_qm_req_ready;
  ebt_reg_req_t                  regs_qm_req;
  logic                          qm_regs_rsp_valid;
  ebt_reg_rsp_t                  qm_regs_rsp;
  logic                          regs_fm_req_valid;
  logic                          regs_fm_req_ready;
  ebt_reg_req_t                  regs_fm_req;
  logic                          fm_regs_rsp_valid;
  ebt_reg_rsp_t                  fm_regs_rsp;
  logic                          regs_cmpl_req_valid;
  logic                          regs_cmpl_req_ready;
  ebt_reg_req_t                  regs_cmpl_req;
  logic                          cmpl_regs_rsp_valid;
  ebt_reg_rsp_t                  cmpl_regs_rsp;
  logic                          regs_rxclass_req_valid;
  logic                          regs_rxclass_req_ready;
  ebt_reg_req_t                  regs_rxclass_req;
  logic                          rxclass_regs_rsp_valid;
  ebt_reg_rsp_t                  rxclass_regs_rsp;
  logic                          regs_rxbuf_req_valid;
  logic                          regs_rxbuf_req_ready;
  ebt_reg_req_t                  regs_rxbuf_req;
  logic                          rxbuf_regs_rsp_valid;
  ebt_reg_rsp_t                  rxbuf_regs_rsp;
  logic                          regs_stats_req_valid;
  logic                          regs_stats_req_ready;
  ebt_reg_req_t                  regs_stats_req;
  logic                          stats_regs_rsp_valid;
  ebt_reg_rsp_t                  stats_regs_rsp;
  logic                          regs_sav_req_valid;
  logic                          regs_sav_req_ready;
  ebt_reg_req_t                  regs_sav_req;
  logic                          sav_regs_rsp_valid;
  ebt_reg_rsp_t                  sav_regs_rsp;
  logic                          regs_txsched_req_valid      [NumPorts];
  logic                          regs_txsched_req_ready      [NumPorts];
  ebt_reg_req_t                  regs_txsched_req            [NumPorts];
  logic                          txsched_regs_rsp_valid      [NumPorts];
  ebt_reg_rsp_t                  txsched_regs_rsp            [NumPorts];
  ebt_func_cfg_t                 fm_all_func_cfg             [ NumFunc];
  logic                          qm_fm_fn_err_valid;
  logic                          qm_fm_fn_err_ready;
  ebt_fn_err_t                   qm_fm_fn_err;
  logic                          fm_cmpl_fn_msi_valid;
  logic                          fm_cmpl_fn_msi_ready;
  ebt_fn_msi_t                   fm_cmpl_fn_msi;
  logic                          cmpl_fm_msi_err_valid;
  logic             [FUNC_W-1:0] cmpl_fm_msi_err_func;
  logic             [OutstW-1:0] axi_fm_rd_outst             [ NumFunc];
  logic             [OutstW-1:0] axi_fm_wr_outst             [ NumFunc];
  logic                          fm_qm_flr_valid;
  logic                          fm_qm_flr_ready;
  logic             [FUNC_W-1:0] fm_qm_flr_func;
  logic                          qm_fm_flr_done;
  logic                          rxbuf_fm_idle               [ NumFunc];
  logic                          fm_all_flr_scrub_valid;
  logic             [FUNC_W-1:0] fm_all_flr_scrub_func;
  logic                          cmpl_fm_scrub_done;
  logic                          stats_fm_scrub_done;
  logic                          qm_all_qcfg_valid;
  ebt_qcfg_t                     qm_all_qcfg;
  logic                          qm_dfetch_fetch_valid;
  logic                          qm_dfetch_fetch_ready;
  ebt_fetch_req_t                qm_dfetch_fetch;
  logic                          qm_cmpl_cqdb_valid;
  logic                          qm_cmpl_cqdb_ready;
  ebt_cq_db_t                    qm_cmpl_cqdb;
  logic                          dfetch_qm_qack_valid;
  ebt_qack_t                     dfetch_qm_qack;
  logic                          txsched_qm_qack_valid       [NumPorts];
  fn_bits_t                      txdma_fm_tx_busy;
  fn_bits_t                      fm_txdma_flr_walked;
  fn_bits_t                      rxclass_fm_scrub_busy;
  logic                          fm_all_flr_scrub_tmo;
  logic             [FUNC_W-1:0] cmpl_fm_scrub_done_func;
  ebt_qack_t                     txsched_qm_qack             [NumPorts];
  logic                          rxdma_qm_qack_valid;
  ebt_qack_t                     rxdma_qm_qack;
  logic                          qm_cmpl_drain_valid;
  logic                          qm_cmpl_drain_ready;
  ebt_qack_t                     qm_cmpl_drain;
  logic                          cmpl_qm_qack_valid;
  ebt_qack_t                     cmpl_qm_qack;
  logic                          dfetch_qm_qerr_valid;
  logic                          dfetch_qm_qerr_ready;
  ebt_qerr_t                     dfetch_qm_qerr;
  logic                          txdma_qm_qerr_valid;
  logic                          txdma_qm_qerr_ready;
  ebt_qerr_t                     txdma_qm_qerr;
  logic                          rxdma_qm_qerr_valid;
  logic                          rxdma_qm_qerr_ready;
  ebt_qerr_t                     rxdma_qm_qerr;
  logic                          cmpl_qm_qerr_valid;
  logic                          cmpl_qm_qerr_ready;
  ebt_qerr_t                     cmpl_qm_qerr;
  logic                          dfetch_axi_ar_valid;
  logic                          dfetch_axi_ar_ready;
  ebt_axi_req_t                  dfetch_axi_ar;
  logic                          axi_dfetch_r_valid;
  logic             [ DataW-1:0] axi_dfetch_r_data;
  ebt_axi_rinfo_t                axi_dfetch_r;
  logic                          dfetch_txsched_avail_valid  [NumPorts];
  logic                          dfetch_txsched_avail_ready  [NumPorts];
  ebt_tx_avail_t                 dfetch_txsched_avail        [NumPorts];
  logic                          txdma_dfetch_desc_req_valid;
  logic                          txdma_dfetch_desc_req_ready;
  ebt_tx_desc_req_t              txdma_dfetch_desc_req;
  logic                          dfetch_txdma_desc_rsp_valid;
  ebt_tx_desc_rsp_t              dfetch_txdma_desc_rsp;
  logic                          dfetch_rxdma_avail_valid;
  logic                          dfetch_rxdma_avail_ready;
  ebt_rx_avail_t                 dfetch_rxdma_avail;
  logic                          rxdma_dfetch_desc_req_valid;
  logic                          rxdma_dfetch_desc_req_ready;
  ebt_rx_desc_req_t              rxdma_dfetch_desc_req;
  logic                          dfetch_rxdma_desc_rsp_valid;
  ebt_rx_desc_rsp_t              dfetch_rxdma_desc_rsp;
  logic                          txdma_txsched_charge_valid  [NumPorts];
  ebt_tx_charge_t                txdma_txsched_charge        [NumPorts];
  logic                          txdma_txsched_ctx_free      [NumPorts];
  logic                          txoff_txsched_credit        [NumPorts];
  logic                          txsched_txdma_job_valid     [NumPorts];
  logic                          txsched_txdma_job_ready     [NumPorts];
  ebt_tx_job_t                   txsched_txdma_job           [NumPorts];
  logic                          txdma_axi_ar_valid;
  logic                          txdma_axi_ar_ready;
  ebt_axi_req_t                  txdma_axi_ar;
  logic                          axi_txdma_r_valid;
  logic             [ DataW-1:0] axi_txdma_r_data;
  ebt_axi_rinfo_t                axi_txdma_r;
  logic                          txdma_txoff_meta_valid      [NumPorts];
  logic                          txdma_txoff_meta_ready      [NumPorts];
  ebt_tx_meta_t                  txdma_txoff_meta            [NumPorts];
  logic                          txdma_txoff_valid           [NumPorts];
  logic                          txdma_txoff_ready           [NumPorts];
  logic             [ DataW-1:0] txdma_txoff_data            [NumPorts];
  logic             [ StrbW-1:0] txdma_txoff_keep            [NumPorts];
  logic                          txdma_txoff_last            [NumPorts];
  logic                          txdma_txoff_err             [NumPorts];
  logic                          txdma_txoff_flush           [NumPorts];
  logic                          txoff_txdma_fail_valid      [NumPorts];
  ebt_tx_seg_fail_t              txoff_txdma_fail            [NumPorts];
  logic                          txoff_port_valid            [NumPorts];
  logic                          txoff_port_ready            [NumPorts];
  logic             [ DataW-1:0] txoff_port_data             [NumPorts];
  logic             [ StrbW-1:0] txoff_port_keep             [NumPorts];
  logic                          txoff_port_last             [NumPorts];
  logic                          txoff_cmpl_req_valid        [NumPorts];
  logic                          txoff_cmpl_req_ready        [NumPorts];
  ebt_cmpl_req_t                 txoff_cmpl_req              [NumPorts];
  logic                          txoff_sav_req_valid         [NumPorts];
  logic             [FUNC_W-1:0] txoff_sav_req_func          [NumPorts];
  ebt_sav_entry_t                sav_txoff_rsp               [NumPorts];
  logic                          port_rxparse_valid          [NumPorts];
  logic                          port_rxparse_ready          [NumPorts];
  logic             [ DataW-1:0] port_rxparse_data           [NumPorts];
  logic             [ StrbW-1:0] port_rxparse_keep           [NumPorts];
  logic                          port_rxparse_last           [NumPorts];
  logic                          port_rxparse_err            [NumPorts];
  logic                          port_stats_rx_drop          [NumPorts];
  logic                          rxparse_rxclass_hdr_valid   [NumPorts];
  logic                          rxparse_rxclass_hdr_ready   [NumPorts];
  ebt_rx_hdr_t                   rxparse_rxclass_hdr         [NumPorts];
  logic                          rxparse_rxbuf_valid         [NumPorts];
  logic                          rxparse_rxbuf_ready         [NumPorts];
  logic             [ DataW-1:0] rxparse_rxbuf_data          [NumPorts];
  logic             [ StrbW-1:0] rxparse_rxbuf_keep          [NumPorts];
  logic                          rxparse_rxbuf_last          [NumPorts];
  logic                          rxparse_rxbuf_status_valid  [NumPorts];
  logic                          rxparse_rxbuf_status_ready  [NumPorts];
  ebt_rx_status_t                rxparse_rxbuf_status        [NumPorts];
  logic                          rxclass_rxbuf_cls_valid     [NumPorts];
  logic                          rxclass_rxbuf_cls_ready     [NumPorts];
  ebt_rx_cls_t                   rxclass_rxbuf_cls           [NumPorts];
  logic             [ QID_W-1:0] rxclass_rxbuf_defq          [ NumFunc];
  logic                          rxclass_rxem_lk_valid       [NumPorts];
  em_key_t                       rxclass_rxem_lk_key         [NumPorts];
  logic                          rxem_rxclass_res_valid      [NumPorts];
  logic                          rxem_rxclass_res_hit        [NumPorts];
  em_act_t                       rxem_rxclass_res_act        [NumPorts];
  logic                          rxclass_rxem_req_valid;
  ebt_reg_req_t                  rxclass_rxem_req;
  logic                          rxem_rxclass_rsp_valid;
  ebt_reg_rsp_t                  rxem_rxclass_rsp;
  fn_bits_t                      rxem_rxclass_walk_busy;
  logic                          rxclass_hash_valid          [NumPorts];
  logic             [      63:0] rxclass_hash_map            [NumPorts];
  rss_in_t                       rxclass_hash_in             [NumPorts];
  fn_bits_t                      rxclass_hash_bank;
  rss_key_wr_t                   rxclass_hash_key_wr;
  rss_ind_wr_t                   rxclass_hash_ind_wr;
  logic             [      31:0] hash_rxclass_hash           [NumPorts];
  rss_ind_t                      hash_rxclass_ind            [NumPorts];
  logic                          rxbuf_rxdma_qev_valid;
  logic                          rxbuf_rxdma_qev_ready;
  ebt_rxbuf_qev_t                rxbuf_rxdma_qev;
  logic                          rxdma_rxbuf_deq_valid;
  logic                          rxdma_rxbuf_deq_ready;
  ebt_rxbuf_deq_t                rxdma_rxbuf_deq;
  logic                          rxbuf_rxdma_frm_valid;
  ebt_rxbuf_frm_t                rxbuf_rxdma_frm;
  logic                          rxbuf_rxdma_row_valid;
  ebt_rxbuf_row_t                rxbuf_rxdma_row;
  logic             [  RowW-1:0] rxbuf_rxdma_row_data;
  logic                          rxdma_rxbuf_row_credit;
  logic                          rxdma_rxbuf_rel_valid;
  ebt_rxbuf_rel_t                rxdma_rxbuf_rel;
  logic                          rxbuf_stats_drop_valid      [ NumDrop];
  ebt_rxbuf_drop_t               rxbuf_stats_drop            [ NumDrop];
  logic                          rxdma_stats_drop_valid;
  ebt_rxbuf_drop_t               rxdma_stats_drop;
  logic                          rxdma_stats_drop_gen;
  logic                          stats_rxdma_func_gen        [ NumFunc];
  logic                          rxdma_axi_aw_valid;
  logic                          rxdma_axi_aw_ready;
  ebt_axi_req_t                  rxdma_axi_aw;
  logic                          rxdma_axi_w_valid;
  logic                          rxdma_axi_w_ready;
  logic             [ DataW-1:0] rxdma_axi_w_data;
  logic             [ StrbW-1:0] rxdma_axi_w_strb;
  logic                          rxdma_axi_w_last;
  logic                          axi_rxdma_b_valid;
  ebt_axi_binfo_t                axi_rxdma_b;
  logic                          rxdma_cmpl_req_valid;
  logic                          rxdma_cmpl_req_ready;
  ebt_cmpl_req_t                 rxdma_cmpl_req;
  logic                          cmpl_axi_aw_valid;
  logic                          cmpl_axi_aw_ready;
  ebt_axi_req_t                  cmpl_axi_aw;
  logic                          cmpl_axi_w_valid;
  logic                          cmpl_axi_w_ready;
  logic             [ DataW-1:0] cmpl_axi_w_data;
  logic             [ StrbW-1:0] cmpl_axi_w_strb;
  logic                          cmpl_axi_w_last;
  logic                          axi_cmpl_b_valid;
  ebt_axi_binfo_t                axi_cmpl_b;

  // --------------------------------------------------------------------------------------
  // registers
  // --------------------------------------------------------------------------------------
  ebt_regs #(
    .Cfg(Cfg)
  ) u_regs (
    .core_clk              (core_clk),
    .core_rst_n            (core_rst_n_sync),
    .s_axil_awvalid        (s_axil_awvalid),
    .s_axil_awready        (s_axil_awready),
    .s_axil_awaddr         (s_axil_awaddr),
    .s_axil_awprot         (s_axil_awprot),
    .s_axil_wvalid         (s_axil_wvalid),
    .s_axil_wready         (s_axil_wready),
    .s_axil_wdata          (s_axil_wdata),
    .s_axil_wstrb          (s_axil_wstrb),
    .s_axil_bvalid         (s_axil_bvalid),
    .s_axil_bready         (s_axil_bready),
    .s_axil_bresp          (s_axil_bresp),
    .s_axil_arvalid        (s_axil_arvalid),
    .s_axil_arready        (s_axil_arready),
    .s_axil_araddr         (s_axil_araddr),
    .s_axil_arprot         (s_axil_arprot),
    .s_axil_rvalid         (s_axil_rvalid),
    .s_axil_rready         (s_axil_rready),
    .s_axil_rdata          (s_axil_rdata),
    .s_axil_rresp          (s_axil_rresp),
    .regs_qm_req_valid     (regs_qm_req_valid),
    .regs_qm_req_ready     (regs_qm_req_ready),
    .regs_qm_req           (regs_qm_req),
    .qm_regs_rsp_valid     (qm_regs_rsp_valid),
    .qm_regs_rsp           (qm_regs_rsp),
    .regs_fm_req_valid     (regs_fm_req_valid),
    .regs_fm_req_ready     (regs_fm_req_ready),
    .regs_fm_req           (regs_fm_req),
    .fm_regs_rsp_valid     (fm_regs_rsp_valid),
    .fm_regs_rsp           (fm_regs_rsp),
    .regs_cmpl_req_valid   (regs_cmpl_req_valid),
    .regs_cmpl_req_ready   (regs_cmpl_req_ready),
    .regs_cmpl_req         (regs_cmpl_req),
    .cmpl_regs_rsp_valid   (cmpl_regs_rsp_valid),
    .cmpl_regs_rsp         (cmpl_regs_rsp),
    .regs_rxclass_req_valid(regs_rxclass_req_valid),
    .regs_rxclass_req_ready(regs_rxclass_req_ready),
    .regs_rxclass_req      (regs_rxclass_req),
    .rxclass_regs_rsp_valid(rxclass_regs_rsp_valid),
    .rxclass_regs_rsp      (rxclass_regs_rsp),
    .regs_rxbuf_req_valid  (regs_rxbuf_req_valid),
    .regs_rxbuf_req_ready  (regs_rxbuf_req_ready),
    .regs_rxbuf_req        (regs_rxbuf_req),
    .rxbuf_regs_rsp_valid  (rxbuf_regs_rsp_valid),
    .rxbuf_regs_rsp        (rxbuf_regs_rsp),
    .regs_stats_req_valid  (regs_stats_req_valid),
    .regs_stats_req_ready  (regs_stats_req_ready),
    .regs_stats_req        (regs_stats_req),
    .stats_regs_rsp_valid  (stats_regs_rsp_valid),
    .stats_regs_rsp        (stats_regs_rsp),
    .regs_sav_req_valid    (regs_sav_req_valid),
    .regs_sav_req_ready    (regs_sav_req_ready),
    .regs_sav_req          (regs_sav_req),
    .sav_regs_rsp_valid    (sav_regs_rsp_valid),
    .sav_regs_rsp          (sav_regs_rsp),
    .regs_txsched_req_valid(regs_txsched_req_valid),
    .regs_txsched_req_ready(regs_txsched_req_ready),
    .regs_txsched_req      (regs_txsched_req),
    .txsched_regs_rsp_valid(txsched_regs_rsp_valid),
    .txsched_regs_rsp      (txsched_regs_rsp)
  );

  // --------------------------------------------------------------------------------------
  // function manager
  // --------------------------------------------------------------------------------------
  ebt_fm #(
    .Cfg(Cfg)
  ) u_fm (
    .core_clk               (core_clk),
    .core_rst_n             (core_rst_n_sync),
    .regs_fm_req_valid      (regs_fm_req_valid),
    .regs_fm_req_ready      (regs_fm_req_ready),
    .regs_fm_req            (regs_fm_req),
    .fm_regs_rsp_valid      (fm_regs_rsp_valid),
    .fm_regs_rsp            (fm_regs_rsp),
    .fm_all_func_cfg        (fm_all_func_cfg),
    .qm_fm_fn_err_valid     (qm_fm_fn_err_valid),
    .qm_fm_fn_err_ready     (qm_fm_fn_err_ready),
    .qm_fm_fn_err           (qm_fm_fn_err),
    .fm_cmpl_fn_msi_valid   (fm_cmpl_fn_msi_valid),
    .fm_cmpl_fn_msi_ready   (fm_cmpl_fn_msi_ready),
    .fm_cmpl_fn_msi         (fm_cmpl_fn_msi),
    .cmpl_fm_msi_err_valid  (cmpl_fm_msi_err_valid),
    .cmpl_fm_msi_err_func   (cmpl_fm_msi_err_func),
    .fm_qm_flr_valid        (fm_qm_flr_valid),
    .fm_qm_flr_ready        (fm_qm_flr_ready),
    .fm_qm_flr_func         (fm_qm_flr_func),
    .qm_fm_flr_done         (qm_fm_flr_done),
    .axi_fm_rd_outst        (axi_fm_rd_outst),
    .axi_fm_wr_outst        (axi_fm_wr_outst),
    .rxbuf_fm_idle          (rxbuf_fm_idle),
    .txdma_fm_tx_busy       (txdma_fm_tx_busy),
    .fm_txdma_flr_walked    (fm_txdma_flr_walked),
    .rxclass_fm_scrub_busy  (rxclass_fm_scrub_busy),
    .fm_all_flr_scrub_valid (fm_all_flr_scrub_valid),
    .fm_all_flr_scrub_func  (fm_all_flr_scrub_func),
    .fm_all_flr_scrub_tmo   (fm_all_flr_scrub_tmo),
    .cmpl_fm_scrub_done     (cmpl_fm_scrub_done),
    .cmpl_fm_scrub_done_func(cmpl_fm_scrub_done_func),
    .stats_fm_scrub_done    (stats_fm_scrub_done)
  );

  // --------------------------------------------------------------------------------------
  // queue manager
  // --------------------------------------------------------------------------------------
  ebt_qm #(
    .Cfg(Cfg)
  ) u_qm (
    .core_clk             (core_clk),
    .core_rst_n           (core_rst_n_sync),
    .regs_qm_req_valid    (regs_qm_req_valid),
    .regs_qm_req_ready    (regs_qm_req_ready),
    .regs_qm_req          (regs_qm_req),
    .qm_regs_rsp_valid    (qm_regs_rsp_valid),
    .qm_regs_rsp          (qm_regs_rsp),
    .fm_all_func_cfg      (fm_all_func_cfg),
    .qm_all_qcfg_valid    (qm_all_qcfg_valid),
    .qm_all_qcfg          (qm_all_qcfg),
    .qm_dfetch_fetch_valid(qm_dfetch_fetch_valid),
    .qm_dfetch_fetch_ready(qm_dfetch_fetch_ready),
    .qm_dfetch_fetch      (qm_dfetch_fetch),
    .qm_cmpl_cqdb_valid   (qm_cmpl_cqdb_valid),
    .qm_cmpl_cqdb_ready   (qm_cmpl_cqdb_ready),
    .qm_cmpl_cqdb         (qm_cmpl_cqdb),
    .dfetch_qm_qack_valid (dfetch_qm_qack_valid),
    .dfetch_qm_qack       (dfetch_qm_qack),
    .txsched_qm_qack_valid(txsched_qm_qack_valid),
    .txsched_qm_qack      (txsched_qm_qack),
    .rxdma_qm_qack_valid  (rxdma_qm_qack_valid),
    .rxdma_qm_qack        (rxdma_qm_qack),
    .qm_cmpl_drain_valid  (qm_cmpl_drain_valid),
    .qm_cmpl_drain_ready  (qm_cmpl_drain_ready),
    .qm_cmpl_drain        (qm_cmpl_drain),
    .cmpl_qm_qack_valid   (cmpl_qm_qack_valid),
    .cmpl_qm_qack         (cmpl_qm_qack),
    .dfetch_qm_qerr_valid (dfetch_qm_qerr_valid),
    .dfetch_qm_qerr_ready (dfetch_qm_qerr_ready),
    .dfetch_qm_qerr       (dfetch_qm_qerr),
    .txdma_qm_qerr_valid  (txdma_qm_qerr_valid),
    .txdma_qm_qerr_ready  (txdma_qm_qerr_ready),
    .txdma_qm_qerr        (txdma_qm_qerr),
    .rxdma_qm_qerr_valid  (rxdma_qm_qerr_valid),
    .rxdma_qm_qerr_ready  (rxdma_qm_qerr_ready),
    .rxdma_qm_qerr        (rxdma_qm_qerr),
    .cmpl_qm_qerr_valid   (cmpl_qm_qerr_valid),
    .cmpl_qm_qerr_ready   (cmpl_qm_qerr_ready),
    .cmpl_qm_qerr         (cmpl_qm_qerr),
    .qm_fm_fn_err_valid   (qm_fm_fn_err_valid),
    .qm_fm_fn_err_ready   (qm_fm_fn_err_ready),
    .qm_fm_fn_err         (qm_fm_fn_err),
    .fm_qm_flr_valid      (fm_qm_flr_valid),
    .fm_qm_flr_ready      (fm_qm_flr_ready),
    .fm_qm_flr_func       (fm_qm_flr_func),
    .qm_fm_flr_done       (qm_fm_flr_done)
  );

  // --------------------------------------------------------------------------------------
  // descriptor fetcher
  // --------------------------------------------------------------------------------------
  ebt_dfetch #(
    .Cfg(Cfg)
  ) u_dfetch (
    .core_clk                   (core_clk),
    .core_rst_n                 (core_rst_n_sync),
    .qm_all_qcfg_valid          (qm_all_qcfg_valid),
    .qm_all_qcfg                (qm_all_qcfg),
    .qm_dfetch_fetch_valid      (qm_dfetch_fetch_valid),
    .qm_dfetch_fetch_ready      (qm_dfetch_fetch_ready),
    .qm_dfetch_fetch            (qm_dfetch_fetch),
    .dfetch_axi_ar_valid        (dfetch_axi_ar_valid),
    .dfetch_axi_ar_ready        (dfetch_axi_ar_ready),
    .dfetch_axi_ar              (dfetch_axi_ar),
    .axi_dfetch_r_valid         (axi_dfetch_r_valid),
    .axi_dfetch_r_data          (axi_dfetch_r_data),
    .axi_dfetch_r               (axi_dfetch_r),
    .dfetch_txsched_avail_valid (dfetch_txsched_avail_valid),
    .dfetch_txsched_avail_ready (dfetch_txsched_avail_ready),
    .dfetch_txsched_avail       (dfetch_txsched_avail),
    .txdma_dfetch_desc_req_valid(txdma_dfetch_desc_req_valid),
    .txdma_dfetch_desc_req_ready(txdma_dfetch_desc_req_ready),
    .txdma_dfetch_desc_req      (txdma_dfetch_desc_req),
    .dfetch_txdma_desc_rsp_valid(dfetch_txdma_desc_rsp_valid),
    .dfetch_txdma_desc_rsp      (dfetch_txdma_desc_rsp),
    .dfetch_rxdma_avail_valid   (dfetch_rxdma_avail_valid),
    .dfetch_rxdma_avail_ready   (dfetch_rxdma_avail_ready),
    .dfetch_rxdma_avail         (dfetch_rxdma_avail),
    .rxdma_dfetch_desc_req_valid(rxdma_dfetch_desc_req_valid),
    .rxdma_dfetch_desc_req_ready(rxdma_dfetch_desc_req_ready),
    .rxdma_dfetch_desc_req      (rxdma_dfetch_desc_req),
    .dfetch_rxdma_desc_rsp_valid(dfetch_rxdma_desc_rsp_valid),
    .dfetch_rxdma_desc_rsp      (dfetch_rxdma_desc_rsp),
    .dfetch_qm_qerr_valid       (dfetch_qm_qerr_valid),
    .dfetch_qm_qerr_ready       (dfetch_qm_qerr_ready),
    .dfetch_qm_qerr             (dfetch_qm_qerr),
    .dfetch_qm_qack_valid       (dfetch_qm_qack_valid),
    .dfetch_qm_qack             (dfetch_qm_qack)
  );

  // --------------------------------------------------------------------------------------
  // per-port units: scheduler, offload, port FIFOs, parser
  // --------------------------------------------------------------------------------------
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    ebt_txsched #(
      .Cfg (Cfg),
      .Port(p)
    ) u_txsched (
      .core_clk                  (core_clk),
      .core_rst_n                (core_rst_n_sync),
      .qm_all_qcfg_valid         (qm_all_qcfg_valid),
      .qm_all_qcfg               (qm_all_qcfg),
      .fm_all_func_cfg           (fm_all_func_cfg),
      .dfetch_txsched_avail_valid(dfetch_txsched_avail_valid[p]),
      .dfetch_txsched_avail_ready(dfetch_txsched_avail_ready[p]),
      .dfetch_txsched_avail      (dfetch_txsched_avail[p]),
      .txdma_txsched_charge_valid(txdma_txsched_charge_valid[p]),
      .txdma_txsched_charge      (txdma_txsched_charge[p]),
      .txdma_txsched_ctx_free    (txdma_txsched_ctx_free[p]),
      .txoff_txsched_credit      (txoff_txsched_credit[p]),
      .regs_txsched_req_valid    (regs_txsched_req_valid[p]),
      .regs_txsched_req_ready    (regs_txsched_req_ready[p]),
      .regs_txsched_req          (regs_txsched_req[p]),
      .txsched_regs_rsp_valid    (txsched_regs_rsp_valid[p]),
      .txsched_regs_rsp          (txsched_regs_rsp[p]),
      .txsched_txdma_job_valid   (txsched_txdma_job_valid[p]),
      .txsched_txdma_job_ready   (txsched_txdma_job_ready[p]),
      .txsched_txdma_job         (txsched_txdma_job[p]),
      .txsched_qm_qack_valid     (txsched_qm_qack_valid[p]),
      .txsched_qm_qack           (txsched_qm_qack[p])
    );

    ebt_txoff #(
      .Cfg (Cfg),
      .Port(p)
    ) u_txoff (
      .core_clk              (core_clk),
      .core_rst_n            (core_rst_n_sync),
      .qm_all_qcfg_valid     (qm_all_qcfg_valid),
      .qm_all_qcfg           (qm_all_qcfg),
      .txdma_txoff_meta_valid(txdma_txoff_meta_valid[p]),
      .txdma_txoff_meta_ready(txdma_txoff_meta_ready[p]),
      .txdma_txoff_meta      (txdma_txoff_meta[p]),
      .txdma_txoff_valid     (txdma_txoff_valid[p]),
      .txdma_txoff_ready     (txdma_txoff_ready[p]),
      .txdma_txoff_data      (txdma_txoff_data[p]),
      .txdma_txoff_keep      (txdma_txoff_keep[p]),
      .txdma_txoff_last      (txdma_txoff_last[p]),
      .txdma_txoff_err       (txdma_txoff_err[p]),
      .txdma_txoff_flush     (txdma_txoff_flush[p]),
      .txoff_port_valid      (txoff_port_valid[p]),
      .txoff_port_ready      (txoff_port_ready[p]),
      .txoff_port_data       (txoff_port_data[p]),
      .txoff_port_keep       (txoff_port_keep[p]),
      .txoff_port_last       (txoff_port_last[p]),
      .txoff_sav_req_valid   (txoff_sav_req_valid[p]),
      .txoff_sav_req_func    (txoff_sav_req_func[p]),
      .sav_txoff_rsp         (sav_txoff_rsp[p]),
      .txoff_cmpl_req_valid  (txoff_cmpl_req_valid[p]),
      .txoff_cmpl_req_ready  (txoff_cmpl_req_ready[p]),
      .txoff_cmpl_req        (txoff_cmpl_req[p]),
      .txoff_txsched_credit  (txoff_txsched_credit[p]),
      .txoff_txdma_fail_valid(txoff_txdma_fail_valid[p]),
      .txoff_txdma_fail      (txoff_txdma_fail[p])
    );

    ebt_port #(
      .Cfg(Cfg)
    ) u_port (
      .core_clk          (core_clk),
      .core_rst_n        (core_rst_n_sync),
      .port_clk          (port_clk[p]),
      .port_rst_n        (port_rst_n[p]),
      .txoff_port_valid  (txoff_port_valid[p]),
      .txoff_port_ready  (txoff_port_ready[p]),
      .txoff_port_data   (txoff_port_data[p]),
      .txoff_port_keep   (txoff_port_keep[p]),
      .txoff_port_last   (txoff_port_last[p]),
      .mac_tx_tvalid     (mac_tx_tvalid[p]),
      .mac_tx_tready     (mac_tx_tready[p]),
      .mac_tx_tdata      (mac_tx_tdata[p]),
      .mac_tx_tkeep      (mac_tx_tkeep[p]),
      .mac_tx_tlast      (mac_tx_tlast[p]),
      .mac_tx_tuser      (mac_tx_tuser[p]),
      .mac_rx_tvalid     (mac_rx_tvalid[p]),
      .mac_rx_tdata      (mac_rx_tdata[p]),
      .mac_rx_tkeep      (mac_rx_tkeep[p]),
      .mac_rx_tlast      (mac_rx_tlast[p]),
      .mac_rx_tuser      (mac_rx_tuser[p]),
      .port_rxparse_valid(port_rxparse_valid[p]),
      .port_rxparse_ready(port_rxparse_ready[p]),
      .port_rxparse_data (port_rxparse_data[p]),
      .port_rxparse_keep (port_rxparse_keep[p]),
      .port_rxparse_last (port_rxparse_last[p]),
      .port_rxparse_err  (port_rxparse_err[p]),
      .port_stats_rx_drop(port_stats_rx_drop[p])
    );

    ebt_rxparse #(
      .Cfg (Cfg),
      .Port(p)
    ) u_rxparse (
      .core_clk                  (core_clk),
      .core_rst_n                (core_rst_n_sync),
      .port_rxparse_valid        (port_rxparse_valid[p]),
      .port_rxparse_ready        (port_rxparse_ready[p]),
      .port_rxparse_data         (port_rxparse_data[p]),
      .port_rxparse_keep         (port_rxparse_keep[p]),
      .port_rxparse_last         (port_rxparse_last[p]),
      .port_rxparse_err          (port_rxparse_err[p]),
      .rxparse_rxclass_hdr_valid (rxparse_rxclass_hdr_valid[p]),
      .rxparse_rxclass_hdr_ready (rxparse_rxclass_hdr_ready[p]),
      .rxparse_rxclass_hdr       (rxparse_rxclass_hdr[p]),
      .rxparse_rxbuf_valid       (rxparse_rxbuf_valid[p]),
      .rxparse_rxbuf_ready       (rxparse_rxbuf_ready[p]),
      .rxparse_rxbuf_data        (rxparse_rxbuf_data[p]),
      .rxparse_rxbuf_keep        (rxparse_rxbuf_keep[p]),
      .rxparse_rxbuf_last        (rxparse_rxbuf_last[p]),
      .rxparse_rxbuf_status_valid(rxparse_rxbuf_status_valid[p]),
      .rxparse_rxbuf_status_ready(rxparse_rxbuf_status_ready[p]),
      .rxparse_rxbuf_status      (rxparse_rxbuf_status[p])
    );
  end

  // --------------------------------------------------------------------------------------
  // source address check table (lookups from every port's txoff)
  // --------------------------------------------------------------------------------------
  ebt_txoff_sav #(
    .Cfg(Cfg)
  ) u_sav (
    .core_clk           (core_clk),
    .core_rst_n         (core_rst_n_sync),
    .regs_sav_req_valid (regs_sav_req_valid),
    .regs_sav_req_ready (regs_sav_req_ready),
    .regs_sav_req       (regs_sav_req),
    .sav_regs_rsp_valid (sav_regs_rsp_valid),
    .sav_regs_rsp       (sav_regs_rsp),
    .txoff_sav_req_valid(txoff_sav_req_valid),
    .txoff_sav_req_func (txoff_sav_req_func),
    .sav_txoff_rsp      (sav_txoff_rsp)
  );

  // --------------------------------------------------------------------------------------
  // transmit DMA reader
  // --------------------------------------------------------------------------------------
  ebt_txdma #(
    .Cfg(Cfg)
  ) u_txdma (
    .core_clk                   (core_clk),
    .core_rst_n                 (core_rst_n_sync),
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
    .txdma_txoff_flush          (txdma_txoff_flush),
    .txoff_txdma_fail_valid     (txoff_txdma_fail_valid),
    .txoff_txdma_fail           (txoff_txdma_fail),
    .txdma_txsched_charge_valid (txdma_txsched_charge_valid),
    .txdma_txsched_charge       (txdma_txsched_charge),
    .txdma_txsched_ctx_free     (txdma_txsched_ctx_free),
    .txdma_qm_qerr_valid        (txdma_qm_qerr_valid),
    .txdma_qm_qerr_ready        (txdma_qm_qerr_ready),
    .txdma_qm_qerr              (txdma_qm_qerr),
    .txoff_txdma_credit         (txoff_txsched_credit),
    .fm_txdma_flr_walked        (fm_txdma_flr_walked),
    .txdma_fm_tx_busy           (txdma_fm_tx_busy)
  );

  // --------------------------------------------------------------------------------------
  // receive classifier
  // --------------------------------------------------------------------------------------
  ebt_rxclass #(
    .Cfg(Cfg)
  ) u_rxclass (
    .core_clk                 (core_clk),
    .core_rst_n               (core_rst_n_sync),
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

  // --------------------------------------------------------------------------------------
  // RSS hash unit of the classifier
  // --------------------------------------------------------------------------------------
  ebt_rxclass_hash #(
    .Cfg(Cfg)
  ) u_rxclass_hash (
    .core_clk           (core_clk),
    .core_rst_n         (core_rst_n_sync),
    .rxclass_hash_valid (rxclass_hash_valid),
    .rxclass_hash_map   (rxclass_hash_map),
    .rxclass_hash_in    (rxclass_hash_in),
    .rxclass_hash_bank  (rxclass_hash_bank),
    .rxclass_hash_key_wr(rxclass_hash_key_wr),
    .rxclass_hash_ind_wr(rxclass_hash_ind_wr),
    .fm_all_func_cfg    (fm_all_func_cfg),
    .hash_rxclass_hash  (hash_rxclass_hash),
    .hash_rxclass_ind   (hash_rxclass_ind)
  );

  // --------------------------------------------------------------------------------------
  // exact-match five-tuple table
  // --------------------------------------------------------------------------------------
  ebt_rxem #(
    .Cfg(Cfg)
  ) u_rxem (
    .core_clk              (core_clk),
    .core_rst_n            (core_rst_n_sync),
    .rxclass_rxem_lk_valid (rxclass_rxem_lk_valid),
    .rxclass_rxem_lk_key   (rxclass_rxem_lk_key),
    .rxem_rxclass_res_valid(rxem_rxclass_res_valid),
    .rxem_rxclass_res_hit  (rxem_rxclass_res_hit),
    .rxem_rxclass_res_act  (rxem_rxclass_res_act),
    .rxclass_rxem_req_valid(rxclass_rxem_req_valid),
    .rxclass_rxem_req      (rxclass_rxem_req),
    .rxem_rxclass_rsp_valid(rxem_rxclass_rsp_valid),
    .rxem_rxclass_rsp      (rxem_rxclass_rsp),
    .fm_all_func_cfg       (fm_all_func_cfg),
    .rxem_rxclass_walk_busy(rxem_rxclass_walk_busy)
  );

  // --------------------------------------------------------------------------------------
  // receive buffer
  // --------------------------------------------------------------------------------------
  ebt_rxbuf #(
    .Cfg(Cfg)
  ) u_rxbuf (
    .core_clk                  (core_clk),
    .core_rst_n                (core_rst_n_sync),
    .rxclass_rxbuf_cls_valid   (rxclass_rxbuf_cls_valid),
    .rxclass_rxbuf_cls_ready   (rxclass_rxbuf_cls_ready),
    .rxclass_rxbuf_cls         (rxclass_rxbuf_cls),
    .rxparse_rxbuf_valid       (rxparse_rxbuf_valid),
    .rxparse_rxbuf_ready       (rxparse_rxbuf_ready),
    .rxparse_rxbuf_data        (rxparse_rxbuf_data),
    .rxparse_rxbuf_keep        (rxparse_rxbuf_keep),
    .rxparse_rxbuf_last        (rxparse_rxbuf_last),
    .rxparse_rxbuf_status_valid(rxparse_rxbuf_status_valid),
    .rxparse_rxbuf_status_ready(rxparse_rxbuf_status_ready),
    .rxparse_rxbuf_status      (rxparse_rxbuf_status),
    .rxclass_rxbuf_defq        (rxclass_rxbuf_defq),
    .qm_all_qcfg_valid         (qm_all_qcfg_valid),
    .qm_all_qcfg               (qm_all_qcfg),
    .fm_all_func_cfg           (fm_all_func_cfg),
    .regs_rxbuf_req_valid      (regs_rxbuf_req_valid),
    .regs_rxbuf_req_ready      (regs_rxbuf_req_ready),
    .regs_rxbuf_req            (regs_rxbuf_req),
    .rxbuf_regs_rsp_valid      (rxbuf_regs_rsp_valid),
    .rxbuf_regs_rsp            (rxbuf_regs_rsp),
    .rxbuf_rxdma_qev_valid     (rxbuf_rxdma_qev_valid),
    .rxbuf_rxdma_qev_ready     (rxbuf_rxdma_qev_ready),
    .rxbuf_rxdma_qev           (rxbuf_rxdma_qev),
    .rxdma_rxbuf_deq_valid     (rxdma_rxbuf_deq_valid),
    .rxdma_rxbuf_deq_ready     (rxdma_rxbuf_deq_ready),
    .rxdma_rxbuf_deq           (rxdma_rxbuf_deq),
    .rxbuf_rxdma_frm_valid     (rxbuf_rxdma_frm_valid),
    .rxbuf_rxdma_frm           (rxbuf_rxdma_frm),
    .rxbuf_rxdma_row_valid     (rxbuf_rxdma_row_valid),
    .rxbuf_rxdma_row           (rxbuf_rxdma_row),
    .rxbuf_rxdma_row_data      (rxbuf_rxdma_row_data),
    .rxdma_rxbuf_row_credit    (rxdma_rxbuf_row_credit),
    .rxdma_rxbuf_rel_valid     (rxdma_rxbuf_rel_valid),
    .rxdma_rxbuf_rel           (rxdma_rxbuf_rel),
    .rxbuf_stats_drop_valid    (rxbuf_stats_drop_valid),
    .rxbuf_stats_drop          (rxbuf_stats_drop),
    .rxbuf_fm_idle             (rxbuf_fm_idle)
  );

  // --------------------------------------------------------------------------------------
  // receive DMA writer
  // --------------------------------------------------------------------------------------
  ebt_rxdma #(
    .Cfg(Cfg)
  ) u_rxdma (
    .core_clk                   (core_clk),
    .core_rst_n                 (core_rst_n_sync),
    .qm_all_qcfg_valid          (qm_all_qcfg_valid),
    .qm_all_qcfg                (qm_all_qcfg),
    .fm_all_func_cfg            (fm_all_func_cfg),
    .rxbuf_rxdma_qev_valid      (rxbuf_rxdma_qev_valid),
    .rxbuf_rxdma_qev_ready      (rxbuf_rxdma_qev_ready),
    .rxbuf_rxdma_qev            (rxbuf_rxdma_qev),
    .rxdma_rxbuf_deq_valid      (rxdma_rxbuf_deq_valid),
    .rxdma_rxbuf_deq_ready      (rxdma_rxbuf_deq_ready),
    .rxdma_rxbuf_deq            (rxdma_rxbuf_deq),
    .rxbuf_rxdma_frm_valid      (rxbuf_rxdma_frm_valid),
    .rxbuf_rxdma_frm            (rxbuf_rxdma_frm),
    .rxbuf_rxdma_row_valid      (rxbuf_rxdma_row_valid),
    .rxbuf_rxdma_row            (rxbuf_rxdma_row),
    .rxbuf_rxdma_row_data       (rxbuf_rxdma_row_data),
    .rxdma_rxbuf_row_credit     (rxdma_rxbuf_row_credit),
    .rxdma_rxbuf_rel_valid      (rxdma_rxbuf_rel_valid),
    .rxdma_rxbuf_rel            (rxdma_rxbuf_rel),
    .dfetch_rxdma_avail_valid   (dfetch_rxdma_avail_valid),
    .dfetch_rxdma_avail_ready   (dfetch_rxdma_avail_ready),
    .dfetch_rxdma_avail         (dfetch_rxdma_avail),
    .rxdma_dfetch_desc_req_valid(rxdma_dfetch_desc_req_valid),
    .rxdma_dfetch_desc_req_ready(rxdma_dfetch_desc_req_ready),
    .rxdma_dfetch_desc_req      (rxdma_dfetch_desc_req),
    .dfetch_rxdma_desc_rsp_valid(dfetch_rxdma_desc_rsp_valid),
    .dfetch_rxdma_desc_rsp      (dfetch_rxdma_desc_rsp),
    .rxdma_axi_aw_valid         (rxdma_axi_aw_valid),
    .rxdma_axi_aw_ready         (rxdma_axi_aw_ready),
    .rxdma_axi_aw               (rxdma_axi_aw),
    .rxdma_axi_w_valid          (rxdma_axi_w_valid),
    .rxdma_axi_w_ready          (rxdma_axi_w_ready),
    .rxdma_axi_w_data           (rxdma_axi_w_data),
    .rxdma_axi_w_strb           (rxdma_axi_w_strb),
    .rxdma_axi_w_last           (rxdma_axi_w_last),
    .axi_rxdma_b_valid          (axi_rxdma_b_valid),
    .axi_rxdma_b                (axi_rxdma_b),
    .rxdma_cmpl_req_valid       (rxdma_cmpl_req_valid),
    .rxdma_cmpl_req_ready       (rxdma_cmpl_req_ready),
    .rxdma_cmpl_req             (rxdma_cmpl_req),
    .rxdma_qm_qerr_valid        (rxdma_qm_qerr_valid),
    .rxdma_qm_qerr_ready        (rxdma_qm_qerr_ready),
    .rxdma_qm_qerr              (rxdma_qm_qerr),
    .rxdma_qm_qack_valid        (rxdma_qm_qack_valid),
    .rxdma_qm_qack              (rxdma_qm_qack),
    .rxdma_stats_drop_valid     (rxdma_stats_drop_valid),
    .rxdma_stats_drop           (rxdma_stats_drop),
    .rxdma_stats_drop_gen       (rxdma_stats_drop_gen),
    .stats_rxdma_func_gen       (stats_rxdma_func_gen)
  );

  // --------------------------------------------------------------------------------------
  // completions and interrupts
  // --------------------------------------------------------------------------------------
  ebt_cmpl #(
    .Cfg(Cfg)
  ) u_cmpl (
    .core_clk               (core_clk),
    .core_rst_n             (core_rst_n_sync),
    .txoff_cmpl_req_valid   (txoff_cmpl_req_valid),
    .txoff_cmpl_req_ready   (txoff_cmpl_req_ready),
    .txoff_cmpl_req         (txoff_cmpl_req),
    .rxdma_cmpl_req_valid   (rxdma_cmpl_req_valid),
    .rxdma_cmpl_req_ready   (rxdma_cmpl_req_ready),
    .rxdma_cmpl_req         (rxdma_cmpl_req),
    .qm_all_qcfg_valid      (qm_all_qcfg_valid),
    .qm_all_qcfg            (qm_all_qcfg),
    .qm_cmpl_cqdb_valid     (qm_cmpl_cqdb_valid),
    .qm_cmpl_cqdb_ready     (qm_cmpl_cqdb_ready),
    .qm_cmpl_cqdb           (qm_cmpl_cqdb),
    .qm_cmpl_drain_valid    (qm_cmpl_drain_valid),
    .qm_cmpl_drain_ready    (qm_cmpl_drain_ready),
    .qm_cmpl_drain          (qm_cmpl_drain),
    .cmpl_qm_qack_valid     (cmpl_qm_qack_valid),
    .cmpl_qm_qack           (cmpl_qm_qack),
    .cmpl_qm_qerr_valid     (cmpl_qm_qerr_valid),
    .cmpl_qm_qerr_ready     (cmpl_qm_qerr_ready),
    .cmpl_qm_qerr           (cmpl_qm_qerr),
    .fm_all_func_cfg        (fm_all_func_cfg),
    .fm_all_flr_scrub_valid (fm_all_flr_scrub_valid),
    .fm_all_flr_scrub_func  (fm_all_flr_scrub_func),
    .fm_all_flr_scrub_tmo   (fm_all_flr_scrub_tmo),
    .cmpl_fm_scrub_done     (cmpl_fm_scrub_done),
    .cmpl_fm_scrub_done_func(cmpl_fm_scrub_done_func),
    .fm_cmpl_fn_msi_valid   (fm_cmpl_fn_msi_valid),
    .fm_cmpl_fn_msi_ready   (fm_cmpl_fn_msi_ready),
    .fm_cmpl_fn_msi         (fm_cmpl_fn_msi),
    .cmpl_fm_msi_err_valid  (cmpl_fm_msi_err_valid),
    .cmpl_fm_msi_err_func   (cmpl_fm_msi_err_func),
    .regs_cmpl_req_valid    (regs_cmpl_req_valid),
    .regs_cmpl_req_ready    (regs_cmpl_req_ready),
    .regs_cmpl_req          (regs_cmpl_req),
    .cmpl_regs_rsp_valid    (cmpl_regs_rsp_valid),
    .cmpl_regs_rsp          (cmpl_regs_rsp),
    .cmpl_axi_aw_valid      (cmpl_axi_aw_valid),
    .cmpl_axi_aw_ready      (cmpl_axi_aw_ready),
    .cmpl_axi_aw            (cmpl_axi_aw),
    .cmpl_axi_w_valid       (cmpl_axi_w_valid),
    .cmpl_axi_w_ready       (cmpl_axi_w_ready),
    .cmpl_axi_w_data        (cmpl_axi_w_data),
    .cmpl_axi_w_strb        (cmpl_axi_w_strb),
    .cmpl_axi_w_last        (cmpl_axi_w_last),
    .axi_cmpl_b_valid       (axi_cmpl_b_valid),
    .axi_cmpl_b             (axi_cmpl_b)
  );

  // --------------------------------------------------------------------------------------
  // statistics counters
  // --------------------------------------------------------------------------------------
  ebt_stats #(
    .Cfg(Cfg)
  ) u_stats (
    .core_clk              (core_clk),
    .core_rst_n            (core_rst_n_sync),
    .regs_stats_req_valid  (regs_stats_req_valid),
    .regs_stats_req_ready  (regs_stats_req_ready),
    .regs_stats_req        (regs_stats_req),
    .stats_regs_rsp_valid  (stats_regs_rsp_valid),
    .stats_regs_rsp        (stats_regs_rsp),
    .fm_all_func_cfg       (fm_all_func_cfg),
    .fm_all_flr_scrub_valid(fm_all_flr_scrub_valid),
    .fm_all_flr_scrub_func (fm_all_flr_scrub_func),
    .stats_fm_scrub_done   (stats_fm_scrub_done),
    .txdma_txoff_meta_valid(txdma_txoff_meta_valid),
    .txdma_txoff_meta_ready(txdma_txoff_meta_ready),
    .txdma_txoff_meta      (txdma_txoff_meta),
    .txoff_cmpl_req_valid  (txoff_cmpl_req_valid),
    .txoff_cmpl_req_ready  (txoff_cmpl_req_ready),
    .txoff_cmpl_req        (txoff_cmpl_req),
    .rxdma_cmpl_req_valid  (rxdma_cmpl_req_valid),
    .rxdma_cmpl_req_ready  (rxdma_cmpl_req_ready),
    .rxdma_cmpl_req        (rxdma_cmpl_req),
    .rxbuf_stats_drop_valid(rxbuf_stats_drop_valid),
    .rxbuf_stats_drop      (rxbuf_stats_drop),
    .rxdma_stats_drop_valid(rxdma_stats_drop_valid),
    .rxdma_stats_drop      (rxdma_stats_drop),
    .rxdma_stats_drop_gen  (rxdma_stats_drop_gen),
    .stats_rxdma_func_gen  (stats_rxdma_func_gen),
    .port_stats_rx_drop    (port_stats_rx_drop)
  );

  // --------------------------------------------------------------------------------------
  // AXI4 manager port
  // --------------------------------------------------------------------------------------
  ebt_axi #(
    .Cfg(Cfg)
  ) u_axi (
    .core_clk           (core_clk),
    .core_rst_n         (core_rst_n_sync),
    .dfetch_axi_ar_valid(dfetch_axi_ar_valid),
    .dfetch_axi_ar_ready(dfetch_axi_ar_ready),
    .dfetch_axi_ar      (dfetch_axi_ar),
    .axi_dfetch_r_valid (axi_dfetch_r_valid),
    .axi_dfetch_r_data  (axi_dfetch_r_data),
    .axi_dfetch_r       (axi_dfetch_r),
    .txdma_axi_ar_valid (txdma_axi_ar_valid),
    .txdma_axi_ar_ready (txdma_axi_ar_ready),
    .txdma_axi_ar       (txdma_axi_ar),
    .axi_txdma_r_valid  (axi_txdma_r_valid),
    .axi_txdma_r_data   (axi_txdma_r_data),
    .axi_txdma_r        (axi_txdma_r),
    .rxdma_axi_aw_valid (rxdma_axi_aw_valid),
    .rxdma_axi_aw_ready (rxdma_axi_aw_ready),
    .rxdma_axi_aw       (rxdma_axi_aw),
    .rxdma_axi_w_valid  (rxdma_axi_w_valid),
    .rxdma_axi_w_ready  (rxdma_axi_w_ready),
    .rxdma_axi_w_data   (rxdma_axi_w_data),
    .rxdma_axi_w_strb   (rxdma_axi_w_strb),
    .rxdma_axi_w_last   (rxdma_axi_w_last),
    .axi_rxdma_b_valid  (axi_rxdma_b_valid),
    .axi_rxdma_b        (axi_rxdma_b),
    .cmpl_axi_aw_valid  (cmpl_axi_aw_valid),
    .cmpl_axi_aw_ready  (cmpl_axi_aw_ready),
    .cmpl_axi_aw        (cmpl_axi_aw),
    .cmpl_axi_w_valid   (cmpl_axi_w_valid),
    .cmpl_axi_w_ready   (cmpl_axi_w_ready),
    .cmpl_axi_w_data    (cmpl_axi_w_data),
    .cmpl_axi_w_strb    (cmpl_axi_w_strb),
    .cmpl_axi_w_last    (cmpl_axi_w_last),
    .axi_cmpl_b_valid   (axi_cmpl_b_valid),
    .axi_cmpl_b         (axi_cmpl_b),
    .fm_all_func_cfg    (fm_all_func_cfg),
    .axi_fm_rd_outst    (axi_fm_rd_outst),
    .axi_fm_wr_outst    (axi_fm_wr_outst),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_awid         (m_axi_awid),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awsize       (m_axi_awsize),
    .m_axi_awburst      (m_axi_awburst),
    .m_axi_awcache      (m_axi_awcache),
    .m_axi_awprot       (m_axi_awprot),
    .m_axi_awuser       (m_axi_awuser),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wstrb        (m_axi_wstrb),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_bid          (m_axi_bid),
    .m_axi_bresp        (m_axi_bresp),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_arid         (m_axi_arid),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arsize       (m_axi_arsize),
    .m_axi_arburst      (m_axi_arburst),
    .m_axi_arcache      (m_axi_arcache),
    .m_axi_arprot       (m_axi_arprot),
    .m_axi_aruser       (m_axi_aruser),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .m_axi_rid          (m_axi_rid),
    .m_axi_rdata        (m_axi_rdata),
    .m_axi_rresp        (m_axi_rresp),
    .m_axi_rlast        (m_axi_rlast)
  );

endmodule
