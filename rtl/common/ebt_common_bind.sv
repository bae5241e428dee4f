// ebt_common_bind: binds the common cells' checker modules to every instance.
// Function: assertion attachment only; not part of synthesis file lists. ebt_async_fifo's
//           checker is bound where each instance's write source reset is known (the port's
//           bind, and the unit test's).
// Latency:  none.
// Handshakes: none.
bind ebt_fifo ebt_fifo_chk #(
  .Width   (Width),
  .Depth   (Depth),
  .RamBased(RamBased)
) u_fifo_chk (.*);

bind ebt_fifo_ram ebt_fifo_chk #(
  .Width   (Width),
  .Depth   (Depth),
  .RamBased(1'b1)
) u_fifo_chk (.*);

bind ebt_reg_slice ebt_reg_slice_chk #(.Width(Width)) u_reg_slice_chk (.*);

bind ebt_rr_arb ebt_rr_arb_chk #(.N(N)) u_rr_arb_chk (.*);

bind ebt_bitmap_rr ebt_bitmap_rr_chk #(
  .N   (N),
  .Ways(Ways)
) u_bitmap_rr_chk (.*);

bind ebt_cam ebt_cam_chk #(
  .Entries(Entries),
  .KeyW   (KeyW),
  .DataW  (DataW)
) u_cam_chk (.*);
