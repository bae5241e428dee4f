// ebt_txoff_fin: finalize and commit stage of the transmit offload pipeline.
// Function: joins, in frame order, the window sums, the frame end record and the body sum;
//           decides the frame's status (read error, too long, malformed, or sent; a stale
//           job is dropped silently); finishes the TCP/UDP checksum with the pseudo-header
//           (zero UDP result sent as FFFF) and the IPv4 header checksum; writes the held
//           header rows of the header ring, with both checksums patched in, into the TX
//           buffer rows reserved for them; then hands the frame to the TX buffer reader and
//           requests its completion, in order.
// Latency:  1 cycle from the three records to the first header row write request; one
//           row per granted write slot; commit in the cycle the last row is written.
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

  always_comb begin
    if (frm_end.err) join_status = TXS_RD_ERR;
    else if (frm_end.too_long) join_status = TXS_TOO_LONG;
    else if (wres.prs.malformed || join_bad_len) join_status = TXS_MALFORMED;
    else join_status = TXS_OK;
  end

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

  assign c_ip_csum  = ~c_ip_sum;
  assign c_l4_csum  = (c_prs.udp && (c_l4_sum == 16'hFFFF)) ? 16'hFFFF : ~c_l4_sum;

  assign c_drop     = (c_status != TXS_OK) || c_end.job.stale;
  assign c_last_row = hold_wr_valid && hold_wr_ready && (c_row == c_nrows - 1'b1);
  assign c_ready    = c_valid && (c_rows_done || c_drop || c_last_row);

  // Commit when the rows are written and the reader and, unless the job is stale, the
  // completion channel take the frame.
  assign c_adv      = c_ready && rd_ready && (c_end.job.stale || cmpl_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid     <= 1'b0;
      c_row       <= '0;
      c_rows_done <= 1'b0;
    end else begin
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
    end
  end

  // Header row c_row with the checksum fields replaced.
  assign hold_wr_valid = c_valid && !c_drop && !c_rows_done;
  assign hold_wr_addr  = RowAddrW'(c_end.start_row) + RowAddrW'(c_row);

  always_comb begin
    for (int unsigned b = 0; b < RowBeats; b++) begin
      logic [RingIdxW-1:0] idx;
      idx = RingIdxW'(c_prs.win.base) + RingIdxW'(c_row) * RingIdxW'(RowBeats) + RingIdxW'(b);
      for (int unsigned w = 0; w < BeatBytes / 2; w++) begin
        logic [TXOFF_OFS_W:0] ofs;
        logic [         15:0] word;
        ofs  = (TXOFF_OFS_W + 1)'((32'(c_row) * RowBeats + b) * BeatBytes + 32'd2 * w);
        word = ring[idx][16*w+:16];
        if (c_prs.ip_en && (ofs == {1'b0, c_prs.ip_pos})) begin
          word = {c_ip_csum[7:0], c_ip_csum[15:8]};
        end
        if (c_prs.l4_en && (ofs == {1'b0, c_prs.l4_pos})) begin
          word = {c_l4_csum[7:0], c_l4_csum[15:8]};
        end
        hold_wr_data[(b*BeatBytes+32'd2*w)*8+:16] = word;
      end
    end
  end

  // Reader record and completion.
  assign rd_valid     = c_ready && (c_end.job.stale || cmpl_ready);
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

  assign cmpl_valid   = c_ready && !c_end.job.stale && rd_ready;
  assign cmpl.rx      = 1'b0;
  assign cmpl.qid     = c_end.job.qid;
  assign cmpl.func    = c_end.job.func;
  assign cmpl.epoch   = c_end.job.epoch;
  assign cmpl.entry   = c_entry;

  assign frame_done   = c_adv;
  assign ring_free_nw = c_prs.win.nw;
  assign drop_credit  = c_adv && c_drop;

  logic unused_fin;
  assign unused_fin = ^{c_end.job.ip_csum, c_end.job.l4_csum, c_end.job.vlan_ins};

endmodule
