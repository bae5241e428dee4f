// ebt_csum_incr: incremental checksum update after one 16-bit field changed.
// Function: out_hc = ~(~in_hc + ~in_m_old + in_m_new) in one's complement, the form of
//           RFC 1624 given as equations (4) and (5) of the FPGA TCP/IP checksum paper
//           (section on checksum incremental update): 1200 with 4006 -> 3006 gives 2200.
// Latency:  2 cycles: out_valid two cycles after in_valid; one update per cycle.
// Handshakes: in_valid (no ready), out_valid (no ready).
module ebt_csum_incr (
  input  logic        clk,
  input  logic        rst_n,
  // update request
  input  logic        in_valid,
  input  logic [15:0] in_hc,      // checksum field before the change
  input  logic [15:0] in_m_old,   // field value before the change
  input  logic [15:0] in_m_new,   // field value after the change
  // updated checksum
  output logic        out_valid,
  output logic [15:0] out_hc
);

  import ebt_csum_pkg::*;

  logic        valid_s0;
  logic [15:0] part_s0;  // ~HC + ~m
  logic [15:0] m_new_s0;
  logic [15:0] sum_s1;  // ~HC + ~m + m'

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_s0  <= in_valid;
      out_valid <= valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      part_s0  <= ones_add16(~in_hc, ~in_m_old);
      m_new_s0 <= in_m_new;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      sum_s1 <= ones_add16(part_s0, m_new_s0);
    end
  end

  assign out_hc = ~sum_s1;

endmodule
