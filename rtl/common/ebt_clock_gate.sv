// ebt_clock_gate: latch-based clock gate, technology wrapper.
// Function: gclk follows clk while gate_en (or test_en) was high at the last low phase of
//           clk. The enable latch is the design's only intended latch; synthesis maps the
//           cell to the kit's integrated clock gate.
// Latency:  none (gclk is clk, gated).
// Handshakes: none.
module ebt_clock_gate (
  input  logic clk,
  input  logic gate_en,
  input  logic test_en,
  output logic gclk
);

  logic gate_en_latched;

  always_latch begin
    if (!clk) begin
      gate_en_latched = gate_en || test_en;
    end
  end

  assign gclk = clk && gate_en_latched;

endmodule
