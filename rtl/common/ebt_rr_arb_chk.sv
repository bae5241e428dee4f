// ebt_rr_arb_chk: concurrent assertions for ebt_rr_arb, bound to every instance.
// Function: grant one-hot or zero, grant only to a requester, grant_valid exactly when a
//           request is present, and fairness: a request held high is granted within N
//           accepted grants.
// Latency:  checker only.
// Handshakes: observes req, grant and grant_accept.
module ebt_rr_arb_chk #(
  parameter  int unsigned N    = 4,
  localparam int unsigned IdxW = (N <= 2) ? 1 : $clog2(N)
) (
  input logic            clk,
  input logic            rst_n,
  input logic [   N-1:0] req,
  input logic            grant_accept,
  input logic [   N-1:0] grant,
  input logic [IdxW-1:0] grant_idx,
  input logic            grant_valid
);

  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_grant_req :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (|req));
  a_idx :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_idx]);

  // Fairness: count accepted grants to others while requester r waits.
  for (genvar r = 0; r < N; r++) begin : g_fair
    int unsigned wait_grants;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_grants <= 0;
      end else if (!req[r] || (grant_accept && grant[r])) begin
        wait_grants <= 0;
      end else if (grant_accept && grant_valid) begin
        wait_grants <= wait_grants + 1;
      end
    end
    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) wait_grants < N);
  end

endmodule
