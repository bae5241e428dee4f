// ebt_ram_1r1w: one-read one-write synchronous RAM on one clock, technology wrapper.
// Function: behavioural model. Synthesis maps small instances to the kit's 1R1W register
//           files and builds large ones from single-port banks (conflict rule with the
//           mapping). A read of the address written in the same cycle returns the old word.
// Latency:  rd_data one cycle after rd_en; it holds until the next read.
// Handshakes: none; one read and one write per cycle.
module ebt_ram_1r1w #(
  parameter  int unsigned Width = 32,
  parameter  int unsigned Depth = 64,
  localparam int unsigned AddrW = (Depth <= 2) ? 1 : $clog2(Depth)
) (
  input  logic             clk,
  // write port
  input  logic             wr_en,
  input  logic [AddrW-1:0] wr_addr,
  input  logic [Width-1:0] wr_data,
  // read port
  input  logic             rd_en,
  input  logic [AddrW-1:0] rd_addr,
  output logic [Width-1:0] rd_data
);

  if (Width < 1) begin : g_bad_width
    $error("ebt_ram_1r1w: Width must be at least 1");
  end
  if (Depth < 2) begin : g_bad_depth
    $error("ebt_ram_1r1w: Depth must be at least 2");
  end

  logic [Width-1:0] ram_mem[Depth];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      ram_mem[wr_addr] <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= ram_mem[rd_addr];
    end
  end

endmodule
