// ebt_txoff_fin: finalize and commit stage of the transmit offload pipeline.
// Function: joins, in frame order, the window sums, the frame end record and the body sum; decides
//           the frame's status (read error, too long, malformed, source denied, large send refused,
//           sent; a job that txdma flushed after its meta and a segment of a forgotten or failed
//           send are dropped silently); keeps each context's failed state and status, and reports a
//           first segment's failure (fail_*) so that txdma ends the send; finishes the TCP/UDP
//           checksum (zero UDP result sent as FFFF) and the IPv4 header checksum (a segment's by
//           incremental update, ebt_csum_incr), and for a tunneled packet the inner IPv4 header,
//           inner TCP/UDP and outer UDP checksums (the outer over the inner ones as sent, or zero).
//           Holds the header ring (HdrBanks ebt_ram_1r1w banks of beats written as they are
//           routed), reads each header row from it, writes every inserted or rewritten field at its
//           beat and lane (one enable per field and word) and the row into its reserved TX buffer
//           row; then hands the frame to the TX buffer reader and requests its completion in order
//           (a large send: one, at its last job, with its failed segment's status, if any).
// Latency:  1 cycle from the three records to the first header row write request on Dual
//           (2 on Compact, two reads per row; 2 for a segment over IPv4: the incremental
//           update; 3 for a tunneled packet: the outer UDP checksum); one row per granted
//           write slot, the next row's reads from that slot on; commit with the last row.
// Handshakes: wres/end/body valid-ready in; hold_wr valid-ready; rd valid-ready;
//           cmpl valid-ready; ring_free, frame_done and fail_valid are pulses.
module ebt_txoff_fin #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg       = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           DataW     = Cfg.data_w,
  localparam int unsigned           RingBeats = 4096 / DataW,
  localparam int unsigned           RingIdxW  = $clog2(RingBeats),
  localparam int unsigned           RowW      = ebt_txoff_pkg::TXOFF_ROW_BEATS * DataW,
  localparam int unsigned           TxRows    = Cfg.txbuf_bytes / (RowW / 8),
  localparam int unsigned           RowAddrW  = $clog2(TxRows)
) (
  input logic clk,
  input logic rst_n,
  // header ring writes (route stage)
  input logic hdr_wr_en,
  input logic [RingIdxW-1:0] hdr_wr_idx,
  input logic [DataW-1:0] hdr_wr_data,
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
  // large send failed at its first segment (to txdma, pulse at the segment's commit)
  output logic fail_valid,
  output ebt_pkg::ebt_tx_seg_fail_t fail,
  output logic [ebt_txoff_pkg::TXOFF_NW_W-1:0] ring_free_nw  // ring beats freed with it
);

  import ebt_pkg::*;
  import ebt_txoff_pkg::*;

  localparam int unsigned RowBeats = TXOFF_ROW_BEATS;
  localparam int unsigned RowBytes = RowW / 8;
  localparam int unsigned WinBytes = (RowBytes >= 128) ? RowBytes : 128;
  localparam int unsigned NumCtx = Cfg.tso_ctx;
  localparam int unsigned RowWords = RowBytes / 2;
  localparam int unsigned WinRows = WinBytes / RowBytes;
  localparam int unsigned RowIdxW = (WinRows > 1) ? $clog2(WinRows) : 1;
  // Banks of the header ring: a row in one read where the ring holds at most two rows (its
  // banks then stay in flops), else two reads per row from banks the size of a macro.
  localparam int unsigned HdrBanks = (RingBeats <= 2 * RowBeats) ? RowBeats : RowBeats / 2;
  localparam int unsigned BankW = $clog2(HdrBanks);
  localparam int unsigned BankDepth = RingBeats / HdrBanks;
  localparam int unsigned BankAddrW = (BankDepth <= 2) ? 1 : $clog2(BankDepth);
  localparam int unsigned RdPerRow = RowBeats / HdrBanks;
  localparam int unsigned GrpW = $clog2(RdPerRow + 1);

  if ((HdrBanks < 2) || (RowBeats % HdrBanks != 0) || (BankDepth < 2)) begin : g_bad_banks
    $error("ebt_txoff_fin: header ring banks must divide a row and hold two beats each");
  end
  if (WinRows > 2) begin : g_bad_win
    $error("ebt_txoff_fin: a header window of more than two rows");
  end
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
  assign join_bad_len = (wres.prs.l4_en || wres.prs.il4_en)
                     && ((wres.prs.ip_end > TXOFF_IPEND_W'(frm_end.len))
                         || ((frm_end.len > TXOFF_LEN_W'(WinBytes))
                             && (wres.prs.ip_end != TXOFF_IPEND_W'(frm_end.len))));

  // Large sends: a segment of a send that has failed (at its first segment's checks or a
  // read error) is dropped silently, and the send's last job (a last segment cut before
  // txdma learnt of the failure, or the end that txdma sends instead of the next segment,
  // seg_end) completes it with the failed segment's status; the failed state is read as it
  // will be after the frame now committing, which may belong to the same send. Every read
  // of the send is answered before its last job's commit: the job's own reads before its
  // last beat, those of its earlier segments before its meta (txdma drains in job order).
  logic           [NumCtx-1:0] ctx_fail;
  logic           [NumCtx-1:0] ctx_fail_d;
  ebt_tx_status_e              ctx_st                                                   [NumCtx];
  ebt_tx_status_e              ctx_st_d                                                 [NumCtx];
  logic                        join_failed;  // a continuation of a send that has failed
  logic                        join_cont;
  logic                        join_first;
  logic                        join_silent;
  logic                        join_cmpl;
  // The job record of which the join reads some fields.
  /* verilator lint_off UNUSEDSIGNAL */
  txoff_job_t                  join_job;
  /* verilator lint_on UNUSEDSIGNAL */

  assign join_job    = frm_end.job;
  assign join_cont   = join_job.seg.seg && !join_job.seg.first;
  assign join_first  = join_job.seg.seg && join_job.seg.first;
  assign join_failed = join_cont && ctx_fail_d[CtxIdxW'(join_job.seg.ctx)];
  // A job flushed after its meta has no completion and is no error (a disable or reset).
  assign join_silent = join_job.silent || frm_end.flush || (join_failed && !join_job.seg.last);

  always_comb begin
    if (join_failed) join_status = ctx_st_d[CtxIdxW'(join_job.seg.ctx)];
    else if (frm_end.err) join_status = TXS_RD_ERR;
    else if (frm_end.too_long) join_status = TXS_TOO_LONG;
    else if (join_job.tso_bad) join_status = TXS_TSO_BAD;
    else if (!join_job.seg.seg && (wres.prs.malformed || join_bad_len)) begin
      join_status = TXS_MALFORMED;
    end else if (join_job.sav_deny) join_status = TXS_SRC_DENIED;
    else if (join_first && wres.prs.tso_bad) join_status = TXS_TSO_BAD;
    else join_status = TXS_OK;
  end

  // One completion per packet; one per large send, at its last job.
  assign join_cmpl = !join_silent && (!join_job.seg.seg || join_job.seg.last);

  // ------------------------------------------------------------------------------------
  // Header ring: banks of beats; ring beat q is word q / HdrBanks of bank q mod HdrBanks
  // ------------------------------------------------------------------------------------
  logic                           rd_issue;  // read a group of header beats
  logic [RingIdxW-1:0]            rd_base;
  logic [ RowIdxW-1:0]            rd_row;
  logic [    GrpW-1:0]            rd_grp;
  logic [RingIdxW-1:0]            rd_first;  // ring beat of the group's first beat
  logic [HdrBanks-1:0][DataW-1:0] bank_q;
  logic [HdrBanks-1:0][DataW-1:0] grp_q;  // the group read, in beat order

  assign rd_first = rd_base + RingIdxW'(32'(rd_row) * RowBeats) + RingIdxW'(32'(rd_grp) * HdrBanks);

  for (genvar k = 0; k < HdrBanks; k++) begin : g_bank
    logic [   BankW-1:0] dk;  // beat of the group that lies in this bank
    logic [RingIdxW-1:0] q;  // its ring beat
    assign dk = BankW'(k) - rd_first[BankW-1:0];
    assign q  = rd_first + RingIdxW'(dk);
    ebt_ram_1r1w #(
      .Width(DataW),
      .Depth(BankDepth)
    ) u_bank (
      .clk    (clk),
      .wr_en  (hdr_wr_en && (hdr_wr_idx[BankW-1:0] == BankW'(k))),
      .wr_addr(BankAddrW'(hdr_wr_idx >> BankW)),
      .wr_data(hdr_wr_data),
      .rd_en  (rd_issue),
      .rd_addr(BankAddrW'(q >> BankW)),
      .rd_data(bank_q[k])
    );
  end

  // ------------------------------------------------------------------------------------
  // c: final checksums, header row reads and writes, commit
  // ------------------------------------------------------------------------------------
  // Records of which the commit stage reads some fields.
  /* verilator lint_off UNUSEDSIGNAL */
  txoff_prs_t                   c_prs;
  txoff_end_t                   c_end;
  /* verilator lint_on UNUSEDSIGNAL */
  ebt_tx_status_e               c_status;
  logic           [       15:0] c_ip_sum;
  logic           [       15:0] c_l4_sum;  // window and body, folded
  logic           [       15:0] c_ip_csum;
  logic           [       15:0] c_l4_csum;
  logic                         c_drop;
  logic           [RowIdxW-1:0] c_row;  // header row being read and written
  logic           [   GrpW-1:0] c_grp;  // reads issued for the row
  logic           [RowIdxW-1:0] c_nrows;  // header rows of the frame, minus one
  logic                         c_rows_done;
  logic                         c_wr_fire;  // a header row is written this cycle
  logic                         c_last_row;  // the last header row is written
  logic                         c_ready;  // rows written (none for a drop)
  logic                         c_silent;  // dropped without completion
  logic                         c_cmpl;  // the frame has a completion
  logic                         c_seg;  // segment of a large send: rewritten fields
  logic           [        1:0] c_hc_age;  // cycles until the incremental update
  logic                         c_hc_wait;  // header row 0 waits for it
  // Tunneled packet: inner sums (window and body), the outer UDP checksum in two adds.
  logic           [       15:0] c_iip_sum;
  logic           [       15:0] c_il4_sum;
  logic           [       15:0] c_il4_csum;
  logic           [       15:0] c_oadd_iip;  // inner IPv4 checksum field as sent
  logic           [       15:0] c_oadd_il4;  // inner L4 checksum field as sent
  logic           [       15:0] c_osum1;  // outer window and body + inner IPv4 field
  logic           [       15:0] c_oadd2;
  logic           [       15:0] c_osum2;  // + inner L4 field
  logic           [       15:0] c_ocsum;
  logic           [        1:0] c_tn_age;  // cycles until the outer UDP checksum
  logic                         c_tn_wait;
  // Groups of the row read before its last (none where a row is one read).
  localparam int unsigned StageN = (RdPerRow > 1) ? RdPerRow - 1 : 1;
  logic [StageN-1:0][HdrBanks-1:0][DataW-1:0] c_stage;

  assign c_ip_csum  = ~c_ip_sum;
  assign c_l4_csum  = (c_prs.udp && (c_l4_sum == 16'hFFFF)) ? 16'hFFFF : ~c_l4_sum;

  // Outer UDP checksum of a tunneled packet: the outer sum leaves both inner checksum
  // fields out; each is added as sent (inserted, or as written where the window sum left
  // it out). Two registered adds after the join; the header rows wait for them.
  assign c_il4_csum = (c_prs.il4_udp && (c_il4_sum == 16'hFFFF)) ? 16'hFFFF : ~c_il4_sum;
  assign c_oadd_iip = c_prs.iip_en ? ~c_iip_sum : (c_prs.iip_excl ? c_prs.iip_orig : 16'h0000);
  assign c_oadd_il4 = c_prs.il4_en ? c_il4_csum : (c_prs.il4_excl ? c_prs.il4_orig : 16'h0000);
  assign c_ocsum    = (c_osum2 == 16'hFFFF) ? 16'hFFFF : ~c_osum2;

  always_ff @(posedge clk) begin
    if (c_valid) begin
      c_osum1 <= ebt_csum_pkg::ones_add16(c_l4_sum, c_oadd_iip);
      c_oadd2 <= c_oadd_il4;
      c_osum2 <= ebt_csum_pkg::ones_add16(c_osum1, c_oadd2);
    end
  end

  // The end of a failed send carries no frame (its status is the failed segment's).
  assign c_drop     = (c_status != TXS_OK) || c_silent || c_end.job.seg_end;
  assign c_wr_fire  = hold_wr_valid && hold_wr_ready;
  assign c_last_row = c_wr_fire && (c_row == c_nrows);
  assign c_ready    = c_valid && (c_rows_done || c_drop || c_last_row);

  // Commit when the rows are written and the reader and, if the frame has a completion,
  // the completion channel take the frame.
  assign c_adv      = c_ready && rd_ready && (!c_cmpl || cmpl_ready);

  // Reads: row 0's first group at the join; the row's further groups in the next cycles;
  // the next row's first group in the cycle its previous row is written.
  always_comb begin
    rd_base  = RingIdxW'(c_prs.base);
    rd_row   = c_row;
    rd_grp   = c_grp;
    rd_issue = 1'b0;
    if (join_fire) begin
      rd_base  = RingIdxW'(wres.prs.base);
      rd_row   = '0;
      rd_grp   = '0;
      rd_issue = 1'b1;
    end else if (c_wr_fire && !c_last_row) begin
      rd_row   = c_row + 1'b1;
      rd_grp   = '0;
      rd_issue = 1'b1;
    end else if (c_valid && !c_drop && !c_rows_done && (c_grp != '0)
                 && (c_grp < GrpW'(RdPerRow))) begin
      rd_issue = 1'b1;
    end
  end

  // Failed state and status of the contexts: set by a segment that fails (the first one of
  // the send), cleared by a first segment that passes; silent drops leave them.
  logic c_upd;  // a segment that is not silent commits

  assign c_upd = c_adv && c_seg && !c_silent;

  always_comb begin
    ctx_fail_d = ctx_fail;
    ctx_st_d   = ctx_st;
    if (c_upd && (c_end.job.seg.first || !ctx_fail[CtxIdxW'(c_end.job.seg.ctx)])) begin
      ctx_fail_d[CtxIdxW'(c_end.job.seg.ctx)] = (c_status != TXS_OK);
      ctx_st_d[CtxIdxW'(c_end.job.seg.ctx)]   = c_status;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctx_fail <= '0;
    else ctx_fail <= ctx_fail_d;
  end

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (c_upd && (CtxIdxW'(c_end.job.seg.ctx) == CtxIdxW'(c))) ctx_st[c] <= ctx_st_d[c];
    end
  end

  // A first segment that fails and does not end its send: txdma ends the send at its next
  // cut (the send is named by the first segment's job number; its context may be reused).
  assign fail_valid = c_upd && c_end.job.seg.first && !c_end.job.seg.last && (c_status != TXS_OK);
  assign fail.ctx   = c_end.job.seg.ctx;
  assign fail.seq   = c_end.job.seq;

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
      c_grp       <= '0;
      c_rows_done <= 1'b0;
      c_hc_age    <= '0;
      c_tn_age    <= '0;
    end else begin
      // A tunneled packet's outer UDP checksum is final three cycles after the join.
      if (join_fire) c_tn_age <= wres.prs.tun ? 2'd3 : 2'd0;
      else if (c_tn_age != '0) c_tn_age <= c_tn_age - 1'b1;
      // The update of the frame joining now is final two cycles later (an earlier frame's
      // update may still be finishing: a dropped frame commits without waiting for it).
      if (join_fire) c_hc_age <= 2'd2;
      else if (c_hc_age != '0) c_hc_age <= c_hc_age - 1'b1;
      if (join_fire) begin
        c_valid     <= 1'b1;
        c_row       <= '0;
        c_grp       <= GrpW'(1);
        c_rows_done <= 1'b0;
      end else if (c_adv) begin
        c_valid <= 1'b0;
      end else if (c_wr_fire) begin
        c_row <= c_row + 1'b1;
        c_grp <= GrpW'(1);
        if (c_last_row) c_rows_done <= 1'b1;
      end else if (rd_issue) begin
        c_grp <= c_grp + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (join_fire) begin
      c_prs     <= wres.prs;
      c_end     <= frm_end;
      c_status  <= join_status;
      c_ip_sum  <= wres.ip_sum;
      c_l4_sum  <= ebt_csum_pkg::ones_add16(wres.l4_sum, body_sum);
      c_iip_sum <= wres.iip_sum;
      c_il4_sum <= ebt_csum_pkg::ones_add16(wres.il4_sum, body_sum);
      c_nrows   <= RowIdxW'((wres.prs.nw - 1'b1) >> 2);
      c_silent  <= join_silent;
      c_cmpl    <= join_cmpl;
      c_seg     <= join_job.seg.seg;
    end
  end

  // The group read last cycle, in beat order (the frame's first beat may lie in any bank).
  logic            rq_valid;  // a group was read last cycle
  logic [GrpW-1:0] rq_grp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rq_valid <= 1'b0;
    else rq_valid <= rd_issue;
  end

  always_ff @(posedge clk) begin
    if (rd_issue) rq_grp <= rd_grp;
  end

  for (genvar k = 0; k < HdrBanks; k++) begin : g_grp
    logic [BankW-1:0] bk;  // bank of the group's beat k
    assign bk       = BankW'(k) + c_prs.base[BankW-1:0];
    assign grp_q[k] = bank_q[bk];
  end

  // Groups before the last of a row wait in c_stage; the last is used from the RAM output.
  if (RdPerRow > 1) begin : g_stage
    always_ff @(posedge clk) begin
      for (int unsigned g = 0; g + 1 < RdPerRow; g++) begin
        if (rq_valid && (rq_grp == GrpW'(g))) c_stage[g] <= grp_q;
      end
    end
  end else begin : g_no_stage
    assign c_stage = '0;
  end

  // The incremental update is final two cycles after the join; row 0 holds the field.
  assign c_hc_wait = c_seg && c_prs.ip_en && (c_hc_age == 2'd2) && (c_row == '0);

  assign c_tn_wait = c_prs.tun && (c_tn_age > 2'd1);

  assign hold_wr_valid = c_valid && !c_drop && !c_rows_done && !c_hc_wait && !c_tn_wait
                      && (c_grp == GrpW'(RdPerRow));
  assign hold_wr_addr = RowAddrW'(c_end.start_row) + RowAddrW'(c_row);

  // Fields written into the header rows, each at its frame offset (network-order words at
  // even offsets): an enable per field, and per word of the row the field's value.
  // 0: IPv4 total length or IPv6 payload length; 1: IPv4 identification; 2: IPv4 header
  // checksum (the IP fields lie in bytes 16 to 33); 3, 4: TCP sequence number; 5: TCP data
  // offset and flags; 6: TCP/UDP checksum, or a tunnel's outer UDP checksum or zero (the L4
  // fields lie from byte 38); 7: inner IPv4 header checksum; 8: inner TCP/UDP checksum (the
  // inner fields lie from byte 74: Ethernet, IPv4, UDP, VXLAN, inner Ethernet, + 10).
  localparam int unsigned NumFld = 9;
  localparam int unsigned WinWords = WinBytes / 2;
  localparam int unsigned TagSets = 3;  // L3 offset 14, 18 or 22: no, one or two tags

  logic [NumFld-1:0]       f_en;
  logic [NumFld-1:0][15:0] f_val;  // network order
  logic [      15:0]       c_hc;

  assign c_hc     = c_seg ? incr_hc : c_ip_csum;
  assign f_en[0]  = c_seg;
  assign f_val[0] = c_prs.ip_len_new;
  assign f_en[1]  = c_seg && !c_prs.ipv6;
  assign f_val[1] = c_prs.ip_id_new;
  assign f_en[2]  = c_prs.ip_en;
  assign f_val[2] = c_hc;
  assign f_en[3]  = c_seg;
  assign f_val[3] = c_prs.seq_new[31:16];
  assign f_en[4]  = c_seg;
  assign f_val[4] = c_prs.seq_new[15:0];
  assign f_en[5]  = c_seg;
  assign f_val[5] = {8'h00, c_prs.flags_new};
  assign f_en[6]  = c_prs.l4_en || c_prs.ozero;
  assign f_val[6] = c_prs.ozero ? 16'h0000 : (c_prs.tun ? c_ocsum : c_l4_csum);
  assign f_en[7]  = c_prs.iip_en;
  assign f_val[7] = ~c_iip_sum;
  assign f_en[8]  = c_prs.il4_en;
  assign f_val[8] = c_il4_csum;

  // Each field's word (offset / 2) from one decode of the offset it is placed from: the IP
  // fields from the L3 offset (total length at + 2, IPv6 payload length at + 4,
  // identification at + 4, checksum at + 10), the L4 fields from the L4 offset (sequence
  // number at + 4 and + 6, flags at + 12, TCP checksum at + 16, UDP checksum at + 6), the
  // inner fields from their own offsets. w_hit[q][f]: field f lies in window word q.
  localparam int unsigned L4FldLo = 19;  // the lowest word of an L4 field (byte 38)
  localparam int unsigned L4Lo = L4FldLo - 8;  // the lowest L4 offset word that places one
  localparam int unsigned InLo = 37;  // the lowest word of an inner field (byte 74)

  logic [    TagSets-1:0]             l3_at;  // L3 offset 14 + 4 t
  logic [WinWords-3:L4Lo]             l4_at;  // L4 offset 2 q
  logic [WinWords-1:InLo]             iip_at;  // inner IPv4 checksum at 2 q
  logic [WinWords-1:InLo]             il4_at;  // inner TCP/UDP checksum at 2 q
  logic [   WinWords-1:0][NumFld-1:0] w_hit;

  for (genvar t = 0; t < TagSets; t++) begin : g_l3_at
    assign l3_at[t] = (c_prs.l3_ofs == TXOFF_OFS_W'(14 + 4 * t));
  end

  for (genvar q = L4Lo; q <= WinWords - 3; q++) begin : g_l4_at
    assign l4_at[q] = (c_prs.l4_ofs == TXOFF_OFS_W'(2 * q));
  end

  for (genvar q = InLo; q < WinWords; q++) begin : g_in_at
    assign iip_at[q] = (c_prs.iip_pos == TXOFF_OFS_W'(2 * q));
    assign il4_at[q] = (c_prs.il4_pos == TXOFF_OFS_W'(2 * q));
  end

  // A field is only looked for where it can lie.
  for (genvar q = 0; q < WinWords; q++) begin : g_w_hit
    logic [2:0] at;  // the IP fields
    always_comb begin
      at = '0;
      for (int unsigned t = 0; t < TagSets; t++) begin
        if (q == 8 + 2 * t) at[0] = l3_at[t] && !c_prs.ipv6;
        if (q == 9 + 2 * t) at[0] = l3_at[t] && c_prs.ipv6;
        if (q == 9 + 2 * t) at[1] = l3_at[t];
        if (q == 12 + 2 * t) at[2] = l3_at[t];
      end
    end
    if (q >= L4FldLo) begin : g_l4
      assign w_hit[q][6:3] = {
        c_prs.udp ? l4_at[q-3] : l4_at[q-8], l4_at[q-6], l4_at[q-3], l4_at[q-2]
      } & f_en[6:3];
    end else begin : g_no_l4
      assign w_hit[q][6:3] = '0;
    end
    if (q >= InLo) begin : g_inner
      assign w_hit[q][8:7] = {il4_at[q], iip_at[q]} & f_en[8:7];
    end else begin : g_no_inner
      assign w_hit[q][8:7] = '0;
    end
    assign w_hit[q][2:0] = at[2:0] & f_en[2:0];
  end

  // The row as read, then every word with the field that lies in it.
  logic [RowW-1:0] c_row_raw;

  for (genvar g = 0; g < RdPerRow; g++) begin : g_raw
    if (g + 1 < RdPerRow) begin : g_staged
      assign c_row_raw[g*HdrBanks*DataW+:HdrBanks*DataW] = c_stage[g];
    end else begin : g_ram
      assign c_row_raw[g*HdrBanks*DataW+:HdrBanks*DataW] = grp_q;
    end
  end

  for (genvar w = 0; w < RowWords; w++) begin : g_word
    logic [NumFld-1:0] hit;
    logic [      15:0] raw;  // bus order: the byte at the even offset in bits 7:0
    logic [      15:0] val;
    always_comb begin
      hit = '0;
      val = '0;
      for (int unsigned r = 0; r < WinRows; r++) begin
        if (32'(c_row) == r) hit = hit | w_hit[r*RowWords+w];
      end
      for (int unsigned f = 0; f < NumFld; f++) begin
        if (hit[f]) val = val | {f_val[f][7:0], f_val[f][15:8]};
      end
      // The flags are the byte at the odd offset; the data offset byte stays.
      if (hit[5]) val[7:0] = raw[7:0];
    end
    assign raw                    = c_row_raw[16*w+:16];
    assign hold_wr_data[16*w+:16] = (hit != '0) ? val : raw;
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
  assign ring_free_nw = c_prs.nw;

  logic unused_fin;
  assign unused_fin = ^{incr_valid, c_stage, rq_grp, rq_valid, c_end.job.ip_csum, c_end.job.l4_csum,
                       c_end.job.tun, c_end.job.iip_csum, c_end.job.il4_csum, c_end.job.vlan_ins,
                       c_end.job.runt, c_end.job.tso_bad, c_end.job.sav_deny, c_end.job.silent,
                       c_end.job.seg.last, c_end.job.seg.idx, c_end.job.seg.off,
                       c_end.job.seg.hdr_end, c_end.job.seg.len};

endmodule
