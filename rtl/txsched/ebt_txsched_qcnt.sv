// ebt_txsched_qcnt: cached packets per queue of one port's scheduler, in RAMs.
// Function: the count of queue q is A[q] - D[q] modulo 2^Width: A counts announcements and
//           is written only by port S (availability +1), D counts packet grants and is
//           written by port G (-1 of the count), so the availability and the grant of one
//           cycle each have an array to write. A configuration (port S) sets both entries to
//           zero; D's write port is then free (the caller grants nothing in the cycle before:
//           its read cycle). Each array is kept in three ebt_ram_1r1w copies, Pack entries
//           per word, one per reader: port S, port G (grant) and port H (charge). A reader
//           asks one cycle ahead (x_rd, x_rq) and gets the count before this cycle's writes
//           (x_cnt); a write updates one entry of a word read by its port and writes the
//           word into the array's three copies, so the entries of every configured queue
//           agree in all copies. A word written in the cycle of a read of it is forwarded to
//           that read. A flop bitmap nz holds count != 0. Each cached packet's large-send
//           flag is kept in a ring of 2^(Width-1) entries per queue, entry A mod 2^(Width-1)
//           written by the availability with its A word (two copies: ports S and G); port G
//           gives the flag of the packet after the one it counts down (entry D + 1).
// Latency:  counts one cycle after the read; writes and nz visible in the next cycle.
// Handshakes: none; one read per port and one write per array per cycle.
module ebt_txsched_qcnt #(
  parameter  int unsigned Width = 5,
  parameter  int unsigned Depth = 1024,
  parameter  int unsigned Pack  = 8,
  localparam int unsigned AddrW = (Depth <= 2) ? 1 : $clog2(Depth)
) (
  input  logic             clk,
  input  logic             rst_n,
  // Port S: availability or configuration, read one cycle ahead
  input  logic             s_rd,
  input  logic [AddrW-1:0] s_rq,
  output logic [Width-1:0] s_cnt,
  input  logic             s_inc,      // this cycle: +1 on the entry read
  input  logic             s_tso,      // ... the announced packet is a large send
  input  logic             s_clr,      // this cycle: count of the entry read zero (no g_dec)
  // Port G: grant, read in stage B
  input  logic             g_rd,
  input  logic [AddrW-1:0] g_rq,
  output logic [Width-1:0] g_cnt,
  output logic             g_nxt_tso,  // the next packet after the one granted is a large send
  input  logic             g_dec,      // this cycle (stage C): -1 on the entry read
  // Port H: charge, read on entry
  input  logic             h_rd,
  input  logic [AddrW-1:0] h_rq,
  output logic [Width-1:0] h_cnt,
  // Count not zero, per queue
  output logic [Depth-1:0] nz
);

  localparam int unsigned Words = Depth / Pack;
  localparam int unsigned WordW = Width * Pack;
  localparam int unsigned OffW = (Pack <= 1) ? 1 : $clog2(Pack);
  localparam int unsigned WAddrW = (Words <= 2) ? 1 : $clog2(Words);
  localparam int unsigned NumPort = 3;
  localparam int unsigned PS = 0;
  localparam int unsigned PG = 1;
  localparam int unsigned PH = 2;
  localparam int unsigned FlagN = 1 << (Width - 1);  // flags per queue: the count's range
  localparam int unsigned FlagW = FlagN * Pack;  // flag word

  if ((Depth & (Depth - 1)) != 0 || (Pack & (Pack - 1)) != 0 || Words < 2) begin : g_bad_geom
    $error("ebt_txsched_qcnt: Depth and Pack must be powers of two, Depth / Pack at least 2");
  end

  function automatic logic [WAddrW-1:0] word_of(logic [AddrW-1:0] q);
    return WAddrW'(q >> $clog2(Pack));
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the word bits of the queue number
  function automatic logic [OffW-1:0] off_of(logic [AddrW-1:0] q);
    return (Pack <= 1) ? '0 : OffW'(q);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [Width-1:0] entry_of(logic [WordW-1:0] w, logic [AddrW-1:0] q);
    return w[off_of(q)*Width+:Width];
  endfunction

  // ------------------------------------------------------------------ reads
  logic rd[NumPort];
  logic [AddrW-1:0] rq[NumPort];
  logic [AddrW-1:0] q1[NumPort];  // entry read last cycle
  logic a_fwd[NumPort];  // its A word was written in the read cycle
  logic d_fwd[NumPort];
  logic [WordW-1:0] a_ram[NumPort];
  logic [WordW-1:0] d_ram[NumPort];
  logic [WordW-1:0] a_word[NumPort];
  logic [WordW-1:0] d_word[NumPort];
  logic [Width-1:0] a_ent[NumPort];
  logic [Width-1:0] d_ent[NumPort];
  logic [Width-1:0] cnt[NumPort];
  logic [FlagW-1:0] f_ram[2];  // flag words of ports S and G
  logic [FlagW-1:0] f_word[2];
  logic [FlagW-1:0] f_new;
  logic [FlagW-1:0] f_new_q;

  // ------------------------------------------------------------------ writes
  logic a_wr;  // S writes the A word of its entry this cycle
  logic d_wr;  // G (or S clearing) writes a D word this cycle
  logic [WAddrW-1:0] d_wa;  // ... of this word
  logic [WordW-1:0] a_new;
  logic [WordW-1:0] d_new;
  logic [WordW-1:0] a_new_q;  // the words written last cycle
  logic [WordW-1:0] d_new_q;

  assign rd[PS] = s_rd;
  assign rq[PS] = s_rq;
  assign rd[PG] = g_rd;
  assign rq[PG] = g_rq;
  assign rd[PH] = h_rd;
  assign rq[PH] = h_rq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPort; p++) begin
        a_fwd[p] <= 1'b0;
        d_fwd[p] <= 1'b0;
      end
    end else begin
      for (int p = 0; p < NumPort; p++) begin
        a_fwd[p] <= rd[p] && a_wr && word_of(rq[p]) == word_of(q1[PS]);
        d_fwd[p] <= rd[p] && d_wr && word_of(rq[p]) == d_wa;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPort; p++) begin
      if (rd[p]) q1[p] <= rq[p];
    end
    if (a_wr) a_new_q <= a_new;
    if (a_wr) f_new_q <= f_new;
    if (d_wr) d_new_q <= d_new;
  end

  for (genvar p = 0; p < NumPort; p++) begin : g_port
    ebt_ram_1r1w #(
      .Width(WordW),
      .Depth(Words)
    ) u_ram_a (
      .clk    (clk),
      .wr_en  (a_wr),
      .wr_addr(word_of(q1[PS])),
      .wr_data(a_new),
      .rd_en  (rd[p]),
      .rd_addr(word_of(rq[p])),
      .rd_data(a_ram[p])
    );

    ebt_ram_1r1w #(
      .Width(WordW),
      .Depth(Words)
    ) u_ram_d (
      .clk    (clk),
      .wr_en  (d_wr),
      .wr_addr(d_wa),
      .wr_data(d_new),
      .rd_en  (rd[p]),
      .rd_addr(word_of(rq[p])),
      .rd_data(d_ram[p])
    );

    assign a_word[p] = a_fwd[p] ? a_new_q : a_ram[p];
    assign d_word[p] = d_fwd[p] ? d_new_q : d_ram[p];
    assign a_ent[p]  = entry_of(a_word[p], q1[p]);
    assign d_ent[p]  = entry_of(d_word[p], q1[p]);
    assign cnt[p]    = a_ent[p] - d_ent[p];
  end

  // Flags: written with the A word (same address, same forward), read by ports S and G.
  for (genvar p = 0; p < 2; p++) begin : g_flag
    ebt_ram_1r1w #(
      .Width(FlagW),
      .Depth(Words)
    ) u_ram_f (
      .clk    (clk),
      .wr_en  (a_wr),
      .wr_addr(word_of(q1[PS])),
      .wr_data(f_new),
      .rd_en  (rd[p]),
      .rd_addr(word_of(rq[p])),
      .rd_data(f_ram[p])
    );

    assign f_word[p] = a_fwd[p] ? f_new_q : f_ram[p];
  end

  // The announced packet's flag goes to entry A mod FlagN of its queue; a clear writes the
  // word back unchanged (a cached packet's entry is always written after the configuration).
  logic [Width-2:0] s_slot;
  logic [Width-2:0] g_slot;
  logic [FlagN-1:0] g_flags;

  assign s_slot    = a_ent[PS][Width-2:0];
  assign g_slot    = d_ent[PG][Width-2:0] + 1'b1;
  assign g_flags   = f_word[PG][off_of(q1[PG])*FlagN+:FlagN];
  assign g_nxt_tso = g_flags[g_slot];

  always_comb begin
    f_new = f_word[PS];
    if (s_inc) f_new[off_of(q1[PS])*FlagN+32'(s_slot)] = s_tso;
  end

  assign s_cnt = cnt[PS];
  assign g_cnt = cnt[PG];
  assign h_cnt = cnt[PH];

  // Port S adds one to A of its entry or clears A and D of it; port G adds one to D.
  assign a_wr  = s_inc || s_clr;
  assign d_wr  = g_dec || s_clr;
  assign d_wa  = s_clr ? word_of(q1[PS]) : word_of(q1[PG]);

  always_comb begin
    a_new                              = a_word[PS];
    a_new[off_of(q1[PS])*Width+:Width] = s_clr ? '0 : a_ent[PS] + 1'b1;
    if (s_clr) begin
      d_new                              = d_word[PS];
      d_new[off_of(q1[PS])*Width+:Width] = '0;
    end else begin
      d_new                              = d_word[PG];
      d_new[off_of(q1[PG])*Width+:Width] = d_ent[PG] + 1'b1;
    end
  end

  // ------------------------------------------------------------------ count not zero
  // Configuration first, then the grant (with an availability of its queue in the same cycle
  // folded in), then the availability.
  logic [Width-1:0] g_after;

  assign g_after = g_cnt - 1'b1 + Width'(s_inc && q1[PS] == q1[PG]);

  // Written bit by bit from one-hot decodes of the two entries (first match wins:
  // configuration, grant, availability).
  logic [Depth-1:0] oh_s;
  logic [Depth-1:0] oh_g;

  ebt_txsched_dec #(
    .N(Depth)
  ) u_dec_s (
    .en (s_inc || s_clr),
    .idx(q1[PS]),
    .oh (oh_s)
  );

  ebt_txsched_dec #(
    .N(Depth)
  ) u_dec_g (
    .en (g_dec),
    .idx(q1[PG]),
    .oh (oh_g)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nz <= '0;
    end else begin
      for (int q = 0; q < Depth; q++) begin
        if (oh_s[q] && s_clr) begin
          nz[q] <= 1'b0;
        end else if (oh_g[q]) begin
          nz[q] <= (g_after != '0);
        end else if (oh_s[q]) begin
          nz[q] <= 1'b1;
        end
      end
    end
  end

endmodule
