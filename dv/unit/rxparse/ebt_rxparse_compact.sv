// ebt_rxparse_compact: ebt_rxparse in the Single-25G Compact configuration, for lint.
// Function: wrapper only; every port passes through.
// Latency:  as ebt_rxparse.
// Handshakes: as ebt_rxparse.
module ebt_rxparse_compact
  import ebt_pkg::*;
  import ebt_cfg_pkg::*;
#(
  localparam ebt_cfg_t    Cfg       = CFG_COMPACT,
  localparam int unsigned DataW     = Cfg.data_w,
  localparam int unsigned BeatBytes = DataW / 8
) (
  input  logic                           core_clk,
  input  logic                           core_rst_n,
  input  logic                           port_rxparse_valid,
  output logic                           port_rxparse_ready,
  input  logic           [    DataW-1:0] port_rxparse_data,
  input  logic           [BeatBytes-1:0] port_rxparse_keep,
  input  logic                           port_rxparse_last,
  input  logic                           port_rxparse_err,
  output logic                           rxparse_rxclass_hdr_valid,
  input  logic                           rxparse_rxclass_hdr_ready,
  output ebt_rx_hdr_t                    rxparse_rxclass_hdr,
  output logic                           rxparse_rxbuf_valid,
  input  logic                           rxparse_rxbuf_ready,
  output logic           [    DataW-1:0] rxparse_rxbuf_data,
  output logic           [BeatBytes-1:0] rxparse_rxbuf_keep,
  output logic                           rxparse_rxbuf_last,
  output logic                           rxparse_rxbuf_status_valid,
  input  logic                           rxparse_rxbuf_status_ready,
  output ebt_rx_status_t                 rxparse_rxbuf_status
);

  ebt_rxparse #(
    .Cfg (Cfg),
    .Port(0)
  ) u_rxparse (
    .core_clk                  (core_clk),
    .core_rst_n                (core_rst_n),
    .port_rxparse_valid        (port_rxparse_valid),
    .port_rxparse_ready        (port_rxparse_ready),
    .port_rxparse_data         (port_rxparse_data),
    .port_rxparse_keep         (port_rxparse_keep),
    .port_rxparse_last         (port_rxparse_last),
    .port_rxparse_err          (port_rxparse_err),
    .rxparse_rxclass_hdr_valid (rxparse_rxclass_hdr_valid),
    .rxparse_rxclass_hdr_ready (rxparse_rxclass_hdr_ready),
    .rxparse_rxclass_hdr       (rxparse_rxclass_hdr),
    .rxparse_rxbuf_valid       (rxparse_rxbuf_valid),
    .rxparse_rxbuf_ready       (rxparse_rxbuf_ready),
    .rxparse_rxbuf_data        (rxparse_rxbuf_data),
    .rxparse_rxbuf_keep        (rxparse_rxbuf_keep),
    .rxparse_rxbuf_last        (rxparse_rxbuf_last),
    .rxparse_rxbuf_status_valid(rxparse_rxbuf_status_valid),
    .rxparse_rxbuf_status_ready(rxparse_rxbuf_status_ready),
    .rxparse_rxbuf_status      (rxparse_rxbuf_status)
  );

endmodule
