// ebt_csum_bind: attaches ebt_csum_chk to every ebt_csum.
// Function: bind only.
// Latency:  none.
// Handshakes: none.
bind ebt_csum ebt_csum_chk #(
  .Lanes(Lanes)
) u_chk (
  .clk      (clk),
  .rst_n    (rst_n),
  .in_valid (in_valid),
  .in_start (in_start),
  .in_last  (in_last),
  .out_valid(out_valid)
);
