// ebt_bitmap_rr: hierarchical bitmap round-robin search, one grant per cycle.
// Function: N requesters in a flop bitmap of Words words of Ways bits and a Words-bit
//           summary of non-empty words. The search grants the next set bit after the last
//           grant, cyclically: inside the current word while it has bits above the last
//           grant, otherwise the lowest bit of the next non-empty word, which a registered
//           summary search has found the cycle before. A granted bit is cleared at grant;
//           the user sets it again while the requester stays eligible. Set wins over clear.
// Latency:  set at edge t, grant registered at edge t+2 at the earliest.
// Handshakes: grant_valid/grant_ready on the registered grant; one grant per cycle while
//           requests are set (a bubble only when the pre-computed next word emptied).
module ebt_bitmap_rr #(
  parameter  int unsigned N    = 1024,
  parameter  int unsigned Ways = 32,
  localparam int unsigned IdxW = (N <= 2) ? 1 : $clog2(N)
) (
  input  logic            clk,
  input  logic            rst_n,
  // eligibility updates
  input  logic            set_valid,
  input  logic [IdxW-1:0] set_idx,
  input  logic            clr_valid,
  input  logic [IdxW-1:0] clr_idx,
  // grant
  output logic            grant_valid,
  input  logic            grant_ready,
  output logic [IdxW-1:0] grant_idx
);

  localparam int unsigned WayN = (N < Ways) ? N : Ways;
  localparam int unsigned Words = N / WayN;
  localparam int unsigned WayW = (WayN <= 2) ? 1 : $clog2(WayN);
  localparam int unsigned WordW = (Words <= 2) ? 1 : $clog2(Words);

  if ((N & (N - 1)) != 0 || N < 2) begin : g_bad_n
    $error("ebt_bitmap_rr: N must be a power of two, at least 2");
  end
  if ((Ways & (Ways - 1)) != 0) begin : g_bad_ways
    $error("ebt_bitmap_rr: Ways must be a power of two");
  end

  logic [ WayN-1:0] bm_word                                                      [Words];
  logic [Words-1:0] bm_summary;
  logic [WordW-1:0] cur_word;  // word of the last grant
  logic [ WayW-1:0] cur_bit;  // bit of the last grant
  logic [WordW-1:0] next_word;  // next non-empty word after cur_word, registered
  logic             next_word_ok;

  // -------------------------------------------------------------- candidate selection
  logic [ WayN-1:0] above_mask;
  logic [ WayN-1:0] cur_above;
  logic             cur_found;
  logic [ WayW-1:0] cur_pick;
  logic [ WayN-1:0] nxt_bits;
  logic             nxt_found;
  logic [ WayW-1:0] nxt_pick;
  logic             cand_valid;
  logic [WordW-1:0] cand_word;
  logic [ WayW-1:0] cand_bit;
  logic             grant_load;

  always_comb begin
    for (int b = 0; b < WayN; b++) begin
      above_mask[b] = (b > int'(cur_bit));
    end
  end

  assign cur_above = bm_word[cur_word] & above_mask;
  assign nxt_bits  = bm_word[next_word];

  ebt_prio_enc #(
    .N(WayN)
  ) u_enc_cur (
    .req  (cur_above),
    .found(cur_found),
    .idx  (cur_pick)
  );

  ebt_prio_enc #(
    .N(WayN)
  ) u_enc_nxt (
    .req  (nxt_bits),
    .found(nxt_found),
    .idx  (nxt_pick)
  );

  assign cand_valid = cur_found || (next_word_ok && nxt_found);
  assign cand_word  = cur_found ? cur_word : next_word;
  assign cand_bit   = cur_found ? cur_pick : nxt_pick;
  assign grant_load = cand_valid && (!grant_valid || grant_ready);

  // -------------------------------------------------------------- next non-empty word
  logic [WordW-1:0] search_base;
  logic [Words-1:0] sum_above_mask;
  logic [Words-1:0] sum_above;
  logic             sum_above_found;
  logic [WordW-1:0] sum_above_idx;
  logic             sum_any_found;
  logic [WordW-1:0] sum_any_idx;

  // Search after the word the grant of this cycle comes from.
  assign search_base = grant_load ? cand_word : cur_word;

  always_comb begin
    for (int w = 0; w < Words; w++) begin
      sum_above_mask[w] = (w > int'(search_base));
    end
  end

  assign sum_above = bm_summary & sum_above_mask;

  ebt_prio_enc #(
    .N(Words)
  ) u_enc_sum_above (
    .req  (sum_above),
    .found(sum_above_found),
    .idx  (sum_above_idx)
  );

  ebt_prio_enc #(
    .N(Words)
  ) u_enc_sum_any (
    .req  (bm_summary),
    .found(sum_any_found),
    .idx  (sum_any_idx)
  );

  // -------------------------------------------------------------- state
  logic [IdxW-1:0] cand_idx;

  if (Words > 1) begin : g_multi
    assign cand_idx = {cand_word, cand_bit};
  end else begin : g_single
    assign cand_idx = IdxW'(cand_bit);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < Words; w++) begin
        bm_word[w] <= '0;
      end
    end else begin
      for (int w = 0; w < Words; w++) begin
        for (int b = 0; b < WayN; b++) begin
          if (set_valid && (int'(set_idx) == w * WayN + b)) begin
            bm_word[w][b] <= 1'b1;
          end else if ((clr_valid && (int'(clr_idx) == w * WayN + b))
                       || (grant_load && (int'(cand_idx) == w * WayN + b))) begin
            bm_word[w][b] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int w = 0; w < Words; w++) begin
      bm_summary[w] = |bm_word[w];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_word     <= WordW'(Words - 1);
      cur_bit      <= WayW'(WayN - 1);
      next_word    <= '0;
      next_word_ok <= 1'b0;
      grant_valid  <= 1'b0;
      grant_idx    <= '0;
    end else begin
      if (grant_load) begin
        cur_word <= cand_word;
        cur_bit  <= cand_bit;
      end
      next_word    <= sum_above_found ? sum_above_idx : sum_any_idx;
      next_word_ok <= sum_any_found;
      if (grant_load) begin
        grant_valid <= 1'b1;
        grant_idx   <= cand_idx;
      end else if (grant_ready) begin
        grant_valid <= 1'b0;
      end
    end
  end

endmodule
