// ebt_rr_arb_props: properties of ebt_rr_arb, proved by SymbiYosys and bound in simulation.
// Function: grant one-hot or zero, only to a requester, grant_valid exactly when a request is
//           present, grant_idx names the granted bit, and fairness: a request held high is
//           granted within N accepted grants. Each property is one clocked expression, the
//           form the SymbiYosys front end reads; Verilator checks the same text.
// Latency:  checker only.
// Handshakes: observes req, grant and grant_accept.
module ebt_rr_arb_props #(
  parameter  int unsigned N    = 4,
  localparam int unsigned IdxW = (N <= 2) ? 1 : $clog2(N),
  localparam int unsigned CntW = $clog2(N + 1) + 1
) (
  input logic            clk,
  input logic            rst_n,
  input logic [   N-1:0] req,
  input logic            grant_accept,
  input logic [   N-1:0] grant,
  input logic [IdxW-1:0] grant_idx,
  input logic            grant_valid
);

  p_onehot :
  assert property (@(posedge clk) !rst_n || ((grant & (grant - 1'b1)) == '0));
  p_grant_req :
  assert property (@(posedge clk) !rst_n || ((grant & ~req) == '0));
  p_valid :
  assert property (@(posedge clk) !rst_n || (grant_valid == (req != '0)));
  p_idx :
  assert property (@(posedge clk) !rst_n || !grant_valid || grant[grant_idx]);

  // Fairness: accepted grants to others while requester r waits. The counter saturates so
  // that it cannot wrap past the bound unseen.
  for (genvar r = 0; r < N; r++) begin : g_fair
    logic [CntW-1:0] wait_grants;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_grants <= '0;
      end else if (!req[r] || (grant_accept && grant[r])) begin
        wait_grants <= '0;
      end else if (grant_accept && grant_valid && (wait_grants != '1)) begin
        wait_grants <= wait_grants + 1'b1;
      end
    end
    p_fair :
    assert property (@(posedge clk) !rst_n || (wait_grants < CntW'(N)));
  end

endmodule
