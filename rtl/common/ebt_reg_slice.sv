// ebt_reg_slice: full-throughput valid/ready register slice (two-entry skid buffer).
// Function: registers out_valid/out_data and in_ready so that neither the forward nor the
//           backward path is combinational through the slice.
// Latency:  one cycle.
// Handshakes: valid/ready on both sides; one transfer per cycle sustained.
module ebt_reg_slice #(
  parameter int unsigned Width = 32
) (
  input  logic             clk,
  input  logic             rst_n,
  // input side
  input  logic             in_valid,
  output logic             in_ready,
  input  logic [Width-1:0] in_data,
  // output side
  output logic             out_valid,
  input  logic             out_ready,
  output logic [Width-1:0] out_data
);

  logic             skid_valid;
  logic [Width-1:0] skid_data;
  logic             out_load;
  logic             skid_load;

  // The output register loads when it is empty or drained this cycle.
  assign out_load  = !out_valid || out_ready;
  // The skid register catches an input accepted while the output is stalled.
  assign skid_load = in_valid && in_ready && !out_load;
  assign in_ready  = !skid_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid  <= skid_valid || in_valid;
        skid_valid <= 1'b0;
      end else if (skid_load) begin
        skid_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && (skid_valid || in_valid)) begin
      out_data <= skid_valid ? skid_data : in_data;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_load) begin
      skid_data <= in_data;
    end
  end

endmodule
