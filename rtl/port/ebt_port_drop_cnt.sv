// ebt_port_drop_cnt: crossing of the RX drop count from port_clk to core_clk.
// Function: a Gray-coded counter of dropped frames in the port domain (at most one step per
//           port cycle) crosses through ebt_sync; the core side converts it to binary and
//           emits one pulse per cycle while its own count lags, so every drop gives exactly
//           one core pulse. The 8-bit counter covers a backlog of 255 drops (frames arrive
//           at no more than 149 M/s per port; the core emits 500 M pulses/s).
// Latency:  5 to 6 core cycles from the drop pulse to the core pulse (the Gray-to-binary
//           conversion and the compare each have a register stage; the pulse is a flop).
// Handshakes: drop_pulse and port_stats_rx_drop are single-cycle pulses, no ready. Both
//           sides are reset together (the link reset).
module ebt_port_drop_cnt (
  // port domain
  input  logic port_clk,
  input  logic port_rst_n,
  input  logic drop_pulse,
  // core domain
  input  logic core_clk,
  input  logic core_rst_n,
  output logic port_stats_rx_drop
);

  localparam int unsigned CntW = 8;

  function automatic logic [CntW-1:0] gray2bin(logic [CntW-1:0] g);
    logic [CntW-1:0] b;
    b[CntW-1] = g[CntW-1];
    for (int i = CntW - 2; i >= 0; i--) begin
      b[i] = b[i+1] ^ g[i];
    end
    return b;
  endfunction

  logic [CntW-1:0] port_cnt_bin;
  logic [CntW-1:0] port_cnt_gray;
  logic [CntW-1:0] core_cnt_gray;
  logic [CntW-1:0] core_cnt_seen;
  logic [CntW-1:0] core_cnt_done;
  logic            core_lag;

  always_ff @(posedge port_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      port_cnt_bin  <= '0;
      port_cnt_gray <= '0;
    end else if (drop_pulse) begin
      port_cnt_bin  <= port_cnt_bin + 1'b1;
      port_cnt_gray <= (port_cnt_bin + 1'b1) ^ ((port_cnt_bin + 1'b1) >> 1);
    end
  end

  ebt_sync #(
    .Width (CntW),
    .Stages(2)
  ) u_sync (
    .clk   (core_clk),
    .rst_n (core_rst_n),
    .sync_d(port_cnt_gray),
    .sync_q(core_cnt_gray)
  );

  // Registered conversion, then one pulse per cycle while the emitted count lags.
  assign core_lag = (core_cnt_seen != core_cnt_done);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      core_cnt_seen      <= '0;
      core_cnt_done      <= '0;
      port_stats_rx_drop <= 1'b0;
    end else begin
      core_cnt_seen      <= gray2bin(core_cnt_gray);
      port_stats_rx_drop <= core_lag;
      if (core_lag) begin
        core_cnt_done <= core_cnt_done + 1'b1;
      end
    end
  end

endmodule
