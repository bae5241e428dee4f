// ebt_ram_1r1w_2c: one-read one-write synchronous RAM with separate clocks, technology wrapper.
// Function: behavioural model. The write port runs on wr_clk, the read port on rd_clk; the
//           clocks may be unrelated. Synthesis maps large instances to a tile of the kit's
//           1R1W register files (their write and read clocks are separate) and keeps small
//           ones in flops. The user must not read a word on a read edge that may fall inside
//           its write (for a FIFO: a word is read only after its pointer crossed).
// Latency:  rd_data one rd_clk cycle after rd_en; it holds until the next read.
// Handshakes: none; one write per wr_clk cycle and one read per rd_clk cycle.
module ebt_ram_1r1w_2c #(
  parameter  int unsigned Width = 32,
  parameter  int unsigned Depth = 64,
  localparam int unsigned AddrW = (Depth <= 2) ? 1 : $clog2(Depth)
) (
  // write port (wr_clk)
  input  logic             wr_clk,
  input  logic             wr_en,
  input  logic [AddrW-1:0] wr_addr,
  input  logic [Width-1:0] wr_data,
  // read port (rd_clk)
  input  logic             rd_clk,
  input  logic             rd_en,
  input  logic [AddrW-1:0] rd_addr,
  output logic [Width-1:0] rd_data
);

  if (Width < 1) begin : g_bad_width
    $error("ebt_ram_1r1w_2c: Width must be at least 1");
  end
  if (Depth < 2) begin : g_bad_depth
    $error("ebt_ram_1r1w_2c: Depth must be at least 2");
  end

  logic [Width-1:0] ram_mem[Depth];

  always_ff @(posedge wr_clk) begin
    if (wr_en) begin
      ram_mem[wr_addr] <= wr_data;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_en) begin
      rd_data <= ram_mem[rd_addr];
    end
  end

endmodule
