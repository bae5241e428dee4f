// ebt_port_chk: concurrent assertions of ebt_port, bound to every instance.
// Function: rxparse payload held until ready (core_clk) and MAC TX payload held until tready
//           (port_clk), both outside a FIFO reset; err only with last; tuser (abort) never
//           set.
// Latency:  checker only.
// Handshakes: observes the unit's streams.
module ebt_port_chk #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg   = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           DataW = Cfg.data_w,
  localparam int unsigned           KeepW = DataW / 8
) (
  input logic             core_clk,
  input logic             port_clk,
  input logic             core_link_rst_n,
  input logic             port_link_rst_n,
  input logic             port_rxparse_valid,
  input logic             port_rxparse_ready,
  input logic [DataW-1:0] port_rxparse_data,
  input logic [KeepW-1:0] port_rxparse_keep,
  input logic             port_rxparse_last,
  input logic             port_rxparse_err,
  input logic             mac_tx_tvalid,
  input logic             mac_tx_tready,
  input logic [DataW-1:0] mac_tx_tdata,
  input logic [KeepW-1:0] mac_tx_tkeep,
  input logic             mac_tx_tlast,
  input logic             mac_tx_tuser
);

  a_rx_stable :
  assert property (@(posedge core_clk) disable iff (!core_link_rst_n)
    (port_rxparse_valid && !port_rxparse_ready) |=> (port_rxparse_valid &&
    $stable(
    {port_rxparse_data, port_rxparse_keep, port_rxparse_last, port_rxparse_err}
  )));
  a_rx_err_last :
  assert property (@(posedge core_clk) disable iff (!core_link_rst_n)
    (port_rxparse_valid && port_rxparse_err) |-> port_rxparse_last);
  a_tx_stable :
  assert property (@(posedge port_clk) disable iff (!port_link_rst_n)
    (mac_tx_tvalid && !mac_tx_tready) |=> (mac_tx_tvalid &&
    $stable(
    {mac_tx_tdata, mac_tx_tkeep, mac_tx_tlast}
  )));
  a_tx_no_abort :
  assert property (@(posedge port_clk) disable iff (!port_link_rst_n)
    mac_tx_tvalid |-> !mac_tx_tuser);

endmodule
