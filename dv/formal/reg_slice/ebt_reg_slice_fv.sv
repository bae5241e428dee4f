// ebt_reg_slice_fv: formal harness of ebt_reg_slice (free inputs, properties attached).
// Function: instantiates the slice and its properties for SymbiYosys; reset is low in the
//           first cycle and free afterwards.
// Latency:  one cycle, as the slice.
// Handshakes: in_valid, in_data and out_ready are free inputs.
module ebt_reg_slice_fv #(
  parameter int unsigned Width = 4
) (
  input logic             clk,
  input logic             rst_n,
  input logic             in_valid,
  input logic [Width-1:0] in_data,
  input logic             out_ready
);

  logic             fv_first = 1'b1;  // formal harness only: the first cycle
  logic             in_ready;
  logic             out_valid;
  logic [Width-1:0] out_data;

  always_ff @(posedge clk) begin
    fv_first <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge clk) !fv_first || !rst_n);

  ebt_reg_slice #(
    .Width(Width)
  ) u_dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
  );

  ebt_reg_slice_props #(
    .Width(Width)
  ) u_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
  );

endmodule
