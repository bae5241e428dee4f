// ebt_port_compact: ebt_port in the Single-25G Compact configuration, for lint only.
// Function: pass-through wrapper so that lint tools elaborate the unit with CFG_COMPACT.
// Latency:  none.
// Handshakes: those of ebt_port.
module ebt_port_compact #(
  localparam ebt_cfg_pkg::ebt_cfg_t Cfg   = ebt_cfg_pkg::CFG_COMPACT,
  localparam int unsigned           DataW = Cfg.data_w,
  localparam int unsigned           KeepW = DataW / 8
) (
  // Clocks and resets (asynchronous, active low; synchronized inside)
  input  logic             core_clk,
  input  logic             core_rst_n,
  input  logic             port_clk,
  input  logic             port_rst_n,
  // TX frames from txoff (core_clk)
  input  logic             txoff_port_valid,
  output logic             txoff_port_ready,
  input  logic [DataW-1:0] txoff_port_data,
  input  logic [KeepW-1:0] txoff_port_keep,
  input  logic             txoff_port_last,
  // MAC TX AXI4-Stream (port_clk)
  output logic             mac_tx_tvalid,
  input  logic             mac_tx_tready,
  output logic [DataW-1:0] mac_tx_tdata,
  output logic [KeepW-1:0] mac_tx_tkeep,
  output logic             mac_tx_tlast,
  output logic             mac_tx_tuser,
  // MAC RX AXI4-Stream (port_clk, no tready)
  input  logic             mac_rx_tvalid,
  input  logic [DataW-1:0] mac_rx_tdata,
  input  logic [KeepW-1:0] mac_rx_tkeep,
  input  logic             mac_rx_tlast,
  input  logic             mac_rx_tuser,
  // RX frames to rxparse (core_clk)
  output logic             port_rxparse_valid,
  input  logic             port_rxparse_ready,
  output logic [DataW-1:0] port_rxparse_data,
  output logic [KeepW-1:0] port_rxparse_keep,
  output logic             port_rxparse_last,
  output logic             port_rxparse_err,
  // RX frames dropped for want of room, one core pulse each
  output logic             port_stats_rx_drop
);

  ebt_port #(
    .Cfg(Cfg)
  ) u_port (
    .core_clk          (core_clk),
    .core_rst_n        (core_rst_n),
    .port_clk          (port_clk),
    .port_rst_n        (port_rst_n),
    .txoff_port_valid  (txoff_port_valid),
    .txoff_port_ready  (txoff_port_ready),
    .txoff_port_data   (txoff_port_data),
    .txoff_port_keep   (txoff_port_keep),
    .txoff_port_last   (txoff_port_last),
    .mac_tx_tvalid     (mac_tx_tvalid),
    .mac_tx_tready     (mac_tx_tready),
    .mac_tx_tdata      (mac_tx_tdata),
    .mac_tx_tkeep      (mac_tx_tkeep),
    .mac_tx_tlast      (mac_tx_tlast),
    .mac_tx_tuser      (mac_tx_tuser),
    .mac_rx_tvalid     (mac_rx_tvalid),
    .mac_rx_tdata      (mac_rx_tdata),
    .mac_rx_tkeep      (mac_rx_tkeep),
    .mac_rx_tlast      (mac_rx_tlast),
    .mac_rx_tuser      (mac_rx_tuser),
    .port_rxparse_valid(port_rxparse_valid),
    .port_rxparse_ready(port_rxparse_ready),
    .port_rxparse_data (port_rxparse_data),
    .port_rxparse_keep (port_rxparse_keep),
    .port_rxparse_last (port_rxparse_last),
    .port_rxparse_err  (port_rxparse_err),
    .port_stats_rx_drop(port_stats_rx_drop)
  );

endmodule
