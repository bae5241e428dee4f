// ebt_txoff_scan: window checksum scan of the transmit offload pipeline.
// Function: for each parsed frame, in order, reads its header-window beats from the header
//           ring, one per cycle, and feeds two ebt_csum engines with byte masks from the
//           parse result: the IPv4 header (checksum field excluded) and the L4 part of the
//           window plus the pseudo-header addresses, with the L4 checksum field replaced by
//           the pseudo-header protocol and length sum. A frame that
//           needs neither checksum takes one beat with empty masks, so results stay in order.
//           Header offsets are all even, so the engines never need their swap input. For a
//           segment of a large send the L4 engine sums the segment's sequence number and
//           flags in place of the template's; the IPv4 engine sums the template's header.
// Latency:  a parse result that finds the scan idle is scanned at once; a frame's sums are
//           offered csum_latency cycles after its last window beat is scanned (FIFO bypass
//           when empty); a frame of n window beats takes n scan cycles.
// Handshakes: prs_valid (no ready: the FIFO holds TXOFF_MAX_FRAMES, the frames in flight);
//           wres_valid/wres_ready out.
module ebt_txoff_scan #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg       = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           DataW     = Cfg.data_w,
  localparam int unsigned           RingBeats = 4096 / DataW
) (
  input logic clk,
  input logic rst_n,
  // header ring
  input logic [DataW-1:0] ring[RingBeats],
  // parse results
  input logic prs_valid,
  input ebt_txoff_pkg::txoff_prs_t prs,
  output logic prs_fifo_ready,  // for the checker: never low on a push
  // window sums
  output logic wres_valid,
  input logic wres_ready,
  output ebt_txoff_pkg::txoff_wres_t wres
);

  import ebt_txoff_pkg::*;

  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned Lanes = DataW / 16;
  localparam int unsigned RingIdxW = $clog2(RingBeats);
  localparam int unsigned PosW = 10;
  localparam int unsigned PrsW = $bits(txoff_prs_t);
  localparam int unsigned WresW = $bits(txoff_wres_t);

  // ------------------------------------------------------------------------------------
  // Parse results waiting for the scan
  // ------------------------------------------------------------------------------------
  // A result that finds the FIFO empty and the scan free starts at once (bypass).
  logic       q_valid;
  logic       q_ready;
  txoff_prs_t q_prs;
  logic       f_valid;
  txoff_prs_t f_prs;
  logic       bypass;

  assign bypass  = prs_valid && !f_valid && q_ready;
  assign q_valid = f_valid || prs_valid;
  assign q_prs   = f_valid ? f_prs : prs;

  logic [$clog2(TXOFF_MAX_FRAMES + 1)-1:0] prs_fifo_count;  // fill level, not needed
  ebt_fifo #(
    .Width(PrsW),
    .Depth(TXOFF_MAX_FRAMES)
  ) u_prs_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (prs_valid && !bypass),
    .in_ready  (prs_fifo_ready),
    .in_data   (prs),
    .out_valid (f_valid),
    .out_ready (q_ready && f_valid),
    .out_data  (f_prs),
    .fifo_count(prs_fifo_count)
  );

  // ------------------------------------------------------------------------------------
  // Scan of one frame
  // ------------------------------------------------------------------------------------
  logic                        scan_active;
  txoff_prs_t                  scan_prs;
  logic       [TXOFF_NW_W-1:0] scan_beat;
  logic       [TXOFF_NW_W-1:0] scan_nbeats;
  logic                        scan_last;

  assign scan_nbeats = (scan_prs.ip_en || scan_prs.l4_en) ? scan_prs.win.nw : TXOFF_NW_W'(32'd1);
  assign scan_last   = scan_active && (scan_beat == scan_nbeats - 1'b1);
  assign q_ready     = !scan_active || scan_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active <= 1'b0;
      scan_beat   <= '0;
    end else if (q_valid && q_ready) begin
      scan_active <= 1'b1;
      scan_beat   <= '0;
    end else if (scan_last) begin
      scan_active <= 1'b0;
    end else if (scan_active) begin
      scan_beat <= scan_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (q_valid && q_ready) scan_prs <= q_prs;
  end

  // Beat and byte masks.
  logic [ RingIdxW-1:0] scan_idx;
  logic [    DataW-1:0] scan_data;
  logic [    DataW-1:0] scan_l4_data;  // checksum field replaced by the pseudo-header sum
  logic [BeatBytes-1:0] scan_ip_mask;
  logic [BeatBytes-1:0] scan_l4_mask;

  // Positions of the segment's rewritten TCP fields: the sequence number's two words (word
  // index, the L4 offset is even) and the flags byte.
  logic [     PosW-2:0] scan_seq_hi;
  logic [     PosW-2:0] scan_seq_lo;
  logic [     PosW-1:0] scan_flags;

  assign scan_seq_hi = (PosW - 1)'(scan_prs.l4_ofs[TXOFF_OFS_W-1:1]) + (PosW - 1)'(32'd2);
  assign scan_seq_lo = (PosW - 1)'(scan_prs.l4_ofs[TXOFF_OFS_W-1:1]) + (PosW - 1)'(32'd3);
  assign scan_flags  = PosW'(scan_prs.l4_ofs) + PosW'(32'd13);

  assign scan_idx    = RingIdxW'(scan_prs.win.base) + RingIdxW'(scan_beat);
  assign scan_data   = ring[scan_idx];

  always_comb begin
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      logic [PosW-1:0] pos;
      logic            in_win;
      logic            in_ip;
      logic            in_addr;
      logic            in_l4;
      logic            ip_field;
      logic            l4_field;
      logic            seq_hi;
      logic            seq_lo;
      logic            flags;
      pos             = PosW'(scan_beat) * PosW'(BeatBytes) + PosW'(j);
      in_win          = pos < PosW'(scan_prs.win.win_bytes);
      in_ip           = (pos >= PosW'(scan_prs.l3_ofs)) && (pos < PosW'(scan_prs.ip_hdr_end));
      ip_field        = (pos[PosW-1:1] == {1'b0, scan_prs.ip_pos[TXOFF_OFS_W-1:1]});
      in_addr         = (pos >= PosW'(scan_prs.addr_lo)) && (pos < PosW'(scan_prs.addr_hi));
      in_l4           = (pos >= PosW'(scan_prs.l4_ofs)) && (pos < PosW'(scan_prs.l4_win_end));
      l4_field        = (pos[PosW-1:1] == {1'b0, scan_prs.l4_pos[TXOFF_OFS_W-1:1]});
      seq_hi          = scan_prs.win.seg.seg && (pos[PosW-1:1] == scan_seq_hi);
      seq_lo          = scan_prs.win.seg.seg && (pos[PosW-1:1] == scan_seq_lo);
      flags           = scan_prs.win.seg.seg && (pos == scan_flags);
      scan_ip_mask[j] = scan_prs.ip_en && in_win && in_ip && !ip_field;
      scan_l4_mask[j] = scan_prs.l4_en && in_win && (in_addr || in_l4);
      // The TCP/UDP checksum field (even offset) carries the pseudo-header protocol and
      // length sum instead of its own bytes, so the engine's sum includes them.
      if (l4_field) begin
        scan_l4_data[8*j+:8] = pos[0] ? scan_prs.pseudo[7:0] : scan_prs.pseudo[15:8];
      end else if (seq_hi) begin
        scan_l4_data[8*j+:8] = pos[0] ? scan_prs.seq_new[23:16] : scan_prs.seq_new[31:24];
      end else if (seq_lo) begin
        scan_l4_data[8*j+:8] = pos[0] ? scan_prs.seq_new[7:0] : scan_prs.seq_new[15:8];
      end else if (flags) begin
        scan_l4_data[8*j+:8] = scan_prs.flags_new;
      end else begin
        scan_l4_data[8*j+:8] = scan_data[8*j+:8];
      end
    end
  end

  // ------------------------------------------------------------------------------------
  // Checksum engines
  // ------------------------------------------------------------------------------------
  logic        ip_out_valid;
  logic [15:0] ip_out_sum;
  logic        l4_out_valid;
  logic [15:0] l4_out_sum;

  ebt_csum #(
    .Lanes(Lanes)
  ) u_csum_ip (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (scan_active),
    .in_start (scan_beat == '0),
    .in_last  (scan_last),
    .in_swap  (1'b0),
    .in_data  (scan_data),
    .in_mask  (scan_ip_mask),
    .out_valid(ip_out_valid),
    .out_sum  (ip_out_sum)
  );

  ebt_csum #(
    .Lanes(Lanes)
  ) u_csum_l4 (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (scan_active),
    .in_start (scan_beat == '0),
    .in_last  (scan_last),
    .in_swap  (1'b0),
    .in_data  (scan_l4_data),
    .in_mask  (scan_l4_mask),
    .out_valid(l4_out_valid),
    .out_sum  (l4_out_sum)
  );

  // ------------------------------------------------------------------------------------
  // Frames inside the engines, then results
  // ------------------------------------------------------------------------------------
  logic                                           pend_valid;
  txoff_prs_t                                     pend_prs;
  logic                                           pend_in_ready;
  txoff_wres_t                                    res_d;
  logic                                           res_in_ready;

  logic        [$clog2(TXOFF_MAX_FRAMES + 1)-1:0] pend_fifo_count;  // fill level, not needed
  ebt_fifo #(
    .Width(PrsW),
    .Depth(TXOFF_MAX_FRAMES)
  ) u_pend_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (scan_last),
    .in_ready  (pend_in_ready),
    .in_data   (scan_prs),
    .out_valid (pend_valid),
    .out_ready (ip_out_valid),
    .out_data  (pend_prs),
    .fifo_count(pend_fifo_count)
  );

  assign res_d.prs    = pend_prs;
  assign res_d.ip_sum = ip_out_sum;
  assign res_d.l4_sum = l4_out_sum;

  logic        [$clog2(TXOFF_MAX_FRAMES + 1)-1:0] res_fifo_count;  // fill level, not needed
  // A result that finds the FIFO empty goes straight to the finalize stage if it is taken.
  logic                                           res_f_valid;
  txoff_wres_t                                    res_f;
  logic                                           res_bypass;

  assign wres_valid = res_f_valid || ip_out_valid;
  assign wres       = res_f_valid ? res_f : res_d;
  assign res_bypass = ip_out_valid && !res_f_valid && wres_ready;

  ebt_fifo #(
    .Width(WresW),
    .Depth(TXOFF_MAX_FRAMES)
  ) u_res_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (ip_out_valid && !res_bypass),
    .in_ready  (res_in_ready),
    .in_data   (res_d),
    .out_valid (res_f_valid),
    .out_ready (wres_ready && res_f_valid),
    .out_data  (res_f),
    .fifo_count(res_fifo_count)
  );

  // Both FIFOs hold at most the frames in flight (TXOFF_MAX_FRAMES), so they are never full
  // on a push; the checker asserts it, and that the two engines answer together.
  logic unused_scan;
  assign unused_scan = ^{pend_in_ready, res_in_ready, pend_valid, l4_out_valid, prs_fifo_count,
                        pend_fifo_count, res_fifo_count};

endmodule
