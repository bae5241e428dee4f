// ebt_rr_arb_fv: formal harness of ebt_rr_arb (free inputs, properties attached).
// Function: instantiates the arbiter and its properties for SymbiYosys; reset is low in the
//           first cycle and free afterwards.
// Latency:  as the arbiter.
// Handshakes: req and grant_accept are free inputs.
module ebt_rr_arb_fv #(
  parameter  int unsigned N    = 5,
  localparam int unsigned IdxW = (N <= 2) ? 1 : $clog2(N)
) (
  input logic         clk,
  input logic         rst_n,
  input logic [N-1:0] req,
  input logic         grant_accept
);

  logic            fv_first = 1'b1;  // formal harness only: the first cycle
  logic [   N-1:0] grant;
  logic [IdxW-1:0] grant_idx;
  logic            grant_valid;

  always_ff @(posedge clk) begin
    fv_first <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge clk) !fv_first || !rst_n);

  ebt_rr_arb #(
    .N(N)
  ) u_dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .req         (req),
    .grant_accept(grant_accept),
    .grant       (grant),
    .grant_idx   (grant_idx),
    .grant_valid (grant_valid)
  );

  ebt_rr_arb_props #(
    .N(N)
  ) u_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .req         (req),
    .grant_accept(grant_accept),
    .grant       (grant),
    .grant_idx   (grant_idx),
    .grant_valid (grant_valid)
  );

endmodule
