// ebt_ram_1r1w: one-read one-write synchronous RAM on one clock, technology wrapper.
// Function: behavioural model: ebt_ram_1r1w_2c with both clocks on clk. Synthesis maps
//           small instances to flops and others to the kit's 1R1W register files (the
//           mapping's page gives the rule). A read of the address written in the same cycle
//           returns the old word.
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

  // Width and Depth are checked by the instance below.
  ebt_ram_1r1w_2c #(
    .Width(Width),
    .Depth(Depth)
  ) u_ram (
    .wr_clk (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_clk (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
  );

endmodule
