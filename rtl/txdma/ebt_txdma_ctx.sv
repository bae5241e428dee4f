// ebt_txdma_ctx: segmentation contexts of txdma (Cfg.tso_ctx per port).
// Function: per context a valid and a live bit (the first segment is cut), the send's fields
//           and its cursor (descriptor, offset in it, payload bytes left) in flops, and the
//           send's descriptors (address, length) in one ebt_ram_1r1w row per descriptor.
//           A free context comes from a priority encoder over the port's valid bits; a
//           continuation finds its context by queue and epoch (compare over the port's
//           contexts); a queue operation other than QOP_STOP frees the queue's live context
//           with a ctx_free pulse, unless the same cycle's cut frees it already.
//           A failed bit per context is set by a failure of the send (a payload read error
//           seen by the drain, or txoff's report of its first segment), matched by the
//           send's first job number; the next cut then ends the send.
// Latency:  allocation, lookup and field reads combinational; writes take effect the next
//           cycle; descriptor reads return one cycle after rd_en (held until the next read);
//           ctx_free one cycle after the queue configuration stage.
// Handshakes: none (the collector owns the order of every access).
module ebt_txdma_ctx
  import ebt_pkg::*;
  import ebt_txdma_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           NumCtx   = Cfg.tso_ctx,
  localparam int unsigned           CtxW     = ebt_cfg_pkg::idx_w(NumCtx),
  localparam int unsigned           PortIdxW = ebt_cfg_pkg::idx_w(NumPorts)
) (
  input  logic                              core_clk,
  input  logic                              core_rst_n,
  // Allocation at the first descriptor of a large send (probe)
  input  logic                              alloc_en,
  input  logic             [  PortIdxW-1:0] alloc_port,
  input  txd_ctx_t                          alloc_fields,
  output logic                              alloc_found,
  output logic             [      CtxW-1:0] alloc_idx,
  // Descriptor rows of the send being collected
  input  logic                              row_wr_en,
  input  logic             [  PortIdxW-1:0] row_wr_port,
  input  logic             [      CtxW-1:0] row_wr_ctx,
  input  logic             [           3:0] row_wr_row,
  input  txd_row_t                          row_wr_data,
  // End of the probe: make the context live with its cursor, or free it
  input  logic                              fin_live,
  input  logic                              fin_free,
  input  logic             [  PortIdxW-1:0] fin_port,
  input  logic             [      CtxW-1:0] fin_ctx,
  input  txd_cur_t                          fin_cur,
  input  logic             [DESC_CNT_W-1:0] fin_desc_count,
  // Continuation lookup by queue and epoch
  input  logic             [  PortIdxW-1:0] lk_port,
  input  logic             [     QID_W-1:0] lk_qid,
  input  logic             [   EPOCH_W-1:0] lk_epoch,
  output logic                              lk_hit,
  output logic             [      CtxW-1:0] lk_idx,
  // Field read of the context being cut (combinational)
  input  logic             [  PortIdxW-1:0] rd_port,
  input  logic             [      CtxW-1:0] rd_ctx,
  output logic                              rd_live,
  output txd_ctx_t                          rd_fields,
  output txd_cur_t                          rd_cur,
  output logic             [DESC_CNT_W-1:0] rd_desc_count,
  output logic                              rd_failed,
  // Failures of sends, per port: from the drain and from txoff (context, first job number)
  input  logic                              drn_fail_valid        [NumPorts],
  input  ebt_tx_seg_fail_t                  drn_fail              [NumPorts],
  input  logic                              off_fail_valid        [NumPorts],
  input  ebt_tx_seg_fail_t                  off_fail              [NumPorts],
  // Cut of a continuation: bytes left, and free on the last segment
  input  logic                              cut_en,
  input  logic                              cut_last,
  input  logic             [ PKT_LEN_W-1:0] cut_left,
  // Cursor after the cut's pieces
  input  logic                              cur_wr_en,
  input  logic             [  PortIdxW-1:0] cur_wr_port,
  input  logic             [      CtxW-1:0] cur_wr_ctx,
  input  logic             [           3:0] cur_wr_d,
  input  logic             [ BUF_LEN_W-1:0] cur_wr_off,
  // Descriptor row read for the cut's pieces
  input  logic                              row_rd_en,
  input  logic             [           3:0] row_rd_row,
  output txd_row_t                          row_rd_data,
  // Queue configuration stage (TX pushes only)
  input  logic                              qcfg_s0_valid,
  input  ebt_qop_e                          qcfg_s0_op,
  input  logic             [     QID_W-1:0] qcfg_s0_qid,
  input  logic             [    PORT_W-1:0] qcfg_s0_port,
  // Context freed by a queue operation, per port (pulse)
  output logic                              txdma_txsched_ctx_free[NumPorts],
  // Valid bits, for the checker
  output logic             [    NumCtx-1:0] ctx_valid_o           [NumPorts]
);

  localparam int unsigned Rows = MAX_GATHER;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned PortBits = (NumPorts > 1) ? PortIdxW : 0;
  localparam int unsigned RamDepth = (1 << PortBits) * (1 << CtxW) * Rows;
  localparam int unsigned RamAddrW = PortBits + CtxW + RowW;

  if (NumCtx < 1 || NumCtx > (1 << TSO_CTX_W)) begin : g_bad_ctx
    $error("ebt_txdma_ctx: tso_ctx must be 1..16");
  end
  if (Rows != 16) begin : g_bad_rows
    $error("ebt_txdma_ctx: a send has 16 descriptors at most");
  end

  logic     [    NumCtx-1:0] ctx_valid [NumPorts];
  logic     [    NumCtx-1:0] ctx_live  [NumPorts];
  logic     [    NumCtx-1:0] ctx_fail  [NumPorts];
  txd_ctx_t                  ctx_f     [NumPorts] [NumCtx];
  txd_cur_t                  ctx_cur   [NumPorts] [NumCtx];
  logic     [DESC_CNT_W-1:0] ctx_cnt   [NumPorts] [NumCtx];
  logic     [    NumCtx-1:0] free_hit  [NumPorts];
  logic                      qcfg_free;

  assign ctx_valid_o = ctx_valid;

  // ---------------------------------------------------------------------------- allocation
  ebt_prio_enc #(
    .N(NumCtx)
  ) u_alloc_enc (
    .req  (~ctx_valid[alloc_port]),
    .found(alloc_found),
    .idx  (alloc_idx)
  );

  // ---------------------------------------------------------------------------- lookup
  logic [NumCtx-1:0] lk_match;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      lk_match[c] = ctx_valid[lk_port][c] && ctx_live[lk_port][c] &&
                    (ctx_f[lk_port][c].qid == lk_qid) && (ctx_f[lk_port][c].epoch == lk_epoch);
    end
  end

  ebt_prio_enc #(
    .N(NumCtx)
  ) u_lk_enc (
    .req  (lk_match),
    .found(lk_hit),
    .idx  (lk_idx)
  );

  assign rd_live       = ctx_valid[rd_port][rd_ctx] && ctx_live[rd_port][rd_ctx];
  assign rd_fields     = ctx_f[rd_port][rd_ctx];
  assign rd_cur        = ctx_cur[rd_port][rd_ctx];
  assign rd_desc_count = ctx_cnt[rd_port][rd_ctx];
  assign rd_failed     = ctx_fail[rd_port][rd_ctx];

  // ---------------------------------------------------------------------------- queue ops
  // A stop frees nothing: a send in progress runs to its end, and its last cut frees the
  // context. A disable or scrub frees the queue's live context on the push's port. An
  // enable finds one only when it follows a stop directly (qm enables a queue in error
  // state) with the stopped send unfinished: it frees it too, so that the new enable's
  // first large send does not share the queue with it and its credit returns; it matches
  // on every port, since the enable's port need not be the stopped send's. One queue owns
  // at most one live context, so free_hit is one-hot or zero.
  logic qcfg_any_port;  // the operation frees its queue's context on whichever port

  assign qcfg_free     = qcfg_s0_valid && (qcfg_s0_op != QOP_STOP);
  assign qcfg_any_port = (qcfg_s0_op == QOP_ENABLE);

  for (genvar p = 0; p < NumPorts; p++) begin : g_hit
    for (genvar c = 0; c < NumCtx; c++) begin : g_c
      assign free_hit[p][c] = qcfg_free && (qcfg_any_port || (qcfg_s0_port == PORT_W'(p))) &&
                              ctx_valid[p][c] && ctx_live[p][c] &&
                              (ctx_f[p][c].qid == qcfg_s0_qid);
    end
  end

  // ---------------------------------------------------------------------------- state
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic [NumCtx-1:0] cut_hit;
    for (genvar c = 0; c < NumCtx; c++) begin : g_cut
      assign cut_hit[c] = cut_en && (rd_port == PortIdxW'(p)) && (rd_ctx == CtxW'(c));
    end

    // The cut's own free wins over a queue operation in the same cycle (its charge returns
    // the credit with ctx_rel), so exactly one credit returns per context.
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        txdma_txsched_ctx_free[p] <= 1'b0;
      end else begin
        txdma_txsched_ctx_free[p] <= |(free_hit[p] & ~(cut_last ? cut_hit : '0));
      end
    end

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        ctx_valid[p] <= '0;
        ctx_live[p]  <= '0;
      end else begin
        for (int c = 0; c < NumCtx; c++) begin
          if (alloc_en && (alloc_port == PortIdxW'(p)) && (alloc_idx == CtxW'(c))) begin
            ctx_valid[p][c] <= 1'b1;
            ctx_live[p][c]  <= 1'b0;
          end else if (fin_free && (fin_port == PortIdxW'(p)) && (fin_ctx == CtxW'(c))) begin
            ctx_valid[p][c] <= 1'b0;
          end else if (fin_live && (fin_port == PortIdxW'(p)) && (fin_ctx == CtxW'(c))) begin
            ctx_live[p][c] <= 1'b1;
          end else if (free_hit[p][c] || (cut_hit[c] && cut_last)) begin
            ctx_valid[p][c] <= 1'b0;
            ctx_live[p][c]  <= 1'b0;
          end
        end
      end
    end

    // Failed state of the live send: cleared at allocation, set by a failure report whose
    // job number is the send's first (a report of an earlier send on a reused context, or
    // of a send whose context is freed, matches nothing).
    logic [NumCtx-1:0] fail_hit;
    for (genvar c = 0; c < NumCtx; c++) begin : g_fail
      logic live_c;
      assign live_c = ctx_valid[p][c] && ctx_live[p][c];
      assign fail_hit[c] = live_c && (
          (drn_fail_valid[p] && (CtxW'(drn_fail[p].ctx) == CtxW'(c)) &&
           (drn_fail[p].seq == ctx_f[p][c].seq)) ||
          (off_fail_valid[p] && (CtxW'(off_fail[p].ctx) == CtxW'(c)) &&
           (off_fail[p].seq == ctx_f[p][c].seq)));
    end

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        ctx_fail[p] <= '0;
      end else begin
        for (int c = 0; c < NumCtx; c++) begin
          if (alloc_en && (alloc_port == PortIdxW'(p)) && (alloc_idx == CtxW'(c))) begin
            ctx_fail[p][c] <= 1'b0;
          end else if (fail_hit[c]) begin
            ctx_fail[p][c] <= 1'b1;
          end
        end
      end
    end

    // Send fields and cursor: datapath registers, written at allocation, probe end, cut and
    // cursor update (never two of them for one context in one cycle).
    always_ff @(posedge core_clk) begin
      for (int c = 0; c < NumCtx; c++) begin
        if (alloc_en && (alloc_port == PortIdxW'(p)) && (alloc_idx == CtxW'(c))) begin
          ctx_f[p][c] <= alloc_fields;
        end
        if (fin_live && (fin_port == PortIdxW'(p)) && (fin_ctx == CtxW'(c))) begin
          ctx_cur[p][c] <= fin_cur;
          ctx_cnt[p][c] <= fin_desc_count;
        end else if (cut_hit[c]) begin
          ctx_cur[p][c].left <= cut_left;
        end else if (cur_wr_en && (cur_wr_port == PortIdxW'(p)) && (cur_wr_ctx == CtxW'(c))) begin
          ctx_cur[p][c].d   <= cur_wr_d;
          ctx_cur[p][c].off <= cur_wr_off;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------- rows
  // Written only while a probe's descriptors arrive and read only while a continuation is
  // cut; the collector does one or the other, so a row is never read in its write cycle.
  logic [RamAddrW-1:0] row_wr_addr;
  logic [RamAddrW-1:0] row_rd_addr;

  if (NumPorts > 1) begin : g_addr_ports
    assign row_wr_addr = {row_wr_port, row_wr_ctx, row_wr_row};
    assign row_rd_addr = {rd_port, rd_ctx, row_rd_row};
  end else begin : g_addr_one
    assign row_wr_addr = {row_wr_ctx, row_wr_row};
    assign row_rd_addr = {rd_ctx, row_rd_row};
    logic unused_port;
    assign unused_port = ^{row_wr_port, rd_port};
  end

  ebt_ram_1r1w #(
    .Width($bits(txd_row_t)),
    .Depth(RamDepth)
  ) u_rows (
    .clk    (core_clk),
    .wr_en  (row_wr_en),
    .wr_addr(row_wr_addr),
    .wr_data(row_wr_data),
    .rd_en  (row_rd_en),
    .rd_addr(row_rd_addr),
    .rd_data(row_rd_data)
  );

endmodule
