// ebt_txsched_qtab: per-queue table of one port's scheduler in two RAM copies.
// Function: Depth entries of Width bits, Pack entries per RAM word, in two ebt_ram_1r1w
//           copies of equal content: read port S (availability, configuration) reads one,
//           read port G (grant) the other. A write of entry w_q takes the word from port S's
//           read of the same entry in its cycle (s_q == w_q, s_en), merges the new entry
//           into it and writes the word into both copies in the next cycle. Port S's read of
//           that word issued in the write cycle returns the written word (forward); port G
//           must not read the written entry in the write cycle (checker), its other entries
//           are unchanged in the RAM's word.
// Latency:  reads one cycle. An entry written in cycle t (w_en) is read as new by reads
//           issued from t + 1 (port G: t + 2); a read issued in t returns the entry before.
// Handshakes: none; one S read, one G read and one write request per cycle.
module ebt_txsched_qtab #(
  parameter  int unsigned Width = 10,
  parameter  int unsigned Depth = 1024,
  parameter  int unsigned Pack  = 8,
  localparam int unsigned AddrW = (Depth <= 2) ? 1 : $clog2(Depth)
) (
  input  logic             clk,
  input  logic             rst_n,
  // Read port S (one cycle)
  input  logic             s_en,
  input  logic [AddrW-1:0] s_q,
  output logic [Width-1:0] s_data,
  // Read port G (one cycle)
  input  logic             g_en,
  input  logic [AddrW-1:0] g_q,
  output logic [Width-1:0] g_data,
  // Write request (needs s_en with s_q == w_q in the same cycle)
  input  logic             w_en,
  input  logic [AddrW-1:0] w_q,
  input  logic [Width-1:0] w_data
);

  localparam int unsigned Words = Depth / Pack;
  localparam int unsigned WordW = Width * Pack;
  localparam int unsigned OffW = (Pack <= 1) ? 1 : $clog2(Pack);
  localparam int unsigned WAddrW = (Words <= 2) ? 1 : $clog2(Words);

  if ((Depth & (Depth - 1)) != 0 || (Pack & (Pack - 1)) != 0 || Words < 2) begin : g_bad_geom
    $error("ebt_txsched_qtab: Depth and Pack must be powers of two, Depth / Pack at least 2");
  end

  function automatic logic [WAddrW-1:0] word_of(logic [AddrW-1:0] q);
    return WAddrW'(q >> $clog2(Pack));
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the word bits of the queue number
  function automatic logic [OffW-1:0] off_of(logic [AddrW-1:0] q);
    return (Pack <= 1) ? '0 : OffW'(q);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------------ request registers
  logic              wr_v;  // write of the merged word this cycle
  logic [ AddrW-1:0] wr_q;  // ... of this entry
  logic [WAddrW-1:0] wr_wa;
  logic [  OffW-1:0] wr_off;
  logic [ Width-1:0] wr_d;
  logic [  OffW-1:0] s_off;  // entry of the word read last cycle
  logic [  OffW-1:0] g_off;
  logic              s_fwd;  // the word read last cycle was written in that cycle
  logic [ WordW-1:0] m_word;  // merged word written this cycle
  logic [ WordW-1:0] m_q;  // the word written last cycle

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_v  <= 1'b0;
      s_fwd <= 1'b0;
    end else begin
      wr_v  <= w_en;
      s_fwd <= s_en && wr_v && word_of(s_q) == wr_wa;
    end
  end

  always_ff @(posedge clk) begin
    if (w_en) begin
      wr_q <= w_q;
      wr_d <= w_data;
    end
    if (s_en) s_off <= off_of(s_q);
    if (g_en) g_off <= off_of(g_q);
    if (wr_v) m_q <= m_word;
  end

  assign wr_wa  = word_of(wr_q);
  assign wr_off = off_of(wr_q);

  // ------------------------------------------------------------------ RAM copies
  logic [WordW-1:0] s_ram;
  logic [WordW-1:0] g_ram;
  logic [WordW-1:0] s_word;

  ebt_ram_1r1w #(
    .Width(WordW),
    .Depth(Words)
  ) u_ram_s (
    .clk    (clk),
    .wr_en  (wr_v),
    .wr_addr(wr_wa),
    .wr_data(m_word),
    .rd_en  (s_en),
    .rd_addr(word_of(s_q)),
    .rd_data(s_ram)
  );

  ebt_ram_1r1w #(
    .Width(WordW),
    .Depth(Words)
  ) u_ram_g (
    .clk    (clk),
    .wr_en  (wr_v),
    .wr_addr(wr_wa),
    .wr_data(m_word),
    .rd_en  (g_en),
    .rd_addr(word_of(g_q)),
    .rd_data(g_ram)
  );

  assign s_word = s_fwd ? m_q : s_ram;

  // The write's word is port S's read of the write cycle (the same entry, so the same word).
  always_comb begin
    m_word                      = s_word;
    m_word[wr_off*Width+:Width] = wr_d;
  end

  assign s_data = s_word[s_off*Width+:Width];
  assign g_data = g_ram[g_off*Width+:Width];

endmodule
