// ebt_prio_enc: priority encoder, lowest set bit first.
// Function: found is high when any req bit is set; idx is the lowest set bit's index.
// Latency:  combinational.
// Handshakes: none.
module ebt_prio_enc #(
  parameter  int unsigned N    = 8,
  localparam int unsigned IdxW = (N <= 2) ? 1 : $clog2(N)
) (
  input  logic [   N-1:0] req,
  output logic            found,
  output logic [IdxW-1:0] idx
);

  if (N < 1) begin : g_bad_n
    $error("ebt_prio_enc: N must be at least 1");
  end

  always_comb begin
    idx = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req[i]) begin
        idx = IdxW'(i);
      end
    end
  end

  assign found = |req;

endmodule
