// ebt_rxdma_sel: receive DMA queue state and frame selection.
// Function: per-queue state (buffer size, owner, cached descriptors, head frame's buffer
//           count) in a RAM updated by one event per cycle (queue enable, selection, head
//           event from rxbuf, descriptor availability from dfetch) in a read-modify-write
//           pipeline with a one-deep bypass. A queue is eligible when it is enabled, not
//           stopped, has a head frame and caches enough descriptors for it, or, once dfetch
//           has announced that a read error ended the fetch, caches fewer but at least one
//           (the frame is then selected to be dropped with the remaining descriptors, which
//           releases dfetch's held error report); eligible queues are bits of a flop bitmap,
//           counted per function. Selection is round robin among
//           functions with eligible queues, then round robin among the function's queues
//           (a two-level word/bit search limited to the function's queue range); a granted
//           queue is locked until its selection event has updated its state. A queue's
//           disable, stop or scrub clears its eligibility bit at once.
// Latency:  event to eligible 2 cycles; search 3 cycles; grant to selection out 2 cycles.
// Handshakes: head events and availability valid/ready; selections out have no ready
//           (a search starts only with room for its result); flushed events are pulses.
module ebt_rxdma_sel
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumFunc  = Cfg.num_func,
  localparam int unsigned           NumQ     = Cfg.num_rxq,
  localparam int unsigned           QIdxW    = ebt_cfg_pkg::idx_w(NumQ),
  localparam int unsigned           FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc)
) (
  input  logic                        clk,
  input  logic                        rst_n,
  // queue configuration: enable events (held until taken)
  input  logic                        en_valid,
  output logic                        en_ready,
  input  logic           [ QIdxW-1:0] en_q,
  input  logic           [FUNC_W-1:0] en_func,
  input  logic           [       3:0] en_buf_log2,
  // live queue flags (owned by ebt_rxdma)
  input  logic           [  NumQ-1:0] q_on,                    // enabled and not stopped
  input  logic                        off_valid,               // disable, stop or scrub push
  input  logic           [ QIdxW-1:0] off_q,
  /* verilator lint_off UNUSEDSIGNAL */  // function bits above the table width are zero
  input  logic           [FUNC_W-1:0] off_func,
  /* verilator lint_on UNUSEDSIGNAL */
  input  ebt_func_cfg_t               func_cfg     [NumFunc],
  // head events and flushed events (rxbuf)
  input  logic                        qev_valid,
  output logic                        qev_ready,
  input  ebt_rxbuf_qev_t              qev,
  output logic                        flushed_valid,
  output logic           [ QIdxW-1:0] flushed_q,
  // descriptor availability (dfetch)
  input  logic                        avail_valid,
  output logic                        avail_ready,
  input  ebt_rx_avail_t               avail,
  // selections
  input  logic                        sel_room,                // a search may start
  output logic                        grant_valid,             // a frame was granted (pulse)
  output logic                        sel_valid,
  output logic           [ QIdxW-1:0] sel_q,
  output logic           [FUNC_W-1:0] sel_func,
  output logic           [       3:0] sel_buf_log2,
  output logic           [       2:0] sel_bufs,
  output logic           [       3:0] sel_pieces,              // most AWs the frame can take
  output logic                        sel_drop                 // drop the frame (too few)
);

  localparam int unsigned WayN = (NumQ < 32) ? NumQ : 32;
  localparam int unsigned Words = NumQ / WayN;
  localparam int unsigned WayW = $clog2(WayN);
  localparam int unsigned WordW = ebt_cfg_pkg::idx_w(Words);
  localparam int unsigned ECntW = $clog2(NumQ + 1);

  if ((NumQ & (NumQ - 1)) != 0 || NumQ < 2) begin : g_bad_q
    $error("ebt_rxdma_sel: the queue count must be a power of two");
  end

  typedef enum logic [2:0] {
    EV_NONE   = 3'd0,
    EV_SELECT = 3'd1,  // a frame of the queue was granted
    EV_ENABLE = 3'd2,  // queue enabled: restart its state
    EV_HEAD   = 3'd3,  // a frame became the queue's head
    EV_AVAIL  = 3'd4   // descriptors became available
  } ev_e;

  typedef struct packed {
    logic [3:0]        buf_log2;
    logic [FUNC_W-1:0] func;
    logic [4:0]        desc;         // cached descriptors not yet claimed
    logic              desc_end;     // a read error ended the fetch: desc is all there will be
    logic              head;         // a head frame is waiting
    logic [2:0]        head_bufs;    // buffers the head frame needs
    logic [3:0]        head_pieces;  // most AWs the head frame can take (its piece bound)
  } qstate_t;

  typedef struct packed {
    ev_e                  ev;
    logic [QIdxW-1:0]     q;
    logic [FRM_LEN_W-1:0] len;
    logic [4:0]           count;
    logic                 last;
    logic [FUNC_W-1:0]    func;
    logic [3:0]           buf_log2;
  } event_t;

  // ------------------------------------------------------------------ eligibility bitmap
  logic [    WayN-1:0] elig                                              [  Words];
  logic [    NumQ-1:0] lock;  // granted, selection event not yet applied
  logic [   ECntW-1:0] elig_cnt                                          [NumFunc];
  logic                set_en;  // from the event pipeline
  logic [   QIdxW-1:0] set_q;
  logic [FuncIdxW-1:0] set_f;
  logic                clr_en;  // from the search (grant or stale bit)
  logic [   QIdxW-1:0] clr_q;
  logic [FuncIdxW-1:0] clr_f;
  logic                g_grant;  // clr_en with a real grant
  logic                off_en;  // a stopped queue's set bit cleared
  logic [FuncIdxW-1:0] off_f;
  logic                unlock_en;
  logic [   QIdxW-1:0] unlock_q;

  function automatic logic [WordW-1:0] q_word(logic [QIdxW-1:0] q);
    return (Words > 1) ? WordW'(q >> WayW) : '0;
  endfunction
  /* verilator lint_off UNUSEDSIGNAL */  // the bit index is the queue's low bits
  function automatic logic [WayW-1:0] q_bit(logic [QIdxW-1:0] q);
    return q[WayW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic elig_set_q;
  assign elig_set_q = elig[q_word(set_q)][q_bit(set_q)];

  // A queue that stops taking new work loses its eligibility bit in the cycle of the push.
  // Left set, the bit would survive while the search waits for room (the writer held up by
  // unanswered writes) and grant the queue after it is enabled again, on a restarted state
  // that the bit does not describe (a head frame without its descriptors would be dropped).
  // The search and the event pipeline may touch the same queue in that cycle: the search's
  // clear is counted once, and the event pipeline's set is suppressed.
  assign off_en = off_valid && elig[q_word(off_q)][q_bit(off_q)] && !(clr_en && (clr_q == off_q));
  assign off_f = off_func[FuncIdxW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < Words; w++) begin
        elig[w] <= '0;
      end
      lock <= '0;
    end else begin
      if (clr_en) begin
        elig[q_word(clr_q)][q_bit(clr_q)] <= 1'b0;
      end
      if (off_valid) begin
        elig[q_word(off_q)][q_bit(off_q)] <= 1'b0;
      end
      if (set_en) begin
        elig[q_word(set_q)][q_bit(set_q)] <= 1'b1;
      end
      if (unlock_en) begin
        lock[unlock_q] <= 1'b0;
      end
      if (g_grant) begin
        lock[clr_q] <= 1'b1;
      end
    end
  end

  for (genvar f = 0; f < NumFunc; f++) begin : g_ecnt
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        elig_cnt[f] <= '0;
      end else begin
        elig_cnt[f] <= elig_cnt[f] + ECntW'(set_en && (set_f == FuncIdxW'(f))) -
                       ECntW'(clr_en && (clr_f == FuncIdxW'(f))) -
                       ECntW'(off_en && (off_f == FuncIdxW'(f)));
      end
    end
  end

  // ------------------------------------------------------------------ event pipeline
  event_t  ev_s0;
  event_t  ev_s1;
  qstate_t st_rdata;
  qstate_t st_s1;
  qstate_t st_new;
  logic    byp_valid;
  logic [QIdxW-1:0] byp_q;
  qstate_t byp_data;
  logic    sel_ev_pend;
  logic [QIdxW-1:0] sel_ev_q;

  // Selection events have priority (at most one every two cycles), then enables, head
  // events and availability.
  always_comb begin
    ev_s0       = '0;
    en_ready    = 1'b0;
    qev_ready   = 1'b0;
    avail_ready = 1'b0;
    if (sel_ev_pend) begin
      ev_s0.ev = EV_SELECT;
      ev_s0.q  = sel_ev_q;
    end else if (en_valid) begin
      en_ready       = 1'b1;
      ev_s0.ev       = EV_ENABLE;
      ev_s0.q        = en_q;
      ev_s0.func     = en_func;
      ev_s0.buf_log2 = en_buf_log2;
    end else if (qev_valid) begin
      // flushed events need no state: they are taken at once
      qev_ready = 1'b1;
      ev_s0.ev  = qev.flushed ? EV_NONE : EV_HEAD;
      ev_s0.q   = qev.qid[QIdxW-1:0];
      ev_s0.len = qev.len;
    end else if (avail_valid) begin
      avail_ready = 1'b1;
      ev_s0.ev    = EV_AVAIL;
      ev_s0.q     = avail.qid[QIdxW-1:0];
      ev_s0.count = avail.count;
      ev_s0.last  = avail.last;
    end
  end

  assign flushed_valid = qev_valid && qev_ready && qev.flushed;
  assign flushed_q     = qev.qid[QIdxW-1:0];

  ebt_ram_1r1w #(
    .Width($bits(qstate_t)),
    .Depth(NumQ)
  ) u_state (
    .clk    (clk),
    .wr_en  (ev_s1.ev != EV_NONE),
    .wr_addr(ev_s1.q),
    .wr_data(st_new),
    .rd_en  (ev_s0.ev != EV_NONE),
    .rd_addr(ev_s0.q),
    .rd_data(st_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_s1     <= '0;
      byp_valid <= 1'b0;
      byp_q     <= '0;
    end else begin
      ev_s1     <= ev_s0;
      byp_valid <= (ev_s1.ev != EV_NONE);
      byp_q     <= ev_s1.q;
    end
  end

  always_ff @(posedge clk) begin
    if (ev_s1.ev != EV_NONE) begin
      byp_data <= st_new;
    end
  end

  // The word written in the previous cycle is not yet visible to a read issued then.
  assign st_s1 = (byp_valid && (byp_q == ev_s1.q)) ? byp_data : st_rdata;

  // Buffers a frame of len bytes needs with buffers of 2^b bytes (b from 8 to 14).
  function automatic logic [2:0] bufs_of(logic [FRM_LEN_W-1:0] len, logic [3:0] b);
    logic [FRM_LEN_W:0] sum;
    sum = {1'b0, len} + ((FRM_LEN_W + 1)'(1) << b) - 1'b1;
    return 3'(sum >> b);
  endfunction

  // The most AWs a frame of len bytes in n buffers of 2^b bytes can take: one per buffer,
  // and one more where the buffer's part may cross a 4 KB line. A part starts 64-byte
  // aligned and a frame has at most 1,536 bytes, so a part crosses at most one line, and a
  // part of at most 64 bytes none: only the last buffer's part can be that short.
  function automatic logic [3:0] pieces_of(logic [FRM_LEN_W-1:0] len, logic [3:0] b, logic [2:0] n);
    logic [FRM_LEN_W-1:0] len_m1;
    logic [FRM_LEN_W-1:0] part_mask;
    logic                 last_short;
    len_m1     = len - 1'b1;
    part_mask  = ((FRM_LEN_W'(1) << b) - 1'b1) & ~FRM_LEN_W'(63);
    last_short = ((len_m1 & part_mask) == '0);
    if (n == '0) begin
      return 4'd1;
    end
    return {n, 1'b0} - 4'(last_short);
  endfunction

  // A selected head frame with fewer cached descriptors than it needs (only after desc_end)
  // takes the rest of them and is dropped.
  logic s1_short;
  assign s1_short = (st_s1.desc < 5'(st_s1.head_bufs));

  always_comb begin
    st_new = st_s1;
    case (ev_s1.ev)
      EV_ENABLE: begin
        st_new          = '0;
        st_new.buf_log2 = ev_s1.buf_log2;
        st_new.func     = ev_s1.func;
      end
      EV_HEAD: begin
        st_new.head = 1'b1;
        st_new.head_bufs = bufs_of(ev_s1.len, st_s1.buf_log2);
        st_new.head_pieces =
          pieces_of(ev_s1.len, st_s1.buf_log2, bufs_of(ev_s1.len, st_s1.buf_log2));
      end
      EV_AVAIL: begin
        st_new.desc     = st_s1.desc + ev_s1.count;
        st_new.desc_end = st_s1.desc_end || ev_s1.last;
      end
      EV_SELECT: begin
        st_new.head = 1'b0;
        st_new.desc = s1_short ? '0 : st_s1.desc - 5'(st_s1.head_bufs);
      end
      default: ;
    endcase
  end

  // Eligibility after the event. A queue granted this cycle or locked is not set again.
  logic now_elig;
  assign now_elig = (ev_s1.ev != EV_NONE) && (ev_s1.ev != EV_SELECT) && q_on[ev_s1.q] &&
                    st_new.head && ((st_new.desc >= 5'(st_new.head_bufs)) ||
                                    (st_new.desc_end && (st_new.desc != '0))) &&
                    !lock[ev_s1.q] && !(clr_en && (clr_q == ev_s1.q));
  assign set_en = now_elig && !elig_set_q && !(off_valid && (off_q == set_q));
  assign set_q = ev_s1.q;
  assign set_f = st_new.func[FuncIdxW-1:0];
  assign unlock_en = (ev_s1.ev == EV_SELECT);
  assign unlock_q = ev_s1.q;

  // selection out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
    end else begin
      sel_valid <= (ev_s1.ev == EV_SELECT);
    end
  end

  always_ff @(posedge clk) begin
    if (ev_s1.ev == EV_SELECT) begin
      sel_q        <= ev_s1.q;
      sel_func     <= st_s1.func;
      sel_buf_log2 <= st_s1.buf_log2;
      sel_bufs     <= s1_short ? st_s1.desc[2:0] : st_s1.head_bufs;
      sel_pieces   <= s1_short ? {1'b0, st_s1.desc[2:0]} : st_s1.head_pieces;
      sel_drop     <= s1_short;
    end
  end

  // ------------------------------------------------------------------ search, stage 0
  logic [NumFunc-1:0] f_req;
  /* verilator lint_off UNUSEDSIGNAL */  // the grant index is used instead
  logic [NumFunc-1:0] f_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FuncIdxW-1:0] f_idx;
  logic f_valid;
  logic s0_go;
  logic s0_phase;  // searches start every other cycle
  logic [QIdxW-1:0] ptr[NumFunc];  // last queue granted per function

  // Each function's queue range, kept in registers loaded when the function table's range
  // differs: the range then reaches the arbiter and the start computation from flops, not
  // through the function table's wide bus. The PF changes a range only while the function
  // has no enabled queue, so the one cycle of lag never meets an eligible queue. The start
  // of each function's next search (after its last granted queue, wrapping inside the range)
  // is computed per function in parallel, so that the arbiter's grant only selects it.
  logic [NumFunc-1:0] rng_any;  // the function has RX queues
  logic [QIdxW-1:0] rng_lo[NumFunc];  // first queue of the range
  logic [QIdxW-1:0] rng_hi[NumFunc];  // last queue of the range, limited to the queue count
  logic [QIdxW-1:0] rng_start[NumFunc];  // start of the function's next search

  for (genvar f = 0; f < NumFunc; f++) begin : g_rng
    logic [QIdxW:0] cfg_end;
    logic [QIdxW-1:0] cfg_lo;
    logic [QIdxW-1:0] cfg_hi;
    logic cfg_any;
    logic rng_load;

    assign cfg_lo = func_cfg[f].rxq_base[QIdxW-1:0];
    assign cfg_end = (QIdxW+1)'(func_cfg[f].rxq_base) + (QIdxW+1)'(func_cfg[f].rxq_count) - 1'b1;
    assign cfg_hi = (cfg_end > (QIdxW + 1)'(NumQ - 1)) ? QIdxW'(NumQ - 1) : cfg_end[QIdxW-1:0];
    assign cfg_any = func_cfg[f].rxq_count != '0;
    assign rng_load = (cfg_any != rng_any[f]) || (cfg_lo != rng_lo[f]) || (cfg_hi != rng_hi[f]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rng_any[f] <= 1'b0;
        rng_lo[f]  <= '0;
        rng_hi[f]  <= '0;
      end else if (rng_load) begin
        rng_any[f] <= cfg_any;
        rng_lo[f]  <= cfg_lo;
        rng_hi[f]  <= cfg_hi;
      end
    end

    assign rng_start[f] = ((ptr[f] >= rng_hi[f]) || (ptr[f] < rng_lo[f])) ? rng_lo[f] :
                          ptr[f] + 1'b1;
    assign f_req[f] = (elig_cnt[f] != '0) && rng_any[f];
  end

  ebt_rr_arb #(
    .N(NumFunc)
  ) u_farb (
    .clk         (clk),
    .rst_n       (rst_n),
    .req         (f_req),
    .grant_accept(s0_go),
    .grant       (f_gnt),
    .grant_idx   (f_idx),
    .grant_valid (f_valid)
  );

  assign s0_go = f_valid && s0_phase && sel_room;

  logic [QIdxW-1:0] f_lo;
  logic [QIdxW-1:0] f_hi;
  logic [QIdxW-1:0] f_start;

  assign f_lo    = rng_lo[f_idx];
  assign f_hi    = rng_hi[f_idx];
  assign f_start = rng_start[f_idx];

  logic                s1_valid;
  logic [FuncIdxW-1:0] s1_f;
  logic [   QIdxW-1:0] s1_lo;
  logic [   QIdxW-1:0] s1_hi;
  logic [   QIdxW-1:0] s1_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_phase <= 1'b0;
      s1_valid <= 1'b0;
    end else begin
      s0_phase <= !s0_phase;
      s1_valid <= s0_go;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_go) begin
      s1_f     <= f_idx;
      s1_lo    <= f_lo;
      s1_hi    <= f_hi;
      s1_start <= f_start;
    end
  end

  // ------------------------------------------------------------------ search, stage 1
  // Word w has a candidate at or after x (and at most hi) when its masked bits are not zero.
  function automatic logic [WayN-1:0] word_mask(logic [WordW-1:0] w, logic [QIdxW-1:0] x,
                                                logic [QIdxW-1:0] hi);
    logic [ WayN-1:0] m;
    logic [WordW-1:0] xw;
    logic [WordW-1:0] hw;
    xw = q_word(x);
    hw = q_word(hi);
    m  = '1;
    if ((w < xw) || (w > hw)) begin
      m = '0;
    end else begin
      if (w == xw) begin
        m = m & ~((WayN'(1) << q_bit(x)) - 1'b1);
      end
      if (w == hw) begin
        m = m & (((WayN'(1) << q_bit(hi)) << 1) - 1'b1);
      end
    end
    return m;
  endfunction

  logic [Words-1:0] v_start;
  logic [Words-1:0] v_lo;

  always_comb begin
    for (int w = 0; w < Words; w++) begin
      v_start[w] = |(elig[w] & word_mask(WordW'(w), s1_start, s1_hi));
      v_lo[w]    = |(elig[w] & word_mask(WordW'(w), s1_lo, s1_hi));
    end
  end

  // The word to search: the first with a candidate at or after the start, else the first
  // from the range's low end (wrapping). It and its mask are chosen here from the registered
  // search values and registered, so that stage 2 starts from flops.
  logic             ws_found;
  logic [WordW-1:0] ws_idx;
  logic             wl_found;
  logic [WordW-1:0] wl_idx;

  ebt_prio_enc #(
    .N(Words)
  ) u_ws (
    .req  (v_start),
    .found(ws_found),
    .idx  (ws_idx)
  );

  ebt_prio_enc #(
    .N(Words)
  ) u_wl (
    .req  (v_lo),
    .found(wl_found),
    .idx  (wl_idx)
  );

  logic             s1_found;
  logic [WordW-1:0] s1_pick_w;
  logic [ WayN-1:0] s1_pick_mask;

  assign s1_found = ws_found || wl_found;
  assign s1_pick_w = ws_found ? ws_idx : wl_idx;
  assign s1_pick_mask = ws_found ? word_mask(
    ws_idx, s1_start, s1_hi
  ) : word_mask(
    wl_idx, s1_lo, s1_hi
  );

  logic                s2_valid;
  logic [FuncIdxW-1:0] s2_f;
  logic                s2_found;
  logic [   WordW-1:0] s2_pick_w;
  logic [    WayN-1:0] s2_pick_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_f         <= s1_f;
      s2_found     <= s1_found;
      s2_pick_w    <= s1_pick_w;
      s2_pick_mask <= s1_pick_mask;
    end
  end

  // ------------------------------------------------------------------ search, stage 2
  logic [ WayN-1:0] pick_bits;
  logic             pick_found;
  logic [ WayW-1:0] pick_b;
  logic [QIdxW-1:0] pick_q;
  logic [ WayN-1:0] on_bits;  // q_on of the picked word

  // The bitmap is read live: a bit cleared since stage 1 is not granted.
  assign pick_bits = elig[s2_pick_w] & s2_pick_mask;

  ebt_prio_enc #(
    .N(WayN)
  ) u_wb (
    .req  (pick_bits),
    .found(pick_found),
    .idx  (pick_b)
  );

  // The queue's enable is read as the picked word's bits (from the registered word) and
  // then the found bit, not through a multiplexer of every queue after the bit search.
  if (Words > 1) begin : g_pick_multi
    assign pick_q  = {s2_pick_w, pick_b};
    assign on_bits = q_on[s2_pick_w*WayN+:WayN];
  end else begin : g_pick_single
    assign pick_q  = QIdxW'(pick_b);
    assign on_bits = WayN'(q_on);
  end

  // A found bit of a queue that is no longer enabled is cleared without a grant.
  assign clr_en      = s2_valid && s2_found && pick_found;
  assign clr_q       = pick_q;
  assign clr_f       = s2_f;
  assign g_grant     = clr_en && on_bits[pick_b];
  assign grant_valid = g_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NumFunc; f++) begin
        ptr[f] <= '1;
      end
      sel_ev_pend <= 1'b0;
      sel_ev_q    <= '0;
    end else begin
      if (g_grant) begin
        ptr[s2_f] <= pick_q;
      end
      sel_ev_pend <= g_grant;
      sel_ev_q    <= pick_q;
    end
  end

endmodule
