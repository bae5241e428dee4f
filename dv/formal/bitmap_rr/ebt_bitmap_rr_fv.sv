// ebt_bitmap_rr_fv: formal harness of ebt_bitmap_rr (free inputs, properties attached).
// Function: instantiates the search and its properties for SymbiYosys; reset is low in the
//           first cycle and free afterwards.
// Latency:  as the search.
// Handshakes: set, clear and grant_ready are free inputs.
module ebt_bitmap_rr_fv #(
  parameter  int unsigned N    = 16,
  parameter  int unsigned Ways = 4,
  localparam int unsigned IdxW = (N <= 2) ? 1 : $clog2(N)
) (
  input logic            clk,
  input logic            rst_n,
  input logic            set_valid,
  input logic [IdxW-1:0] set_idx,
  input logic            clr_valid,
  input logic [IdxW-1:0] clr_idx,
  input logic            grant_ready
);

  logic            fv_first = 1'b1;  // formal harness only: the first cycle
  logic            grant_valid;
  logic [IdxW-1:0] grant_idx;

  always_ff @(posedge clk) begin
    fv_first <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge clk) !fv_first || !rst_n);

  ebt_bitmap_rr #(
    .N   (N),
    .Ways(Ways)
  ) u_dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .set_valid  (set_valid),
    .set_idx    (set_idx),
    .clr_valid  (clr_valid),
    .clr_idx    (clr_idx),
    .grant_valid(grant_valid),
    .grant_ready(grant_ready),
    .grant_idx  (grant_idx)
  );

  ebt_bitmap_rr_props #(
    .N   (N),
    .Ways(Ways)
  ) u_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .set_valid  (set_valid),
    .set_idx    (set_idx),
    .clr_valid  (clr_valid),
    .clr_idx    (clr_idx),
    .grant_valid(grant_valid),
    .grant_ready(grant_ready),
    .grant_idx  (grant_idx)
  );

endmodule
