// ebt_ram_1r1w: one-read one-write synchronous RAM, ASAP7 synthesis mapping (syn/ram_asap7.f).
// Function: same ports and behaviour as the behavioural model in rtl/common. The mapping is
//           that of ebt_ram_1r1w_2c with both clocks on clk: an array that
//           ebt_asap7_ram_pkg::rf_flops keeps in flops (small, or no clearly smaller tile) is
//           flops; any other is a tile of one kind of the kit's 1R1W fakeregfile macro
//           (ebt_asap7_ram_pkg::best_rf): width by concatenation, depth by banks on the upper
//           address bits. Each bank has its own read and write port, so a read and a write in
//           different banks or in the same bank proceed together: there is no bank conflict.
// Latency:  rd_data one cycle after rd_en; it holds until the next read. A read of the
//           address written in the same cycle returns the old word (as the macro model).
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
