// ebt_txoff_fin: finalize and commit stage of the transmit offload pipeline.
// Function: joins, in frame order, the window sums, the frame end record and the body sum;
//           decides the frame's status (read error, too long, malformed, source denied, large
//           send refused, or sent; a segment of a forgotten or failed send is dropped
//           silently); keeps each context's failed state; finishes the TCP/UDP checksum with
//           the pseudo-header (zero UDP result sent as FFFF) and the IPv4 header checksum (a
//           segment's by incremental update of the template's, ebt_csum_incr); writes the
//           held header rows of the header ring, with checksums and a segment's rewritten
//           fields patched in, into the TX buffer rows reserved for them; then hands the
//           frame to the TX buffer reader and requests its completion (a large send: one, at
//           its failure or its last segment), in order.
// Latency:  1 cycle from the three records to the first header row write request (3 for a
//           segment over IPv4: the incremental update); one row per granted write slot;
//           commit in the cycle the last row is written.
// Handshakes: wres/end/body valid-ready in; hold_wr valid-ready; rd valid-ready;
//           cmpl valid-ready; drop_credit, ring_free and frame_done are pulses.
module ebt_txoff_fin #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg       = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           DataW     = Cfg.data_w,
  localparam int unsigned           RingBeats = 4096 / DataW,
  localparam int unsigned           RowW      = ebt_txoff_pkg::TXOFF_ROW_BEATS * DataW,
  localparam int unsigned           TxRows    = Cfg.txbuf_bytes / (RowW / 8),
  localparam int unsigned           RowAddrW  = $clog2(TxRows)
) (
  input logic clk,
  input logic rst_n,
  // header ring
  input logic [DataW-1:0] ring[RingBeats],
  // per-frame records, in frame order
  input logic wres_valid,
  output logic wres_ready,
  input ebt_txoff_pkg::txoff_wres_t wres,
  input logic end_valid,
  output logic end_ready,
  input ebt_txoff_pkg::txoff_end_t frm_end,
  input logic body_valid,
  output logic body_ready,
  input logic [15:0] body_sum,
  // header row writes into the TX buffer
  output logic hold_wr_valid,
  input logic hold_wr_ready,
  output logic [RowAddrW-1:0] hold_wr_addr,
  output logic [RowW-1:0] hold_wr_data,
  // committed or dropped frame to the TX buffer reader
  output logic rd_valid,
  input logic rd_ready,
  output ebt_txoff_pkg::txoff_rd_t rd,
  // completion request
  output logic cmpl_valid,
  input logic cmpl_ready,
  output ebt_pkg::ebt_cmpl_req_t cmpl,
  // frame retired from the header ring
  output logic frame_done,  // pulse
  output logic [ebt_txoff_pkg::TXOFF_NW_W-1:0] ring_free_nw,  // ring beats freed with it
  output logic drop_credit  // pulse: a dropped job's credit
);

  import ebt_pkg::*;
  import ebt_txoff_pkg::*;

  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned RowBeats = TXOFF_ROW_BEATS;
  localparam int unsigned RowBytes = RowW / 8;
  localparam int unsigned WinBytes = (RowBytes >= 128) ? RowBytes : 128;
  localparam int unsigned RingIdxW = $clog2(RingBeats);
  localparam int unsigned NumCtx = Cfg.tso_ctx;
  localparam int unsigned CtxIdxW = ebt_cfg_pkg::idx_w(NumCtx);

  // ------------------------------------------------------------------------------------
  // Join the three records and decide the status, into the commit stage
  // ------------------------------------------------------------------------------------
  logic           c_valid;
  logic           c_adv;
  logic           join_fire;
  ebt_tx_status_e join_status;
  logic           join_bad_len;

  assign join_fire = wres_valid && end_valid && body_valid && (c_adv || !c_valid);
  assign wres_ready = join_fire;
  assign end_ready = join_fire;
  assign body_ready = join_fire;

  // The L4 checksum covers the datagram up to the IP length: it must lie inside the frame,
  // and a frame longer than the header window must end with the datagram (its body is
  // summed to the frame end).
  assign join_bad_len = wres.prs.l4_en
                     && ((wres.prs.ip_end > TXOFF_IPEND_W'(frm_end.len))
                         || ((frm_end.len > TXOFF_LEN_W'(WinBytes))
                             && (wres.prs.ip_end != TXOFF_IPEND_W'(frm_end.len))));

  // Large sends: a segment of a send that has failed (at its first segment's checks or a
  // read error) is dropped silently; the failed state is read as it will be after the
  // frame now committing, which may belong to the same send.
  logic       [NumCtx-1:0] ctx_fail;
  logic       [NumCtx-1:0] ctx_fail_d;
  logic                    join_cont;
  logic                    join_first;
  logic                    join_silent;
  logic                    join_cmpl;
  // The job record of which the join reads some fields.
  /* verilator lint_off UNUSEDSIGNAL */
  txoff_job_t              join_job;
  /* verilator lint_on UNUSEDSIGNAL */

  assign join_job    = frm_end.job;
  assign join_cont   = join_job.seg.seg && !join_job.seg.first;
  assign join_first  = join_job.seg.seg && join_job.seg.first;
  assign join_silent = join_job.silent || (join_cont && ctx_fail_d[CtxIdxW'(join_job.seg.ctx)]);

  always_comb begin
    if (frm_end.err) join_status = TXS_RD_ERR;
    else if (frm_end.too_long) join_status = TXS_TOO_LONG;
    else if (join_job.tso_bad) join_status = TXS_TSO_BAD;
    else if (!join_job.seg.seg && (wres.prs.malformed || join_bad_len)) begin
      join_status = TXS_MALFORMED;
    end else if (join_job.sav_deny) join_status = TXS_SRC_DENIED;
    else if (join_first && wres.prs.tso_bad) join_status = TXS_TSO_BAD;
    else join_status = TXS_OK;
  end

  // One completion per packet; one per large send, at its failure or its last segment.
  assign join_cmpl = !join_silent
                  && (!join_job.seg.seg || join_job.seg.last || (join_status != TXS_OK));

  // ------------------------------------------------------------------------------------
  // c: final checksums, header row writes, commit
  // ------------------------------------------------------------------------------------
  // Records of which the commit stage reads some fields.
  /* verilator lint_off UNUSEDSIGNAL */
  txoff_prs_t            c_prs;
  /* verilator lint_on UNUSEDSIGNAL */
  // Records of which the commit stage reads some fields.
  /* verilator lint_off UNUSEDSIGNAL */
  txoff_end_t            c_end;
  /* verilator lint_on UNUSEDSIGNAL */
  ebt_tx_status_e        c_status;
  logic           [15:0] c_ip_sum;
  logic           [15:0] c_l4_sum;  // pseudo-header, window and body, folded
  logic           [15:0] c_ip_csum;
  logic           [15:0] c_l4_csum;
  logic                  c_drop;
  logic           [ 1:0] c_row;  // header row being written
  logic           [ 1:0] c_nrows;  // header rows of the frame
  logic                  c_rows_done;
  logic                  c_last_row;  // the last header row is written this cycle
  logic                  c_ready;  // rows written (none for a drop)
  logic                  c_silent;  // dropped without completion
  logic                  c_cmpl;  // the frame has a completion
  logic                  c_seg;  // segment of a large send: rewritten fields
  logic           [ 1:0] c_hc_age;  // cycles until the incremental update is final
  logic                  c_hc_wait;  // header row 0 waits for it

  assign c_ip_csum  = ~c_ip_sum;
  assign c_l4_csum  = (c_prs.udp && (c_l4_sum == 16'hFFFF)) ? 16'hFFFF : ~c_l4_sum;

  assign c_drop     = (c_status != TXS_OK) || c_silent;
  assign c_last_row = hold_wr_valid && hold_wr_ready && (c_row == c_nrows - 1'b1);
  assign c_ready    = c_valid && (c_rows_done || c_drop || c_last_row);

  // Commit when the rows are written and the reader and, if the frame has a completion,
  // the completion channel take the frame.
  assign c_adv      = c_ready && rd_ready && (!c_cmpl || cmpl_ready);

  // Failed state of the contexts: set by a segment that fails, cleared by a first segment
  // that passes; silent drops leave it.
  always_comb begin
    ctx_fail_d = ctx_fail;
    if (c_adv && c_seg && !c_silent) begin
      if (c_end.job.seg.first) begin
        ctx_fail_d[CtxIdxW'(c_end.job.seg.ctx)] = (c_status != TXS_OK);
      end else if (c_status != TXS_OK) begin
        ctx_fail_d[CtxIdxW'(c_end.job.seg.ctx)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctx_fail <= '0;
    else ctx_fail <= ctx_fail_d;
  end

  // Incremental IPv4 header checksum of a segment: the template's checksum (the complement
  // of the window engine's sum of the template header) updated for its total length and
  // identification, one combined 16-bit change (the one's-complement sum of both words).
  logic        incr_valid;
  logic [15:0] incr_hc;

  ebt_csum_incr u_incr (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (join_fire),
    .in_hc    (~wres.ip_sum),
    .in_m_old (wres.prs.ip_m_old),
    .in_m_new (wres.prs.ip_m_new),
    .out_valid(incr_valid),
    .out_hc   (incr_hc)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid     <= 1'b0;
      c_row       <= '0;
      c_rows_done <= 1'b0;
      c_hc_age    <= '0;
    end else begin
      // The update of the frame joining now is final two cycles later (an earlier frame's
      // update may still be finishing: a dropped frame commits without waiting for it).
      if (join_fire) c_hc_age <= 2'd2;
      else if (c_hc_age != '0) c_hc_age <= c_hc_age - 1'b1;
      if (join_fire) begin
        c_valid     <= 1'b1;
        c_row       <= '0;
        c_rows_done <= 1'b0;
      end else if (c_adv) begin
        c_valid <= 1'b0;
      end else if (hold_wr_valid && hold_wr_ready) begin
        c_row <= c_row + 1'b1;
        if (c_last_row) c_rows_done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (join_fire) begin
      c_prs    <= wres.prs;
      c_end    <= frm_end;
      c_status <= join_status;
      c_ip_sum <= wres.ip_sum;
      c_l4_sum <= ebt_csum_pkg::ones_add16(wres.l4_sum, body_sum);
      c_nrows  <= 2'((wres.prs.win.nw + TXOFF_NW_W'(RowBeats - 1)) >> 2);
      c_silent <= join_silent;
      c_cmpl   <= join_cmpl;
      c_seg    <= join_job.seg.seg;
    end
  end

  // The incremental update is final two cycles after the join; row 0 holds the field.
  assign c_hc_wait     = c_seg && c_prs.ip_en && (c_hc_age == 2'd2) && (c_row == '0);

  // Header row c_row with the checksum fields replaced.
  assign hold_wr_valid = c_valid && !c_drop && !c_rows_done && !c_hc_wait;
  assign hold_wr_addr  = RowAddrW'(c_end.start_row) + RowAddrW'(c_row);

  // Positions of the fields a segment rewrites (network-order words at even offsets).
  logic [TXOFF_OFS_W:0] c_pos_len;  // IPv4 total length or IPv6 payload length
  logic [TXOFF_OFS_W:0] c_pos_id;
  logic [TXOFF_OFS_W:0] c_pos_seq;
  logic [TXOFF_OFS_W:0] c_pos_flags;  // word of the TCP data offset and flags
  logic [         15:0] c_hc;

  assign c_pos_len   = {1'b0, c_prs.l3_ofs} + (c_prs.ipv6 ? 10'd4 : 10'd2);
  assign c_pos_id    = {1'b0, c_prs.l3_ofs} + 10'd4;
  assign c_pos_seq   = {1'b0, c_prs.l4_ofs} + 10'd4;
  assign c_pos_flags = {1'b0, c_prs.l4_ofs} + 10'd12;
  assign c_hc        = c_seg ? incr_hc : c_ip_csum;

  always_comb begin
    for (int unsigned b = 0; b < RowBeats; b++) begin
      logic [RingIdxW-1:0] idx;
      idx = RingIdxW'(c_prs.win.base) + RingIdxW'(c_row) * RingIdxW'(RowBeats) + RingIdxW'(b);
      for (int unsigned w = 0; w < BeatBytes / 2; w++) begin
        logic [TXOFF_OFS_W:0] ofs;
        logic [         15:0] word;
        ofs  = (TXOFF_OFS_W + 1)'((32'(c_row) * RowBeats + b) * BeatBytes + 32'd2 * w);
        word = ring[idx][16*w+:16];
        if (c_seg && (ofs == c_pos_len)) begin
          word = {c_prs.ip_len_new[7:0], c_prs.ip_len_new[15:8]};
        end
        if (c_seg && !c_prs.ipv6 && (ofs == c_pos_id)) begin
          word = {c_prs.ip_id_new[7:0], c_prs.ip_id_new[15:8]};
        end
        if (c_seg && (ofs == c_pos_seq)) word = {c_prs.seq_new[23:16], c_prs.seq_new[31:24]};
        if (c_seg && (ofs == c_pos_seq + 10'd2)) begin
          word = {c_prs.seq_new[7:0], c_prs.seq_new[15:8]};
        end
        if (c_seg && (ofs == c_pos_flags)) word = {c_prs.flags_new, word[7:0]};
        if (c_prs.ip_en && (ofs == {1'b0, c_prs.ip_pos})) begin
          word = {c_hc[7:0], c_hc[15:8]};
        end
        if (c_prs.l4_en && (ofs == {1'b0, c_prs.l4_pos})) begin
          word = {c_l4_csum[7:0], c_l4_csum[15:8]};
        end
        hold_wr_data[(b*BeatBytes+32'd2*w)*8+:16] = word;
      end
    end
  end

  // Reader record and completion.
  assign rd_valid     = c_ready && (!c_cmpl || cmpl_ready);
  assign rd.drop      = c_drop;
  assign rd.start_row = c_end.start_row;
  assign rd.rows      = c_end.rows;
  assign rd.len       = c_end.len;

  ebt_tx_cmpl_t c_entry;
  always_comb begin
    c_entry            = '0;
    c_entry.status     = c_status;
    c_entry.desc_count = 8'(c_end.job.desc_count);
    c_entry.desc_idx   = c_end.job.first_idx;
  end

  assign cmpl_valid   = c_ready && c_cmpl && rd_ready;
  assign cmpl.rx      = 1'b0;
  assign cmpl.qid     = c_end.job.qid;
  assign cmpl.func    = c_end.job.func;
  assign cmpl.epoch   = c_end.job.epoch;
  assign cmpl.entry   = c_entry;

  assign frame_done   = c_adv;
  assign ring_free_nw = c_prs.win.nw;
  assign drop_credit  = c_adv && c_drop;

  logic unused_fin;
  assign unused_fin = ^{incr_valid, c_end.job.ip_csum, c_end.job.l4_csum, c_end.job.vlan_ins,
                       c_end.job.runt, c_end.job.tso_bad, c_end.job.sav_deny, c_end.job.silent,
                       c_end.job.seg.last, c_end.job.seg.idx, c_end.job.seg.off,
                       c_end.job.seg.hdr_end, c_end.job.seg.len};

endmodule
