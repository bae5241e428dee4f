// ebt_rst_sync: reset synchronizer, technology wrapper.
// Function: asserts rst_sync_n asynchronously with rst_async_n and releases it
//           synchronously to clk after Stages edges.
// Latency:  release Stages cycles after rst_async_n rises.
// Handshakes: none.
module ebt_rst_sync #(
  parameter int unsigned Stages = 2
) (
  input  logic clk,
  input  logic rst_async_n,
  output logic rst_sync_n
);

  if (Stages < 2) begin : g_bad_stages
    $error("ebt_rst_sync: Stages must be at least 2");
  end

  logic [Stages-1:0] rst_chain;

  always_ff @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      rst_chain <= '0;
    end else begin
      rst_chain <= {rst_chain[Stages-2:0], 1'b1};
    end
  end

  assign rst_sync_n = rst_chain[Stages-1];

endmodule
