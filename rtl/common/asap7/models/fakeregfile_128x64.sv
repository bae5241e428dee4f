// fakeregfile_128x64: simulation model of the kit's 1R1W register-file macro, 128 x 64 bits.
// Function: the kit ships this macro as Liberty and LEF only; this model states the
//           behaviour the RAM mapping relies on. wmask_in selects the bits written (1: write).
// Latency:  on a rising wclk with wen_in the masked bits of wdata_in are written at waddr_in;
//           on a rising rclk with ren_in rdata_out is the word at raddr_in one cycle later
//           (the old word when the same address is written on the same edge). rdata_out
//           holds while ren_in is low.
// Handshakes: none.
module fakeregfile_128x64 (
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 6:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in,
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 6:0] raddr_in,
  output logic [63:0] rdata_out
);

  logic [63:0] mem[128];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
