// ebt_qm_notify: doorbell coalescing toward the descriptor fetcher.
// Function: one pending bit per TX and per RX queue (two ebt_bitmap_rr, round-robin search)
//           and a producer index RAM written by every applied doorbell. A doorbell to a
//           queue already pending, or waiting in a bitmap's grant register, adds nothing;
//           the producer index is read from the RAM when the notification is sent, so the
//           latest index is delivered. TX and RX grants alternate.
// Latency:  doorbell applied at edge t: fetch request valid after edge t+3 at the earliest.
// Handshakes: qm_dfetch_fetch valid/ready; pops only while quiet (no qcfg push queued or
//           recent) so a queue's enable reaches dfetch before its first notification.
module ebt_qm_notify
  import ebt_pkg::*;
  import ebt_qm_pkg::*;
#(
  parameter ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::CFG_DUAL
) (
  input  logic                            clk,
  input  logic                            rst_n,
  // producer index updates from the context pipeline
  input  logic                            prod_wr_valid,
  input  logic           [  QM_KEY_W-1:0] prod_wr_key,
  input  logic           [RING_IDX_W-1:0] prod_wr_data,
  input  logic                            pend_set,
  input  logic                            quiet,
  // fetch notification
  output logic                            qm_dfetch_fetch_valid,
  input  logic                            qm_dfetch_fetch_ready,
  output ebt_fetch_req_t                  qm_dfetch_fetch
);

  localparam int unsigned NumQ = Cfg.num_txq;
  localparam int unsigned QW = ebt_cfg_pkg::idx_w(NumQ);
  localparam int unsigned RamAw = QW + 1;

  logic [QW-1:0] set_q;
  logic          set_rx;
  logic          bm_set        [2];
  logic          bm_grant_valid[2];
  logic          bm_grant_ready[2];
  logic [QW-1:0] bm_grant_idx  [2];
  logic          pick_rx;
  logic          pick_valid;
  logic          pop;
  logic          rx_first;

  assign set_q  = prod_wr_key[QW-1:0];
  assign set_rx = prod_wr_key[QM_KEY_W-1];

  for (genvar d = 0; d < 2; d++) begin : g_dir
    // A queue waiting in the grant register is already pending: absorb the set.
    assign bm_set[d] = prod_wr_valid && pend_set && (set_rx == d[0])
                    && !(bm_grant_valid[d] && (bm_grant_idx[d] == set_q));

    ebt_bitmap_rr #(
      .N   (NumQ),
      .Ways(32)
    ) u_pend (
      .clk        (clk),
      .rst_n      (rst_n),
      .set_valid  (bm_set[d]),
      .set_idx    (set_q),
      .clr_valid  (1'b0),
      .clr_idx    ('0),
      .grant_valid(bm_grant_valid[d]),
      .grant_ready(bm_grant_ready[d]),
      .grant_idx  (bm_grant_idx[d])
    );
  end

  // Alternate between TX and RX when both have a pending queue.
  always_comb begin
    pick_valid = bm_grant_valid[0] || bm_grant_valid[1];
    if (bm_grant_valid[0] && bm_grant_valid[1]) begin
      pick_rx = rx_first;
    end else begin
      pick_rx = bm_grant_valid[1];
    end
  end

  assign pop = pick_valid && quiet && (!qm_dfetch_fetch_valid || qm_dfetch_fetch_ready);
  assign bm_grant_ready[0] = pop && !pick_rx;
  assign bm_grant_ready[1] = pop && pick_rx;

  // -------------------------------------------------------------- producer index RAM
  logic [     RamAw-1:0] rd_addr;
  logic [RING_IDX_W-1:0] rd_data;
  logic                  fwd_hit;
  logic [RING_IDX_W-1:0] fwd_prod;
  logic                  out_fwd;
  logic [        QW-1:0] out_q;
  logic                  out_rx;

  assign rd_addr = {pick_rx, bm_grant_idx[pick_rx]};
  assign fwd_hit = prod_wr_valid && ({prod_wr_key[QM_KEY_W-1], set_q} == rd_addr);

  ebt_ram_1r1w #(
    .Width(RING_IDX_W),
    .Depth(2 * NumQ)
  ) u_prod_ram (
    .clk    (clk),
    .wr_en  (prod_wr_valid),
    .wr_addr({prod_wr_key[QM_KEY_W-1], set_q}),
    .wr_data(prod_wr_data),
    .rd_en  (pop),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_dfetch_fetch_valid <= 1'b0;
      rx_first              <= 1'b0;
    end else begin
      if (pop) begin
        qm_dfetch_fetch_valid <= 1'b1;
        rx_first              <= !pick_rx;
      end else if (qm_dfetch_fetch_ready) begin
        qm_dfetch_fetch_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      out_q    <= bm_grant_idx[pick_rx];
      out_rx   <= pick_rx;
      out_fwd  <= fwd_hit;
      fwd_prod <= prod_wr_data;
    end
  end

  always_comb begin
    qm_dfetch_fetch          = '0;
    qm_dfetch_fetch.rx       = out_rx;
    qm_dfetch_fetch.qid      = QID_W'(out_q);
    qm_dfetch_fetch.prod_idx = out_fwd ? fwd_prod : rd_data;
  end

endmodule
