// ebt_port_edge_bind: attaches ebt_port_edge_mon to ebt_nic (top-level testbench only).
// It reaches into the RTL top level (and its units); the gate-level builds (make gates,
// EBT_NO_BINDS) leave it out, since a netlist has none of these names.
`ifndef EBT_NO_BINDS
bind ebt_nic ebt_port_edge_mon #(
  .Cfg(Cfg)
) u_port_edge_mon (
  .core_clk  (core_clk),
  .core_rst_n(core_rst_n),
  .tx_ready  (txoff_port_ready),
  .rx_valid  (port_rxparse_valid),
  .rx_data   (port_rxparse_data),
  .rx_keep   (port_rxparse_keep),
  .rx_last   (port_rxparse_last),
  .rx_err    (port_rxparse_err)
);
`endif
