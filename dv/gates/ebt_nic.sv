// ebt_nic (gate level): the synthesized Single-25G Compact netlist in place of the RTL.
// Function: the ports and parameters of the RTL top level, so that the top-level testbench
//           instantiates it unchanged; inside, the Compact netlist of make synth (its module
//           renamed ebt_nic_gl by make gates) connected port by port. Built only by make
//           gates (dv/gates/tb_gates.f), never with the RTL file list.
// Latency:  the netlist's, cycle for cycle the RTL's.
// Handshakes: AXI4, AXI4-Lite and AXI4-Stream, as the RTL top level.
// The netlist is flat: the RTL's checker binds and the testbench's probes of the top level's
// internal channels cannot attach to it.
module ebt_nic
  import ebt_pkg::*;
#(
  parameter int unsigned CfgSel = 1,
  localparam ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(CfgSel)),
  localparam int unsigned NumPorts = Cfg.num_ports,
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

  // The netlist is synthesized from the Compact configuration only.
  if (CfgSel != 32'(ebt_cfg_pkg::CFG_SEL_COMPACT)) begin : g_bad_sel
    $error("ebt_nic (gate level): the netlist is Single-25G Compact; CfgSel must be 1");
  end

  ebt_nic_gl u_gl (
    // core clock and reset
    .core_clk      (core_clk),
    .core_rst_n    (core_rst_n),
    // Ethernet port clocks and resets
    .port_clk      (port_clk),
    .port_rst_n    (port_rst_n),
    // AXI4 manager: write address
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_awcache (m_axi_awcache),
    .m_axi_awprot  (m_axi_awprot),
    .m_axi_awuser  (m_axi_awuser),
    // AXI4 manager: write data
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    // AXI4 manager: write response
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bresp   (m_axi_bresp),
    // AXI4 manager: read address
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_arcache (m_axi_arcache),
    .m_axi_arprot  (m_axi_arprot),
    .m_axi_aruser  (m_axi_aruser),
    // AXI4 manager: read data
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rdata   (m_axi_rdata),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast),
    // AXI4-Lite subordinate: registers
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    // MAC TX streams, port_clk[p]
    .mac_tx_tvalid (mac_tx_tvalid),
    .mac_tx_tready (mac_tx_tready),
    .mac_tx_tdata  (mac_tx_tdata),
    .mac_tx_tkeep  (mac_tx_tkeep),
    .mac_tx_tlast  (mac_tx_tlast),
    .mac_tx_tuser  (mac_tx_tuser),
    // MAC RX streams, port_clk[p], no tready
    .mac_rx_tvalid (mac_rx_tvalid),
    .mac_rx_tdata  (mac_rx_tdata),
    .mac_rx_tkeep  (mac_rx_tkeep),
    .mac_rx_tlast  (mac_rx_tlast),
    .mac_rx_tuser  (mac_rx_tuser)
  );

endmodule
