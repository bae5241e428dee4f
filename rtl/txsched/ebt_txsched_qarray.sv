// ebt_txsched_qarray: per-queue flop array split into banks of at most 4,096 bits.
// Function: Depth entries of Width bits with NumRd combinational read ports and three
//           write ports; when write ports hit one entry in a cycle, port c wins over b,
//           b over a; a flag per entry that is high when the entry is not zero.
//           No reset: every entry is written before it is used.
// Latency:  reads combinational; writes visible the next cycle.
// Handshakes: none.
module ebt_txsched_qarray #(
  parameter  int unsigned Width = 5,
  parameter  int unsigned Depth = 1024,
  parameter  int unsigned NumRd = 4,
  localparam int unsigned AddrW = (Depth <= 2) ? 1 : $clog2(Depth)
) (
  input  logic             clk,
  // Reads
  input  logic [AddrW-1:0] rd_addr[NumRd],
  output logic [Width-1:0] rd_data[NumRd],
  output logic [Depth-1:0] rd_nz,           // entry not zero
  // Writes
  input  logic             wa_en,
  input  logic [AddrW-1:0] wa_addr,
  input  logic [Width-1:0] wa_data,
  input  logic             wb_en,
  input  logic [AddrW-1:0] wb_addr,
  input  logic [Width-1:0] wb_data,
  input  logic             wc_en,
  input  logic [AddrW-1:0] wc_addr,
  input  logic [Width-1:0] wc_data
);

  // Banks: the smallest power of two keeping each bank within 4,096 bits.
  function automatic int unsigned num_banks(int unsigned w, int unsigned d);
    int unsigned b;
    b = 1;
    while ((w * d) / b > 4096) b = b * 2;
    return b;
  endfunction

  localparam int unsigned Banks = num_banks(Width, Depth);
  localparam int unsigned BankD = Depth / Banks;
  localparam int unsigned BankLg = $clog2(Banks);
  localparam int unsigned LowW = (BankD <= 2) ? 1 : $clog2(BankD);

  if ((Depth & (Depth - 1)) != 0 || Depth < 2) begin : g_bad_depth
    $error("ebt_txsched_qarray: Depth must be a power of two");
  end

  logic [Width-1:0] bank_rd[Banks][NumRd];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic [Width-1:0] mem[BankD];

    function automatic logic in_bank(logic [AddrW-1:0] a);
      return (Banks == 1) || ((int'(a) >> $clog2(BankD)) == b);
    endfunction

    always_ff @(posedge clk) begin
      if (wa_en && in_bank(wa_addr)) mem[LowW'(wa_addr)] <= wa_data;
      if (wb_en && in_bank(wb_addr)) mem[LowW'(wb_addr)] <= wb_data;
      if (wc_en && in_bank(wc_addr)) mem[LowW'(wc_addr)] <= wc_data;
    end

    for (genvar r = 0; r < NumRd; r++) begin : g_rd
      assign bank_rd[b][r] = mem[LowW'(rd_addr[r])];
    end

    for (genvar e = 0; e < BankD; e++) begin : g_nz
      assign rd_nz[b*BankD+e] = (mem[e] != '0);
    end
  end

  for (genvar r = 0; r < NumRd; r++) begin : g_rd_mux
    if (Banks == 1) begin : g_one
      assign rd_data[r] = bank_rd[0][r];
    end else begin : g_many
      assign rd_data[r] = bank_rd[rd_addr[r][AddrW-1-:BankLg]][r];
    end
  end

endmodule
