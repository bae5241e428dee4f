// ebt_ram_1rw: single-port synchronous RAM, ASAP7 synthesis mapping (syn/ram_asap7.f).
// Function: same ports and behaviour as the behavioural model in rtl/common. An array that
//           ebt_asap7_ram_pkg::sp_flops keeps in flops (small, or no clearly smaller tile) is
//           flops; any other is a tile of one kind of the kit's single-port fakeram macro
//           (ebt_asap7_ram_pkg::best_sp): width by
//           concatenation (unused top bits written 0), depth by banks on the upper address
//           bits, only the addressed bank enabled, read data selected by a bank index
//           registered with the read.
// Latency:  read data one cycle after ram_en && !ram_we; it holds until the next read (the
//           macro output holds while its ce_in is low or it writes, as in the macro model,
//           and the bank index register holds). A write leaves ram_rdata unchanged.
// Handshakes: none; one access per cycle.
module ebt_ram_1rw
  import ebt_asap7_ram_pkg::*;
#(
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

  if (sp_flops(Width, Depth)) begin : g_flops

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

  end else begin : g_macro

    localparam ebt_asap7_macro_e Macro = best_sp(Width, Depth);
    localparam ebt_asap7_macro_t Info = macro_info(Macro);
    localparam int unsigned MacroW = Info.width;
    localparam int unsigned MacroD = Info.depth;
    localparam int unsigned MacroAddrW = $clog2(MacroD);
    localparam int unsigned Cols = ceil_div(Width, MacroW);
    localparam int unsigned Banks = ceil_div(Depth, MacroD);
    localparam int unsigned BankW = (Banks <= 2) ? 1 : $clog2(Banks);
    localparam int unsigned TileW = Cols * MacroW;

    logic [MacroAddrW-1:0] mac_addr;  // word address inside a bank
    logic [     BankW-1:0] bank_idx;  // bank of ram_addr
    logic [     TileW-1:0] mac_wdata;  // write data padded to the tile width
    logic [     Banks-1:0] bank_ce;  // macro enable per bank
    logic [     TileW-1:0] bank_rdata                                        [Banks];
    logic [     BankW-1:0] rd_bank_q;  // bank of the last read

    // Address split: low bits inside a macro, high bits select the bank.
    if (Banks > 1) begin : g_split
      assign mac_addr = ram_addr[MacroAddrW-1:0];
      assign bank_idx = ram_addr[AddrW-1:MacroAddrW];
    end else begin : g_nosplit
      assign mac_addr = MacroAddrW'(ram_addr);
      assign bank_idx = '0;
    end

    assign mac_wdata = TileW'(ram_wdata);

    always_comb begin
      for (int unsigned b = 0; b < Banks; b++) begin
        bank_ce[b] = ram_en && (bank_idx == BankW'(b));
      end
    end

    // The bank index follows the read so that the output stays on the bank that was read.
    always_ff @(posedge clk) begin
      if (ram_en && !ram_we) begin
        rd_bank_q <= bank_idx;
      end
    end

    always_comb begin
      ram_rdata = '0;
      for (int unsigned b = 0; b < Banks; b++) begin
        if (rd_bank_q == BankW'(b)) begin
          ram_rdata = bank_rdata[b][Width-1:0];
        end
      end
    end

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      for (genvar c = 0; c < Cols; c++) begin : g_col
        case (Macro)
          FAKERAM7_64X21: begin : g_m
            fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce[b]),
              .we_in  (ram_we),
              .addr_in(mac_addr),
              .wd_in  (mac_wdata[c*MacroW+:MacroW]),
              .rd_out (bank_rdata[b][c*MacroW+:MacroW])
            );
          end
          FAKERAM7_64X25: begin : g_m
            fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce[b]),
              .we_in  (ram_we),
              .addr_in(mac_addr),
              .wd_in  (mac_wdata[c*MacroW+:MacroW]),
              .rd_out (bank_rdata[b][c*MacroW+:MacroW])
            );
          end
          FAKERAM7_64X28: begin : g_m
            fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce[b]),
              .we_in  (ram_we),
              .addr_in(mac_addr),
              .wd_in  (mac_wdata[c*MacroW+:MacroW]),
              .rd_out (bank_rdata[b][c*MacroW+:MacroW])
            );
          end
          FAKERAM7_128X64: begin : g_m
            fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce[b]),
              .we_in  (ram_we),
              .addr_in(mac_addr),
              .wd_in  (mac_wdata[c*MacroW+:MacroW]),
              .rd_out (bank_rdata[b][c*MacroW+:MacroW])
            );
          end
          FAKERAM7_256X32: begin : g_m
            fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce[b]),
              .we_in  (ram_we),
              .addr_in(mac_addr),
              .wd_in  (mac_wdata[c*MacroW+:MacroW]),
              .rd_out (bank_rdata[b][c*MacroW+:MacroW])
            );
          end
          FAKERAM7_256X34: begin : g_m
            fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce[b]),
              .we_in  (ram_we),
              .addr_in(mac_addr),
              .wd_in  (mac_wdata[c*MacroW+:MacroW]),
              .rd_out (bank_rdata[b][c*MacroW+:MacroW])
            );
          end
          FAKERAM7_2048X39: begin : g_m
            fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce[b]),
              .we_in  (ram_we),
              .addr_in(mac_addr),
              .wd_in  (mac_wdata[c*MacroW+:MacroW]),
              .rd_out (bank_rdata[b][c*MacroW+:MacroW])
            );
          end
          FAKERAM7_256X256: begin : g_m
            fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce[b]),
              .we_in  (ram_we),
              .addr_in(mac_addr),
              .wd_in  (mac_wdata[c*MacroW+:MacroW]),
              .rd_out (bank_rdata[b][c*MacroW+:MacroW])
            );
          end
          FAKERAM7_64X256: begin : g_m
            fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce[b]),
              .we_in  (ram_we),
              .addr_in(mac_addr),
              .wd_in  (mac_wdata[c*MacroW+:MacroW]),
              .rd_out (bank_rdata[b][c*MacroW+:MacroW])
            );
          end
          FAKERAM_256X128: begin : g_m
            fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce[b]),
              .we_in  (ram_we),
              .addr_in(mac_addr),
              .wd_in  (mac_wdata[c*MacroW+:MacroW]),
              .rd_out (bank_rdata[b][c*MacroW+:MacroW])
            );
          end
          FAKERAM_256X64: begin : g_m
            fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce[b]),
              .we_in  (ram_we),
              .addr_in(mac_addr),
              .wd_in  (mac_wdata[c*MacroW+:MacroW]),
              .rd_out (bank_rdata[b][c*MacroW+:MacroW])
            );
          end
          FAKERAM_32X46: begin : g_m
            fakeram_32x46 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce[b]),
              .we_in  (ram_we),
              .addr_in(mac_addr),
              .wd_in  (mac_wdata[c*MacroW+:MacroW]),
              .rd_out (bank_rdata[b][c*MacroW+:MacroW])
            );
          end
          FAKERAM_512X8: begin : g_m
            fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce[b]),
              .we_in  (ram_we),
              .addr_in(mac_addr),
              .wd_in  (mac_wdata[c*MacroW+:MacroW]),
              .rd_out (bank_rdata[b][c*MacroW+:MacroW])
            );
          end
          FAKERAM_64X20: begin : g_m
            fakeram_64x20 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce[b]),
              .we_in  (ram_we),
              .addr_in(mac_addr),
              .wd_in  (mac_wdata[c*MacroW+:MacroW]),
              .rd_out (bank_rdata[b][c*MacroW+:MacroW])
            );
          end
          FAKERAM_64X22: begin : g_m
            fakeram_64x22 u_macro (
              .clk    (clk),
              .ce_in  (bank_ce[b]),
              .we_in  (ram_we),
              .addr_in(mac_addr),
              .wd_in  (mac_wdata[c*MacroW+:MacroW]),
              .rd_out (bank_rdata[b][c*MacroW+:MacroW])
            );
          end
          default:
          begin : g_none
            $error("ebt_ram_1rw: no single-port macro selected");
          end
        endcase
      end
    end

  end

endmodule
