// ebt_tx_drain_bind: attaches ebt_tx_drain_chk to ebt_nic (top-level testbench only).
// It reaches into the RTL top level (and its units); the gate-level builds (make gates,
// EBT_NO_BINDS) leave it out, since a netlist has none of these names.
`ifndef EBT_NO_BINDS
bind ebt_nic ebt_tx_drain_chk #(
  .Cfg(Cfg)
) u_tx_drain_chk (
  .core_clk  (core_clk),
  .core_rst_n(core_rst_n_sync),
  .meta_valid(txdma_txoff_meta_valid),
  .meta_ready(txdma_txoff_meta_ready),
  .meta      (txdma_txoff_meta),
  .tx_busy   (txdma_fm_tx_busy)
);
`endif
