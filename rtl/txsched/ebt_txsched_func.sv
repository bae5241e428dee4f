// ebt_txsched_func: per-function token buckets and deficit-weighted round robin.
// Function: token bucket per function in bytes: a rotating walk visits one function per
//           cycle, every TXS_PERIOD cycles (a shorter period stretches to the function
//           count), and adds TXS_RATE capped at TXS_BURST; charges subtract the bytes of
//           granted packets; negative tokens make a limited function ineligible. DWRR: the
//           current function keeps the grant while it is a candidate and its deficit is
//           positive; otherwise the next candidate after it (cyclically, itself last) is
//           visited, gets its quantum (TXS_WEIGHT bytes) and is granted at once when its
//           deficit plus quantum is positive. Charges arrive after the grant and may take
//           the deficit negative; later quanta repay the debt.
// Latency:  the decision is combinational from flags in flops (deficit > 0, deficit +
//           quantum > 0, tokens >= 0); counters are updated one cycle after the decision or
//           the charge, flags from them the cycle after (the flag of a function just
//           visited is carried in a register meanwhile).
// Handshakes: sel_valid requests a search of sel_func's queues; a search that finds no
//           queue (miss) makes the next decision move past the function.
module ebt_txsched_func
  import ebt_pkg::*;
  import ebt_txsched_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg     = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumFunc = Cfg.num_func,
  localparam int unsigned           FIdxW   = ebt_cfg_pkg::idx_w(NumFunc)
) (
  input  logic                 core_clk,
  input  logic                 core_rst_n,
  // Settings
  input  logic [TS_RATE_W-1:0] cfg_rate     [NumFunc],
  input  logic                 cfg_unlimited[NumFunc],
  input  logic [TS_RATE_W-1:0] cfg_burst    [NumFunc],
  input  logic [ TS_WGT_W-1:0] cfg_weight   [NumFunc],
  input  logic [ TS_PER_W-1:0] cfg_period,
  input  logic [  NumFunc-1:0] func_on,                 // function enabled, not in reset
  // Charges (no ready)
  input  logic                 charge_valid,
  input  logic [    FIdxW-1:0] charge_func,
  input  logic [PKT_LEN_W-1:0] charge_bytes,
  // Selection
  input  logic [  NumFunc-1:0] pk_ok,                   // packets not claimed by a search in flight
  input  logic                 sel_allow,               // a credit and output room are free
  input  logic                 miss,                    // the last search of cur found no queue
  output logic                 sel_valid,
  output logic [   FUNC_W-1:0] sel_func,
  // Status
  output logic [  NumFunc-1:0] tok_ok
);

  if (NumFunc < 3) begin : g_bad_func
    $error("ebt_txsched_func: the refill pipeline needs at least three functions");
  end

  localparam logic [TS_BYTES_W-1:0] BytesMin = {1'b1, {(TS_BYTES_W - 1) {1'b0}}};

  // a - b, saturating at the most negative value.
  function automatic logic [TS_BYTES_W-1:0] sat_sub(logic [TS_BYTES_W-1:0] a,
                                                    logic [TS_BYTES_W-1:0] b);
    logic [TS_BYTES_W:0] d;
    d = {a[TS_BYTES_W-1], a} - {b[TS_BYTES_W-1], b};
    // Out of range: the sign and the next bit differ.
    if (d[TS_BYTES_W] && !d[TS_BYTES_W-1]) return BytesMin;
    if (!d[TS_BYTES_W] && d[TS_BYTES_W-1]) return ~BytesMin;
    return TS_BYTES_W'(d);
  endfunction

  // a + b, saturating.
  function automatic logic [TS_BYTES_W-1:0] sat_add(logic [TS_BYTES_W-1:0] a,
                                                    logic [TS_BYTES_W-1:0] b);
    logic [TS_BYTES_W:0] d;
    d = {a[TS_BYTES_W-1], a} + {b[TS_BYTES_W-1], b};
    if (d[TS_BYTES_W] && !d[TS_BYTES_W-1]) return BytesMin;
    if (!d[TS_BYTES_W] && d[TS_BYTES_W-1]) return ~BytesMin;
    return TS_BYTES_W'(d);
  endfunction

  // a + b - c in one three-input sum (b, c non-negative), saturating once.
  function automatic logic [TS_BYTES_W-1:0] sat_add_sub(
    logic [TS_BYTES_W-1:0] a, logic [TS_BYTES_W-1:0] b, logic [TS_BYTES_W-1:0] c);
    logic [TS_BYTES_W+1:0] d;
    d = {{2{a[TS_BYTES_W-1]}}, a} + {2'b00, b} - {2'b00, c};
    if (d[TS_BYTES_W+1] && !(&d[TS_BYTES_W:TS_BYTES_W-1])) return BytesMin;
    if (!d[TS_BYTES_W+1] && (|d[TS_BYTES_W:TS_BYTES_W-1])) return ~BytesMin;
    return TS_BYTES_W'(d);
  endfunction

  function automatic logic positive(logic [TS_BYTES_W-1:0] v);
    return !v[TS_BYTES_W-1] && (v != '0);
  endfunction

  logic [TS_BYTES_W-1:0] tokens [NumFunc];
  logic [TS_BYTES_W-1:0] deficit[NumFunc];

  // ------------------------------------------------------------------ charge register
  logic                  chg_v;
  logic [     FIdxW-1:0] chg_f;
  logic [TS_BYTES_W-1:0] chg_b;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chg_v <= 1'b0;
    end else begin
      chg_v <= charge_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (charge_valid) begin
      chg_f <= charge_func;
      chg_b <= TS_BYTES_W'(charge_bytes);
    end
  end

  // ------------------------------------------------------------------ refill walk
  logic [TS_PER_W-1:0] per_cnt;
  logic                per_tick;
  logic                walk_act;
  logic                walk_again;
  logic [   FIdxW-1:0] wf;

  assign per_tick = (per_cnt + 1'b1 >= cfg_period);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      per_cnt    <= '0;
      walk_act   <= 1'b0;
      walk_again <= 1'b0;
      wf         <= '0;
    end else begin
      per_cnt <= per_tick ? '0 : per_cnt + 1'b1;
      if (walk_act) begin
        if (wf == FIdxW'(NumFunc - 1)) begin
          wf         <= '0;
          walk_act   <= walk_again || per_tick;
          walk_again <= 1'b0;
        end else begin
          wf <= wf + 1'b1;
          if (per_tick) walk_again <= 1'b1;
        end
      end else if (per_tick) begin
        walk_act <= 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------ tokens
  // Refill in three steps, one register each, so that no cycle holds a 64:1 multiplexer and
  // an add in series: R0 registers the walked function's tokens, rate and burst; R1 computes
  // the amount to add, min(rate, burst - tokens) (zero above the burst), with burst - tokens
  // and burst - tokens - rate side by side; R2 adds it to the function's current tokens.
  // The tokens read at R0 are two cycles old at R2: charges in between only lower them, so
  // the sum never exceeds the burst (the charge is kept); the same function is walked again
  // only NumFunc >= 3 cycles later, after its previous refill was written.
  logic                  r0_v;
  logic [     FIdxW-1:0] r0_f;
  logic [TS_BYTES_W-1:0] r0_tok;
  logic [ TS_RATE_W-1:0] r0_rate;
  logic [ TS_RATE_W-1:0] r0_burst;
  logic                  rf_v;
  logic [     FIdxW-1:0] rf_f;
  logic [TS_BYTES_W-1:0] rf_add;
  logic [  TS_BYTES_W:0] rf_room;  // burst - tokens
  logic [TS_BYTES_W+1:0] rf_over;  // burst - tokens - rate

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      r0_v <= 1'b0;
      rf_v <= 1'b0;
    end else begin
      r0_v <= walk_act;
      rf_v <= r0_v;
    end
  end

  always_ff @(posedge core_clk) begin
    if (walk_act) begin
      r0_f     <= wf;
      r0_tok   <= tokens[wf];
      r0_rate  <= cfg_rate[wf];
      r0_burst <= cfg_burst[wf];
    end
  end

  assign rf_room = {1'b0, TS_BYTES_W'(r0_burst)} - {r0_tok[TS_BYTES_W-1], r0_tok};
  assign rf_over = {2'b00, TS_BYTES_W'(r0_burst)} - {{2{r0_tok[TS_BYTES_W-1]}}, r0_tok} -
                   {2'b00, TS_BYTES_W'(r0_rate)};

  always_ff @(posedge core_clk) begin
    if (r0_v) begin
      rf_f <= r0_f;
      if (rf_room[TS_BYTES_W]) begin
        rf_add <= '0;
      end else if (!rf_over[TS_BYTES_W+1] && (rf_over != '0)) begin
        rf_add <= TS_BYTES_W'(r0_rate);
      end else begin
        rf_add <= TS_BYTES_W'(rf_room);
      end
    end
  end

  logic                  tchg;
  logic [TS_BYTES_W-1:0] t_rf_new;
  logic [TS_BYTES_W-1:0] t_chg_new;

  assign tchg      = chg_v && !cfg_unlimited[chg_f];
  assign t_rf_new  = sat_add_sub(tokens[rf_f], rf_add, (tchg && chg_f == rf_f) ? chg_b : '0);
  assign t_chg_new = sat_sub(tokens[chg_f], chg_b);

  // Written entry by entry (the index compared per function) so that each token bit has one
  // multiplexer between its two sources and an enable, not an indexed write per source.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int f = 0; f < NumFunc; f++) begin
        tokens[f] <= '0;
      end
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        if (rf_v && rf_f == FIdxW'(f)) begin
          tokens[f] <= t_rf_new;
        end else if (tchg && chg_f == FIdxW'(f)) begin
          tokens[f] <= t_chg_new;
        end
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      tok_ok[f] = cfg_unlimited[f] || !tokens[f][TS_BYTES_W-1];
    end
  end

  // ------------------------------------------------------------------ DWRR decision
  logic [  FIdxW-1:0] cur;
  logic               skip;
  logic [NumFunc-1:0] pos_d;  // deficit > 0
  logic [NumFunc-1:0] pos_q;  // deficit + quantum > 0 (flops)
  logic [NumFunc-1:0] cand;
  logic [NumFunc-1:0] cand_above;
  logic               f_above;
  logic [  FIdxW-1:0] i_above;
  logic               f_any;
  logic [  FIdxW-1:0] i_any;
  logic [  FIdxW-1:0] nxt;
  logic               stay;
  logic               visit;
  logic               cur_pos;
  logic               vis_v;  // a visit was decided last cycle
  logic [  FIdxW-1:0] vis_f;
  logic               vis_pos;  // its deficit plus quantum was positive

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      pos_d[f]      = positive(deficit[f]);
      cand[f]       = func_on[f] && pk_ok[f] && tok_ok[f];
      cand_above[f] = cand[f] && (f > int'(cur));
    end
  end

  ebt_txsched_ffs #(
    .N(NumFunc)
  ) u_enc_above (
    .req  (cand_above),
    .found(f_above),
    .idx  (i_above)
  );

  ebt_txsched_ffs #(
    .N(NumFunc)
  ) u_enc_any (
    .req  (cand),
    .found(f_any),
    .idx  (i_any)
  );

  // The deficit of a function visited last cycle is written this cycle: use the flag kept.
  assign cur_pos   = (vis_v && vis_f == cur) ? vis_pos : pos_d[cur];
  assign nxt       = f_above ? i_above : i_any;
  assign stay      = sel_allow && cand[cur] && !skip && cur_pos;
  assign visit     = sel_allow && !stay && f_any;
  assign sel_valid = stay || (visit && pos_q[nxt]);
  assign sel_func  = FUNC_W'(stay ? cur : nxt);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cur     <= '0;
      skip    <= 1'b0;
      vis_v   <= 1'b0;
      vis_f   <= '0;
      vis_pos <= 1'b0;
    end else begin
      vis_v <= visit;
      if (visit) begin
        cur     <= nxt;
        vis_f   <= nxt;
        vis_pos <= pos_q[nxt];
      end
      if (miss) begin
        skip <= 1'b1;
      end else if (visit) begin
        skip <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------ deficit updates
  // One cycle after the decision: the visited function gets its quantum; the charge
  // registered last cycle is subtracted.
  logic [TS_BYTES_W-1:0] d_vis_new;
  logic [TS_BYTES_W-1:0] d_chg_new;

  assign d_vis_new = sat_add_sub(
    deficit[vis_f], TS_BYTES_W'(cfg_weight[vis_f]), (chg_v && chg_f == vis_f) ? chg_b : '0
  );
  assign d_chg_new = sat_sub(deficit[chg_f], chg_b);

  // Entries written last cycle get their deficit + quantum flag recomputed; the refill
  // walk refreshes one function per cycle (quantum register writes). The deficits written
  // last cycle are kept in registers (pq_d0, pq_d1: the value each entry holds now, the
  // visit's write winning over the charge's on the same function), so the refreshes read
  // no deficit through a 64:1 multiplexer; the quanta are read now, as the walk's is.
  logic                  pq_v0;
  logic [     FIdxW-1:0] pq_f0;
  logic [TS_BYTES_W-1:0] pq_d0;
  logic                  pq_v1;
  logic [     FIdxW-1:0] pq_f1;
  logic [TS_BYTES_W-1:0] pq_d1;
  logic                  pq_p0;  // deficit + quantum > 0 of pq_f0
  logic                  pq_p1;  // ... of pq_f1
  logic                  pq_pw;  // ... of the walked function

  always_ff @(posedge core_clk) begin
    if (vis_v) pq_d0 <= d_vis_new;
    if (chg_v) pq_d1 <= (vis_v && vis_f == chg_f) ? d_vis_new : d_chg_new;
  end

  assign pq_p0 = positive(sat_add(pq_d0, TS_BYTES_W'(cfg_weight[pq_f0])));
  assign pq_p1 = positive(sat_add(pq_d1, TS_BYTES_W'(cfg_weight[pq_f1])));
  assign pq_pw = positive(sat_add(deficit[wf], TS_BYTES_W'(cfg_weight[wf])));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pq_v0 <= 1'b0;
      pq_v1 <= 1'b0;
      pq_f0 <= '0;
      pq_f1 <= '0;
    end else begin
      pq_v0 <= vis_v;
      pq_f0 <= vis_f;
      pq_v1 <= chg_v;
      pq_f1 <= chg_f;
    end
  end

  // Deficits and flags written entry by entry, later sources first (they win): one
  // multiplexer per bit between the sources and an enable.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int f = 0; f < NumFunc; f++) begin
        deficit[f] <= '0;
      end
      pos_q <= '1;
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        if (vis_v && vis_f == FIdxW'(f)) begin
          deficit[f] <= d_vis_new;
        end else if (chg_v && chg_f == FIdxW'(f)) begin
          deficit[f] <= d_chg_new;
        end
        if (pq_v1 && pq_f1 == FIdxW'(f)) begin
          pos_q[f] <= pq_p1;
        end else if (pq_v0 && pq_f0 == FIdxW'(f)) begin
          pos_q[f] <= pq_p0;
        end else if (wf == FIdxW'(f)) begin
          pos_q[f] <= pq_pw;
        end
      end
    end
  end

endmodule
