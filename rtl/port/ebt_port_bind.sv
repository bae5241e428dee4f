// ebt_port_bind: attaches ebt_port_chk to every ebt_port instance, and ebt_async_fifo_chk
//           to its two FIFOs with each write source's own reset (TX: txoff's, the core
//           reset; RX: the MAC adapter's, the port reset).
// Function: assertion attachment only.
// Latency:  none.
// Handshakes: none.
bind ebt_port ebt_port_chk #(
  .Cfg(Cfg)
) u_chk (
  .core_clk          (core_clk),
  .port_clk          (port_clk),
  .core_rst_sync_n   (core_rst_sync_n),
  .core_link_rst_n   (core_link_rst_n),
  .port_rst_sync_n   (port_rst_sync_n),
  .port_link_rst_n   (port_link_rst_n),
  .tx_wr_rst_n       (tx_wr_rst_n),
  .rx_wr_rst_n       (rx_wr_rst_n),
  .port_rxparse_valid(port_rxparse_valid),
  .port_rxparse_ready(port_rxparse_ready),
  .port_rxparse_data (port_rxparse_data),
  .port_rxparse_keep (port_rxparse_keep),
  .port_rxparse_last (port_rxparse_last),
  .port_rxparse_err  (port_rxparse_err),
  .mac_tx_tvalid     (mac_tx_tvalid),
  .mac_tx_tready     (mac_tx_tready),
  .mac_tx_tdata      (mac_tx_tdata),
  .mac_tx_tkeep      (mac_tx_tkeep),
  .mac_tx_tlast      (mac_tx_tlast),
  .mac_tx_tuser      (mac_tx_tuser),
  .tx_rd_valid       (tx_rd_valid),
  .tx_rd_ready       (tx_rd_ready),
  .tx_close_now      (u_tx_mac.tx_close_now),
  .tx_mid            (u_tx_mac.tx_mid),
  .tx_load_close     (u_tx_mac.tx_load_close)
);

bind ebt_port ebt_async_fifo_chk #(
  .Width        (TxW),
  .DepthLog2    (TxDepthLog2),
  .PacketMode   (1'b0),
  .MaxFrameBeats(0)
) u_tx_fifo_chk (
  .wr_clk      (core_clk),
  .wr_rst_n    (tx_wr_rst_n),
  .src_rst_n   (core_rst_sync_n),
  .wr_valid    (tx_wr_valid),
  .wr_ready    (tx_wr_ready),
  .wr_data     (tx_wr_data),
  .wr_last     (tx_wr_last),
  .wr_full     (u_tx_fifo.wr_full),
  .wr_push     (u_tx_fifo.wr_push),
  .rd_clk      (port_clk),
  .rd_rst_n    (port_link_rst_n),
  .rd_valid    (tx_rd_valid),
  .rd_ready    (tx_rd_ready),
  .rd_data     (tx_rd_data),
  .rd_last     (tx_rd_last),
  .rd_mem_avail(u_tx_fifo.rd_mem_avail),
  .rd_mem_rd   (u_tx_fifo.rd_mem_rd),
  .rd_ob_count (u_tx_fifo.rd_ob_count)
);

bind ebt_port ebt_async_fifo_chk #(
  .Width        (RxW),
  .DepthLog2    (RxDepthLog2),
  .PacketMode   (1'b1),
  .MaxFrameBeats(MaxFrameBeats)
) u_rx_fifo_chk (
  .wr_clk      (port_clk),
  .wr_rst_n    (rx_wr_rst_n),
  .src_rst_n   (port_rst_sync_n),
  .wr_valid    (rx_wr_valid),
  .wr_ready    (rx_wr_ready),
  .wr_data     (rx_wr_data),
  .wr_last     (rx_wr_last),
  .wr_full     (u_rx_fifo.wr_full),
  .wr_push     (u_rx_fifo.wr_push),
  .rd_clk      (core_clk),
  .rd_rst_n    (core_link_rst_n),
  .rd_valid    (rx_rd_valid),
  .rd_ready    (rx_rd_ready),
  .rd_data     (rx_rd_data),
  .rd_last     (rx_rd_last),
  .rd_mem_avail(u_rx_fifo.rd_mem_avail),
  .rd_mem_rd   (u_rx_fifo.rd_mem_rd),
  .rd_ob_count (u_rx_fifo.rd_ob_count)
);
