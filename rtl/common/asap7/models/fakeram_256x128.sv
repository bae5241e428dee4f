// fakeram_256x128: simulation model of the kit's single-port macro (256 words of 128 bits).
// Function: the kit ships this macro as Liberty and LEF only; this model states the
//           behaviour the RAM mapping relies on. No write mask.
// Latency:  on a rising clk with ce_in: we_in writes wd_in at addr_in; otherwise rd_out is
//           the word at addr_in one cycle later. rd_out holds while ce_in is low and during a
//           write.
// Handshakes: none.
module fakeram_256x128 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [  7:0] addr_in,
  input  logic [127:0] wd_in,
  output logic [127:0] rd_out
);

  logic [127:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
