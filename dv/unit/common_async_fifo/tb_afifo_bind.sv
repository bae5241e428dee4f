// tb_afifo_bind: attaches ebt_async_fifo_chk to every FIFO of the async FIFO unit test.
// Function: assertion attachment only; the test's write sources have no reset of their own
//           apart from the FIFO's (src_rst_n tied high).
// Latency:  none.
// Handshakes: none.
bind ebt_async_fifo ebt_async_fifo_chk #(
  .Width        (Width),
  .DepthLog2    (DepthLog2),
  .PacketMode   (PacketMode),
  .MaxFrameBeats(MaxFrameBeats)
) u_async_fifo_chk (
  .*,
  .src_rst_n(1'b1)
);
