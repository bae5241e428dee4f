// ebt_sync: multi-flop bit synchronizer, technology wrapper.
// Function: brings each bit of sync_d into the clk domain separately. Only for levels or
//           for Gray-coded values (at most one bit changes between samples).
// Latency:  Stages cycles of clk.
// Handshakes: none.
module ebt_sync #(
  parameter int unsigned Width  = 1,
  parameter int unsigned Stages = 2
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic [Width-1:0] sync_d,
  output logic [Width-1:0] sync_q
);

  if (Stages < 2) begin : g_bad_stages
    $error("ebt_sync: Stages must be at least 2");
  end

  logic [Width-1:0] sync_chain[Stages];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Stages; s++) begin
        sync_chain[s] <= '0;
      end
    end else begin
      sync_chain[0] <= sync_d;
      for (int s = 1; s < Stages; s++) begin
        sync_chain[s] <= sync_chain[s-1];
      end
    end
  end

  assign sync_q = sync_chain[Stages-1];

endmodule
