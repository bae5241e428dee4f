// ebt_axi_compact: ebt_axi in the Single-25G Compact configuration, for lint only.
// Function: wrapper with the same ports; Cfg = CFG_COMPACT. Latency and handshakes: ebt_axi.
module ebt_axi_compact
  import ebt_pkg::*;
#(
  localparam ebt_cfg_pkg::ebt_cfg_t Cfg     = ebt_cfg_pkg::CFG_COMPACT,
  localparam int unsigned           NumFunc = Cfg.num_func,
  localparam int unsigned           DataW   = Cfg.data_w,
  localparam int unsigned           StrbW   = DataW / 8,
  localparam int unsigned           OutstW  = ebt_pkg::AXI_ID_W + 1
) (
  input  logic                             core_clk,
  input  logic                             core_rst_n,
  // read client dfetch
  input  logic                             dfetch_axi_ar_valid,
  output logic                             dfetch_axi_ar_ready,
  input  ebt_axi_req_t                     dfetch_axi_ar,
  output logic                             axi_dfetch_r_valid,
  output logic           [      DataW-1:0] axi_dfetch_r_data,
  output ebt_axi_rinfo_t                   axi_dfetch_r,
  // read client txdma
  input  logic                             txdma_axi_ar_valid,
  output logic                             txdma_axi_ar_ready,
  input  ebt_axi_req_t                     txdma_axi_ar,
  output logic                             axi_txdma_r_valid,
  output logic           [      DataW-1:0] axi_txdma_r_data,
  output ebt_axi_rinfo_t                   axi_txdma_r,
  // write client rxdma
  input  logic                             rxdma_axi_aw_valid,
  output logic                             rxdma_axi_aw_ready,
  input  ebt_axi_req_t                     rxdma_axi_aw,
  input  logic                             rxdma_axi_w_valid,
  output logic                             rxdma_axi_w_ready,
  input  logic           [      DataW-1:0] rxdma_axi_w_data,
  input  logic           [      StrbW-1:0] rxdma_axi_w_strb,
  input  logic                             rxdma_axi_w_last,
  output logic                             axi_rxdma_b_valid,
  output ebt_axi_binfo_t                   axi_rxdma_b,
  // write client cmpl
  input  logic                             cmpl_axi_aw_valid,
  output logic                             cmpl_axi_aw_ready,
  input  ebt_axi_req_t                     cmpl_axi_aw,
  input  logic                             cmpl_axi_w_valid,
  output logic                             cmpl_axi_w_ready,
  input  logic           [      DataW-1:0] cmpl_axi_w_data,
  input  logic           [      StrbW-1:0] cmpl_axi_w_strb,
  input  logic                             cmpl_axi_w_last,
  output logic                             axi_cmpl_b_valid,
  output ebt_axi_binfo_t                   axi_cmpl_b,
  // function table (stream IDs) and outstanding counts per function
  input  ebt_func_cfg_t                    fm_all_func_cfg    [NumFunc],
  output logic           [     OutstW-1:0] axi_fm_rd_outst    [NumFunc],
  output logic           [     OutstW-1:0] axi_fm_wr_outst    [NumFunc],
  // AXI4 manager: write address
  output logic                             m_axi_awvalid,
  input  logic                             m_axi_awready,
  output logic           [   AXI_ID_W-1:0] m_axi_awid,
  output logic           [     ADDR_W-1:0] m_axi_awaddr,
  output logic           [  AXI_LEN_W-1:0] m_axi_awlen,
  output logic           [            2:0] m_axi_awsize,
  output logic           [            1:0] m_axi_awburst,
  output logic           [            3:0] m_axi_awcache,
  output logic           [            2:0] m_axi_awprot,
  output logic           [STREAM_ID_W-1:0] m_axi_awuser,
  // AXI4 manager: write data
  output logic                             m_axi_wvalid,
  input  logic                             m_axi_wready,
  output logic           [      DataW-1:0] m_axi_wdata,
  output logic           [      StrbW-1:0] m_axi_wstrb,
  output logic                             m_axi_wlast,
  // AXI4 manager: write response
  input  logic                             m_axi_bvalid,
  output logic                             m_axi_bready,
  input  logic           [   AXI_ID_W-1:0] m_axi_bid,
  input  logic           [            1:0] m_axi_bresp,
  // AXI4 manager: read address
  output logic                             m_axi_arvalid,
  input  logic                             m_axi_arready,
  output logic           [   AXI_ID_W-1:0] m_axi_arid,
  output logic           [     ADDR_W-1:0] m_axi_araddr,
  output logic           [  AXI_LEN_W-1:0] m_axi_arlen,
  output logic           [            2:0] m_axi_arsize,
  output logic           [            1:0] m_axi_arburst,
  output logic           [            3:0] m_axi_arcache,
  output logic           [            2:0] m_axi_arprot,
  output logic           [STREAM_ID_W-1:0] m_axi_aruser,
  // AXI4 manager: read data
  input  logic                             m_axi_rvalid,
  output logic                             m_axi_rready,
  input  logic           [   AXI_ID_W-1:0] m_axi_rid,
  input  logic           [      DataW-1:0] m_axi_rdata,
  input  logic           [            1:0] m_axi_rresp,
  input  logic                             m_axi_rlast
);
  ebt_axi #(.Cfg(Cfg)) u_axi (.*);
endmodule
