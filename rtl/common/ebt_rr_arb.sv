// ebt_rr_arb: round-robin arbiter.
// Function: grants the first requester after the last accepted winner, cyclically.
// Latency:  combinational from req to grant; the priority moves past the winner on the
//           cycle grant_accept is high.
// Handshakes: grant is one-hot or zero; grant_accept says the grant was used this cycle.
module ebt_rr_arb #(
  parameter  int unsigned N    = 4,
  localparam int unsigned IdxW = (N <= 2) ? 1 : $clog2(N)
) (
  input  logic            clk,
  input  logic            rst_n,
  input  logic [   N-1:0] req,
  input  logic            grant_accept,
  output logic [   N-1:0] grant,
  output logic [IdxW-1:0] grant_idx,
  output logic            grant_valid
);

  if (N < 2) begin : g_bad_n
    $error("ebt_rr_arb: N must be at least 2");
  end

  logic [IdxW-1:0] last_idx;
  logic [   N-1:0] above_mask;
  logic [   N-1:0] req_above;
  logic            found_above;
  logic [IdxW-1:0] idx_above;
  logic            found_any;
  logic [IdxW-1:0] idx_any;

  // Requesters strictly after the last winner.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      above_mask[i] = (i > int'(last_idx));
    end
  end

  assign req_above = req & above_mask;

  ebt_prio_enc #(
    .N(N)
  ) u_enc_above (
    .req  (req_above),
    .found(found_above),
    .idx  (idx_above)
  );

  ebt_prio_enc #(
    .N(N)
  ) u_enc_any (
    .req  (req),
    .found(found_any),
    .idx  (idx_any)
  );

  assign grant_valid = found_any;
  assign grant_idx   = found_above ? idx_above : idx_any;

  always_comb begin
    grant = '0;
    if (grant_valid) begin
      grant[grant_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_idx <= IdxW'(N - 1);
    end else if (grant_accept && grant_valid) begin
      last_idx <= grant_idx;
    end
  end

endmodule
