// ebt_stats_bank: one bank of 64-bit counters in a 1R1W RAM, updated by read-modify-write.
// Function: an entry holds Cnts counters. Each update adds Cnts increments to one entry:
//           s0 reads the RAM, s1 adds, s2 writes. An update of an entry still in s2 (not yet
//           written) or written in the cycle of the update's own read (s3) takes that result
//           instead of the RAM word, so back-to-back updates of one entry are never lost.
//           After reset a sweep writes zero into every entry (clr_busy high meanwhile). Each
//           entry carries a fresh flag beside its counters. An update with upd_fresh_s0
//           (reset scrub still to pass the entry) adds to zero unless the entry is already
//           fresh, and sets the flag; an update with upd_clr_s0 (the scrub's clear) writes
//           zero unless the entry is fresh, and clears the flag; both forward like any other.
// Latency:  update in s0 to the entry's new value on upd_sum_s2: 2 cycles; the new value is in
//           the RAM from the next cycle on. One update per cycle sustained.
// Handshakes: none; the caller presents at most one update per cycle and none while
//           clr_busy is high.
module ebt_stats_bank
  import ebt_stats_pkg::*;
#(
  parameter  int unsigned Entries = 64,
  parameter  int unsigned Cnts    = 1,
  localparam int unsigned IdxW    = (Entries <= 2) ? 1 : $clog2(Entries),
  localparam int unsigned IncsW   = Cnts * INC_W,
  localparam int unsigned WordW   = Cnts * CNT_W,
  localparam int unsigned RamW    = WordW + 1,
  // A bank of fewer entries than the smallest register file still takes its rows.
  localparam int unsigned RamRows = (Entries < BANK_MIN_ROWS) ? BANK_MIN_ROWS : Entries,
  localparam int unsigned RamIdxW = (RamRows <= 2) ? 1 : $clog2(RamRows)
) (
  input  logic             clk,
  input  logic             rst_n,
  // update (s0)
  input  logic             upd_valid_s0,
  input  logic [ IdxW-1:0] upd_idx_s0,
  input  logic [IncsW-1:0] upd_inc_s0,
  input  logic             upd_clr_s0,
  input  logic             upd_fresh_s0,
  // entry after the update (s2)
  output logic [WordW-1:0] upd_sum_s2,
  // reset sweep in progress
  output logic             clr_busy
);

  localparam int unsigned HalfW = CNT_W / 2;

  if (Entries < 2) begin : g_bad_entries
    $error("ebt_stats_bank: Entries must be at least 2");
  end
  if (INC_W > HalfW) begin : g_bad_inc
    $error("ebt_stats_bank: an increment must fit the low half of a counter");
  end

  // ---------------------------------------------------------------------------------------
  // Reset sweep: write zero into every entry once
  // ---------------------------------------------------------------------------------------
  logic [IdxW-1:0] clr_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_busy <= 1'b1;
      clr_idx  <= '0;
    end else if (clr_busy) begin
      clr_idx <= clr_idx + 1'b1;
      if (clr_idx == IdxW'(Entries - 1)) begin
        clr_busy <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Pipeline control: valid bits, indices and forwarding hits
  // ---------------------------------------------------------------------------------------
  logic             upd_valid_s1;
  logic             upd_valid_s2;
  logic [ IdxW-1:0] upd_idx_s1;
  logic [ IdxW-1:0] upd_idx_s2;
  logic [IncsW-1:0] upd_inc_s1;
  logic             upd_clr_s1;
  logic             upd_fresh_s1;
  logic [ RamW-1:0] upd_word_s2;
  logic [ RamW-1:0] upd_word_s3;
  // The update in s0 meets the one now in s1 again in s2 (fwd_s2) and the one now in s2
  // again in s3 (fwd_s3); both compares are made here, from flops, and registered.
  logic             fwd_s2_s0;
  logic             fwd_s3_s0;
  logic             fwd_s2_s1;
  logic             fwd_s3_s1;

  assign fwd_s2_s0 = upd_valid_s1 && (upd_idx_s1 == upd_idx_s0);
  assign fwd_s3_s0 = upd_valid_s2 && (upd_idx_s2 == upd_idx_s0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_s1 <= 1'b0;
      upd_valid_s2 <= 1'b0;
    end else begin
      upd_valid_s1 <= upd_valid_s0;
      upd_valid_s2 <= upd_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (upd_valid_s0) begin
      upd_idx_s1   <= upd_idx_s0;
      upd_inc_s1   <= upd_inc_s0;
      upd_clr_s1   <= upd_clr_s0;
      upd_fresh_s1 <= upd_fresh_s0;
      fwd_s2_s1    <= fwd_s2_s0;
      fwd_s3_s1    <= fwd_s3_s0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Counter RAM
  // ---------------------------------------------------------------------------------------
  logic            ram_wr_en;
  logic [IdxW-1:0] ram_wr_addr;
  // RAM word: the counters, then the fresh flag on top.
  logic [RamW-1:0] ram_wr_data;
  logic [RamW-1:0] ram_rd_data;

  assign ram_wr_en   = clr_busy || upd_valid_s2;
  assign ram_wr_addr = clr_busy ? clr_idx : upd_idx_s2;
  assign ram_wr_data = clr_busy ? '0 : upd_word_s2;

  // Rows at and above Entries are never addressed (the sweep clears only the entries).
  ebt_ram_1r1w #(
    .Width(RamW),
    .Depth(RamRows)
  ) u_ram (
    .clk    (clk),
    .wr_en  (ram_wr_en),
    .wr_addr(RamIdxW'(ram_wr_addr)),
    .wr_data(ram_wr_data),
    .rd_en  (upd_valid_s0),
    .rd_addr(RamIdxW'(upd_idx_s0)),
    .rd_data(ram_rd_data)
  );

  // ---------------------------------------------------------------------------------------
  // s1: forwarding and add. Carry select: the high half and the high half plus one are
  // formed beside the 32-bit low add, which picks one with its carry. A scrub clear or a
  // fresh update of an entry that is not yet fresh starts from zero (an AND before the add).
  // ---------------------------------------------------------------------------------------
  logic [ RamW-1:0] word_s1;
  logic [WordW-1:0] base_s1;
  logic             keep_s1;
  logic [WordW-1:0] sum_s1;
  logic             fresh_s1;

  always_comb begin
    if (fwd_s2_s1) begin
      word_s1 = upd_word_s2;
    end else if (fwd_s3_s1) begin
      word_s1 = upd_word_s3;
    end else begin
      word_s1 = ram_rd_data;
    end
  end

  assign keep_s1  = word_s1[WordW] || !(upd_clr_s1 || upd_fresh_s1);
  assign base_s1  = keep_s1 ? word_s1[WordW-1:0] : '0;
  assign fresh_s1 = upd_fresh_s1 || (word_s1[WordW] && !upd_clr_s1);

  always_comb begin
    for (int c = 0; c < Cnts; c++) begin
      logic [  HalfW:0] lo_sum;
      logic [HalfW-1:0] hi_base;
      lo_sum = {1'b0, base_s1[c*CNT_W+:HalfW]} + (HalfW + 1)'(upd_inc_s1[c*INC_W+:INC_W]);
      hi_base = base_s1[c*CNT_W+HalfW+:HalfW];
      sum_s1[c*CNT_W+:CNT_W] = {lo_sum[HalfW] ? hi_base + 1'b1 : hi_base, lo_sum[HalfW-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (upd_valid_s1) begin
      upd_idx_s2  <= upd_idx_s1;
      upd_word_s2 <= {fresh_s1, sum_s1};
    end
  end

  assign upd_sum_s2 = upd_word_s2[WordW-1:0];

  // s3: the word written last cycle, for an update whose read met that write.
  always_ff @(posedge clk) begin
    if (upd_valid_s2) begin
      upd_word_s3 <= upd_word_s2;
    end
  end

endmodule
