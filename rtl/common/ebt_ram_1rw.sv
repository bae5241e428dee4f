// ebt_ram_1rw: single-port synchronous RAM, technology wrapper.
// Function: behavioural model of a single-port macro (ASAP7 fakeram: no write mask). The
//           synthesis mapping to the kit's macros replaces the body, not the ports.
// Latency:  read data one cycle after ram_en && !ram_we; it holds until the next read.
//           A write leaves ram_rdata unchanged.
// Handshakes: none; one access per cycle.
module ebt_ram_1rw #(
  parameter  int unsigned Width = 32,
  parameter  int unsigned Depth = 64,
  localparam int unsigned AddrW = (Depth <= 2) ? 1 : $clog2(Depth)
) (
  input  logic             clk,
  // access port
  input  logic             ram_en,
  input  logic             ram_we,
  input  logic [AddrW-1:0] ram_addr,
  input  logic [Width-1:0] ram_wdata,
  output logic [Width-1:0] ram_rdata
);

  if (Width < 1) begin : g_bad_width
    $error("ebt_ram_1rw: Width must be at least 1");
  end
  if (Depth < 2) begin : g_bad_depth
    $error("ebt_ram_1rw: Depth must be at least 2");
  end

  logic [Width-1:0] ram_mem[Depth];

  always_ff @(posedge clk) begin
    if (ram_en && ram_we) begin
      ram_mem[ram_addr] <= ram_wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_en && !ram_we) begin
      ram_rdata <= ram_mem[ram_addr];
    end
  end

endmodule
