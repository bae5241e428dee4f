// ebt_formal_bind: binds the formally proved properties to every instance of their cells in
//           simulation, so that Verilator checks the same property text SymbiYosys proves.
// Function: assertion attachment only; not part of synthesis file lists.
// Latency:  none.
// Handshakes: none.
bind ebt_prio_enc ebt_prio_enc_props #(.N(N)) u_prio_enc_props (.*);

bind ebt_rr_arb ebt_rr_arb_props #(.N(N)) u_rr_arb_props (.*);

bind ebt_reg_slice ebt_reg_slice_props #(.Width(Width)) u_reg_slice_props (.*);

bind ebt_fifo ebt_fifo_props #(
  .Width   (Width),
  .Depth   (Depth),
  .RamBased(RamBased),
  .OutDepth(OutDepth)
) u_fifo_props (.*);

bind ebt_bitmap_rr ebt_bitmap_rr_props #(
  .N   (N),
  .Ways(Ways)
) u_bitmap_rr_props (.*);
