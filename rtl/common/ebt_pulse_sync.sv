// ebt_pulse_sync: single-cycle pulse crossing between unrelated clocks.
// Function: a pulse in the source domain toggles a level, the level crosses through
//           ebt_sync, and an edge detector makes one destination pulse per source pulse.
// Latency:  2 to 3 destination cycles.
// Handshakes: source pulses at most one every four destination cycles (and every two
//           source cycles); closer pulses may merge.
module ebt_pulse_sync (
  // source domain
  input  logic src_clk,
  input  logic src_rst_n,
  input  logic src_pulse,
  // destination domain
  input  logic dst_clk,
  input  logic dst_rst_n,
  output logic dst_pulse
);

  logic src_toggle;
  logic dst_toggle_sync;
  logic dst_toggle_prev;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_toggle <= 1'b0;
    end else if (src_pulse) begin
      src_toggle <= !src_toggle;
    end
  end

  ebt_sync #(
    .Width (1),
    .Stages(2)
  ) u_sync (
    .clk   (dst_clk),
    .rst_n (dst_rst_n),
    .sync_d(src_toggle),
    .sync_q(dst_toggle_sync)
  );

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_toggle_prev <= 1'b0;
    end else begin
      dst_toggle_prev <= dst_toggle_sync;
    end
  end

  assign dst_pulse = dst_toggle_sync ^ dst_toggle_prev;

endmodule
