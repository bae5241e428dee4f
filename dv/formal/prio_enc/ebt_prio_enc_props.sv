// ebt_prio_enc_props: properties of ebt_prio_enc, proved by SymbiYosys and bound in simulation.
// Function: found is set exactly when a request is; idx names a set request; no request below
//           idx is set; idx is zero when nothing is requested. The cell has no clock, so the
//           properties are immediate assertions, evaluated whenever the inputs change.
// Latency:  checker only.
// Handshakes: none.
module ebt_prio_enc_props #(
  parameter  int unsigned N    = 8,
  localparam int unsigned IdxW = (N <= 2) ? 1 : $clog2(N)
) (
  input logic [   N-1:0] req,
  input logic            found,
  input logic [IdxW-1:0] idx
);

  logic [N-1:0] below_idx;  // requests strictly below idx

  always_comb begin
    for (int i = 0; i < N; i++) begin
      below_idx[i] = req[i] && (i < int'(idx));
    end
  end

  always_comb begin
    p_found : assert (found == (req != '0));
    p_idx_set : assert (!found || req[idx]);
    p_lowest : assert (below_idx == '0);
    p_idx_zero : assert (found || (idx == '0));
  end

endmodule
