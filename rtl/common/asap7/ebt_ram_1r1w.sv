// ebt_ram_1r1w: one-read one-write synchronous RAM, ASAP7 synthesis mapping (syn/ram_asap7.f).
// Function: same ports and behaviour as the behavioural model in rtl/common. An array that
//           ebt_asap7_ram_pkg::rf_flops keeps in flops (small, or no clearly smaller tile) is
//           flops; any other is a tile of one kind of the kit's 1R1W fakeregfile macro
//           (ebt_asap7_ram_pkg::best_rf), both macro clocks on
//           clk: width by concatenation, depth by banks on the upper address bits. Each bank
//           has its own read and write port, so a read and a write in different banks or in
//           the same bank proceed together: there is no bank conflict. The read data is
//           selected by a bank index registered with the read.
// Latency:  rd_data one cycle after rd_en; it holds until the next read. A read of the
//           address written in the same cycle returns the old word (as the macro model).
// Handshakes: none; one read and one write per cycle.
module ebt_ram_1r1w
  import ebt_asap7_ram_pkg::*;
#(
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

  if (rf_flops(Width, Depth)) begin : g_flops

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

  end else begin : g_macro

    localparam ebt_asap7_macro_e Macro = best_rf(Width, Depth);
    localparam ebt_asap7_macro_t Info = macro_info(Macro);
    localparam int unsigned MacroW = Info.width;
    localparam int unsigned MacroD = Info.depth;
    localparam int unsigned MacroAddrW = $clog2(MacroD);
    localparam int unsigned Cols = ceil_div(Width, MacroW);
    localparam int unsigned Banks = ceil_div(Depth, MacroD);
    localparam int unsigned BankW = (Banks <= 2) ? 1 : $clog2(Banks);
    localparam int unsigned TileW = Cols * MacroW;

    logic [MacroAddrW-1:0] mac_waddr;  // write word address inside a bank
    logic [MacroAddrW-1:0] mac_raddr;  // read word address inside a bank
    logic [     BankW-1:0] wr_bank;  // bank of wr_addr
    logic [     BankW-1:0] rd_bank;  // bank of rd_addr
    logic [     TileW-1:0] mac_wdata;  // write data padded to the tile width
    logic [     Banks-1:0] bank_wen;  // macro write enable per bank
    logic [     Banks-1:0] bank_ren;  // macro read enable per bank
    logic [     TileW-1:0] bank_rdata                                        [Banks];
    logic [     BankW-1:0] rd_bank_q;  // bank of the last read

    // Address split: low bits inside a macro, high bits select the bank.
    if (Banks > 1) begin : g_split
      assign mac_waddr = wr_addr[MacroAddrW-1:0];
      assign mac_raddr = rd_addr[MacroAddrW-1:0];
      assign wr_bank   = wr_addr[AddrW-1:MacroAddrW];
      assign rd_bank   = rd_addr[AddrW-1:MacroAddrW];
    end else begin : g_nosplit
      assign mac_waddr = MacroAddrW'(wr_addr);
      assign mac_raddr = MacroAddrW'(rd_addr);
      assign wr_bank   = '0;
      assign rd_bank   = '0;
    end

    assign mac_wdata = TileW'(wr_data);

    always_comb begin
      for (int unsigned b = 0; b < Banks; b++) begin
        bank_wen[b] = wr_en && (wr_bank == BankW'(b));
        bank_ren[b] = rd_en && (rd_bank == BankW'(b));
      end
    end

    // The bank index follows the read so that the output stays on the bank that was read.
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_bank_q <= rd_bank;
      end
    end

    always_comb begin
      rd_data = '0;
      for (int unsigned b = 0; b < Banks; b++) begin
        if (rd_bank_q == BankW'(b)) begin
          rd_data = bank_rdata[b][Width-1:0];
        end
      end
    end

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      for (genvar c = 0; c < Cols; c++) begin : g_col
        case (Macro)
          FAKEREGFILE_128X64: begin : g_m
            fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (bank_wen[b]),
              .waddr_in (mac_waddr),
              .wdata_in (mac_wdata[c*MacroW+:MacroW]),
              .wmask_in ({MacroW{1'b1}}),
              .rclk     (clk),
              .ren_in   (bank_ren[b]),
              .raddr_in (mac_raddr),
              .rdata_out(bank_rdata[b][c*MacroW+:MacroW])
            );
          end
          FAKEREGFILE_32X46: begin : g_m
            fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (bank_wen[b]),
              .waddr_in (mac_waddr),
              .wdata_in (mac_wdata[c*MacroW+:MacroW]),
              .wmask_in ({MacroW{1'b1}}),
              .rclk     (clk),
              .ren_in   (bank_ren[b]),
              .raddr_in (mac_raddr),
              .rdata_out(bank_rdata[b][c*MacroW+:MacroW])
            );
          end
          FAKEREGFILE_64X64: begin : g_m
            fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (bank_wen[b]),
              .waddr_in (mac_waddr),
              .wdata_in (mac_wdata[c*MacroW+:MacroW]),
              .wmask_in ({MacroW{1'b1}}),
              .rclk     (clk),
              .ren_in   (bank_ren[b]),
              .raddr_in (mac_raddr),
              .rdata_out(bank_rdata[b][c*MacroW+:MacroW])
            );
          end
          default:
          begin : g_none
            $error("ebt_ram_1r1w: no register-file macro selected");
          end
        endcase
      end
    end

  end

endmodule
