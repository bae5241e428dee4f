// ebt_txoff_scan: window checksum sums of the transmit offload pipeline, on the streaming beats.
// Function: takes each window beat from the parser after the extension header walk, with
//           the frame's parse state as of that beat, and feeds two ebt_csum engines with byte
//           masks from that state: the IPv4 header (its checksum field excluded) and the L4
//           part of the window plus the pseudo-header addresses (the L4 checksum field, and
//           for a segment over TCP its sequence number and flags, excluded: the parser's
//           l4_fix adds the pseudo-header sum and the segment's values instead). Every byte a
//           mask selects lies after the fields that place it, so the state of its own beat
//           decides it. Header offsets are all even, so the engines never need their swap
//           input. The frame's parse result, delayed to the engines' answer, joins its sums.
//           A tunneled frame also feeds two inner engines: the inner IPv4 header (its
//           checksum field excluded) and the inner L4 part plus the inner pseudo-header
//           addresses (its checksum field excluded); its outer L4 sum leaves both inner
//           checksum fields out (the finalize stage adds them as inserted).
// Latency:  window's last beat in to its sums csum_latency + 1 cycles (6 on Compact, 7 on
//           Dual); the result goes to the finalize stage at once when its FIFO is empty.
// Handshakes: sc_valid and prs_valid (no ready: fixed latencies); wres_valid/wres_ready out
//           (the FIFO holds TXOFF_MAX_FRAMES, the frames in flight).
module ebt_txoff_scan #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg   = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           DataW = Cfg.data_w,
  localparam int unsigned           NbW   = $clog2(DataW / 8) + 1
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
  // beats with their parse state (from the parser, after the walk)
  input  logic                                   sc_valid,
  input  logic                       [DataW-1:0] sc_data,
  input  logic                       [  NbW-1:0] sc_nb,
  input  logic                                   sc_wlast,
  // The window record of which the masks read some fields.
  /* verilator lint_off UNUSEDSIGNAL */
  input  ebt_txoff_pkg::txoff_win_t              sc_win,
  input  ebt_txoff_pkg::txoff_pst_t              sc_st,
  /* verilator lint_on UNUSEDSIGNAL */
  // parse results, csum_latency - 5 cycles ahead of the frame's sums
  input  logic                                   prs_valid,
  input  ebt_txoff_pkg::txoff_prs_t              prs,
  // window sums
  output logic                                   wres_valid,
  input  logic                                   wres_ready,
  output ebt_txoff_pkg::txoff_wres_t             wres,
  // for the checker: the result FIFO on a push, the engines' answers
  output logic                                   res_push,
  output logic                                   res_in_ready,
  output logic                                   ip_out_valid,
  output logic                                   l4_out_valid,
  output logic                                   al_valid
);

  import ebt_txoff_pkg::*;

  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned Lanes = DataW / 16;
  localparam int unsigned PosW = TXOFF_CUR_W;
  localparam int unsigned WresW = $bits(txoff_wres_t);
  localparam int unsigned CsumLat = ebt_csum_pkg::csum_latency(Lanes);
  localparam int unsigned AlignD = CsumLat - 5;  // parse result 11 cycles, sums 6 + CsumLat

  if (CsumLat < 5) begin : g_bad_lat
    $error("ebt_txoff_scan: the engines answer before the parse result");
  end

  // ------------------------------------------------------------------------------------
  // Byte masks from the beat's parse state
  // ------------------------------------------------------------------------------------
  logic [BeatBytes-1:0] ip_mask;
  logic [BeatBytes-1:0] l4_mask;
  logic [BeatBytes-1:0] iip_mask;
  logic [BeatBytes-1:0] il4_mask;
  logic [     PosW-1:0] m_iip_pos;  // inner IPv4 header checksum field
  logic [     PosW-1:0] m_il4_pos;  // inner TCP/UDP checksum field
  logic [     PosW-1:0] m_iaddr_lo;  // inner pseudo-header addresses
  logic [     PosW-1:0] m_iaddr_hi;
  logic                 m_itcp;
  logic                 m_il4_known;  // inner IPv4/IPv6 with TCP or UDP
  logic                 m_x_iip;  // the inner IPv4 checksum field lies in the outer datagram
  logic                 m_x_il4;  // the inner L4 checksum field lies in the outer datagram
  logic [     PosW-1:0] m_l3;
  logic [     PosW-1:0] m_hdr_end;
  // Field positions compared by word (offsets are even).
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     PosW-1:0] m_ip_pos;  // IPv4 header checksum field
  logic [     PosW-1:0] m_l4_pos;  // TCP/UDP checksum field
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     PosW-1:0] m_addr_lo;  // pseudo-header addresses [m_addr_lo, m_addr_hi)
  logic [     PosW-1:0] m_addr_hi;
  logic [     PosW-1:0] m_l4;
  logic                 m_tcp;
  logic                 m_l4_known;  // the walk ended at TCP or UDP
  logic                 m_seg;  // segment over TCP: sequence number and flags excluded
  logic [     PosW-1:0] m_beat_ofs;

  assign m_l3 = PosW'(sc_st.l3);
  assign m_hdr_end = PosW'(sc_st.hdr_end);
  assign m_ip_pos = m_l3 + PosW'(32'd10);
  assign m_addr_lo = m_l3 + (sc_st.v4 ? PosW'(32'd12) : PosW'(32'd8));
  assign m_addr_hi = m_l3 + (sc_st.v4 ? PosW'(32'd20) : PosW'(32'd40));
  assign m_l4 = sc_st.cur;
  assign m_tcp = (sc_st.nh == IP_PROTO_TCP);
  assign m_l4_known = m_tcp || (sc_st.nh == IP_PROTO_UDP);
  assign m_l4_pos = m_l4 + (m_tcp ? PosW'(32'd16) : PosW'(32'd6));
  assign m_seg = sc_win.seg.seg && m_tcp;
  assign m_beat_ofs = PosW'(sc_win.nw - 1'b1) << $clog2(BeatBytes);
  assign m_iip_pos = sc_st.il3 + PosW'(32'd10);
  assign m_itcp = (sc_st.inh == IP_PROTO_TCP);
  assign m_il4_known = sc_st.tn && (sc_st.iv4 || sc_st.iv6)
                    && (m_itcp || (sc_st.inh == IP_PROTO_UDP));
  assign m_il4_pos = sc_st.icur + (m_itcp ? PosW'(32'd16) : PosW'(32'd6));
  assign m_iaddr_lo = sc_st.il3 + (sc_st.iv4 ? PosW'(32'd12) : PosW'(32'd8));
  assign m_iaddr_hi = sc_st.il3 + (sc_st.iv4 ? PosW'(32'd20) : PosW'(32'd40));
  assign m_x_iip     = sc_st.tn && sc_st.iv4
                    && ({{(TXOFF_IPEND_W - PosW) {1'b0}}, m_iip_pos} + TXOFF_IPEND_W'(32'd2)
                        <= sc_st.ip_end);
  assign m_x_il4     = m_il4_known
                    && ({{(TXOFF_IPEND_W - PosW) {1'b0}}, m_il4_pos} + TXOFF_IPEND_W'(32'd2)
                        <= sc_st.ip_end);

  always_comb begin
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      logic [PosW-1:0] pos;
      logic            valid;
      logic            in_ip;
      logic            in_addr;
      logic            in_l4;
      logic            ip_field;
      logic            l4_field;
      logic            seq;
      logic            flags;
      logic            in_iip;
      logic            iip_field;
      logic            in_iaddr;
      logic            in_il4;
      logic            il4_field;
      pos = m_beat_ofs + PosW'(j);
      valid = (NbW'(j) < sc_nb);
      in_ip = sc_st.v4 && (pos >= m_l3) && (pos < m_hdr_end);
      ip_field = (pos[PosW-1:1] == m_ip_pos[PosW-1:1]);
      in_addr = (sc_st.v4 || sc_st.v6) && (pos >= m_addr_lo) && (pos < m_addr_hi);
      in_l4      = m_l4_known && (pos >= m_l4)
                && ({{(TXOFF_IPEND_W - PosW) {1'b0}}, pos} < sc_st.ip_end);
      l4_field = (pos[PosW-1:1] == m_l4_pos[PosW-1:1]);
      seq = m_seg && (pos >= m_l4 + PosW'(32'd4)) && (pos < m_l4 + PosW'(32'd8));
      flags = m_seg && (pos == m_l4 + PosW'(32'd13));
      in_iip = sc_st.tn && sc_st.iv4 && (pos >= sc_st.il3) && (pos < sc_st.ihdr_end);
      iip_field = (pos[PosW-1:1] == m_iip_pos[PosW-1:1]);
      in_iaddr = m_il4_known && (pos >= m_iaddr_lo) && (pos < m_iaddr_hi);
      in_il4     = m_il4_known && (pos >= sc_st.icur)
                && ({{(TXOFF_IPEND_W - PosW) {1'b0}}, pos} < sc_st.iip_end);
      il4_field = (pos[PosW-1:1] == m_il4_pos[PosW-1:1]);
      ip_mask[j] = valid && in_ip && !ip_field;
      l4_mask[j] = valid && (in_addr || (in_l4 && !l4_field && !seq && !flags
                                         && !(m_x_iip && iip_field) && !(m_x_il4 && il4_field)));
      iip_mask[j] = valid && in_iip && !iip_field;
      il4_mask[j] = valid && (in_iaddr || (in_il4 && !il4_field));
    end
  end

  // ------------------------------------------------------------------------------------
  // Checksum engines
  // ------------------------------------------------------------------------------------
  logic [15:0] ip_out_sum;
  logic [15:0] l4_out_sum;
  logic [15:0] iip_out_sum;
  logic [15:0] il4_out_sum;
  logic        iip_out_valid;
  logic        il4_out_valid;
  logic        sc_first;

  assign sc_first = (sc_win.nw == TXOFF_NW_W'(1));

  ebt_csum #(
    .Lanes(Lanes)
  ) u_csum_ip (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (sc_valid),
    .in_start (sc_first),
    .in_last  (sc_wlast),
    .in_swap  (1'b0),
    .in_data  (sc_data),
    .in_mask  (ip_mask),
    .out_valid(ip_out_valid),
    .out_sum  (ip_out_sum)
  );

  ebt_csum #(
    .Lanes(Lanes)
  ) u_csum_l4 (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (sc_valid),
    .in_start (sc_first),
    .in_last  (sc_wlast),
    .in_swap  (1'b0),
    .in_data  (sc_data),
    .in_mask  (l4_mask),
    .out_valid(l4_out_valid),
    .out_sum  (l4_out_sum)
  );

  ebt_csum #(
    .Lanes(Lanes)
  ) u_csum_iip (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (sc_valid),
    .in_start (sc_first),
    .in_last  (sc_wlast),
    .in_swap  (1'b0),
    .in_data  (sc_data),
    .in_mask  (iip_mask),
    .out_valid(iip_out_valid),
    .out_sum  (iip_out_sum)
  );

  ebt_csum #(
    .Lanes(Lanes)
  ) u_csum_il4 (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (sc_valid),
    .in_start (sc_first),
    .in_last  (sc_wlast),
    .in_swap  (1'b0),
    .in_data  (sc_data),
    .in_mask  (il4_mask),
    .out_valid(il4_out_valid),
    .out_sum  (il4_out_sum)
  );

  // ------------------------------------------------------------------------------------
  // Parse result delayed to the engines' answer, then the result FIFO
  // ------------------------------------------------------------------------------------
  txoff_prs_t al_prs;

  if (AlignD == 0) begin : g_al0
    assign al_valid = prs_valid;
    assign al_prs   = prs;
  end else begin : g_al
    logic       dl_valid[AlignD];
    txoff_prs_t dl_prs  [AlignD];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned d = 0; d < AlignD; d++) dl_valid[d] <= 1'b0;
      end else begin
        dl_valid[0] <= prs_valid;
        for (int unsigned d = 1; d < AlignD; d++) dl_valid[d] <= dl_valid[d-1];
      end
    end

    always_ff @(posedge clk) begin
      if (prs_valid) dl_prs[0] <= prs;
      for (int unsigned d = 1; d < AlignD; d++) begin
        if (dl_valid[d-1]) dl_prs[d] <= dl_prs[d-1];
      end
    end

    assign al_valid = dl_valid[AlignD-1];
    assign al_prs   = dl_prs[AlignD-1];
  end

  // The sums with the parse result, registered: the L4 sum with the values it left out.
  logic                                           rs_valid;
  txoff_wres_t                                    res_d;
  logic        [$clog2(TXOFF_MAX_FRAMES + 1)-1:0] res_fifo_count;  // fill level, not needed
  // A result that finds the FIFO empty goes straight to the finalize stage if it is taken.
  logic                                           res_f_valid;
  txoff_wres_t                                    res_f;
  logic                                           res_bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rs_valid <= 1'b0;
    else rs_valid <= ip_out_valid;
  end

  always_ff @(posedge clk) begin
    if (ip_out_valid) begin
      res_d.prs     <= al_prs;
      res_d.ip_sum  <= ip_out_sum;
      res_d.l4_sum  <= ebt_csum_pkg::ones_add16(l4_out_sum, al_prs.l4_fix);
      res_d.iip_sum <= iip_out_sum;
      res_d.il4_sum <= ebt_csum_pkg::ones_add16(il4_out_sum, al_prs.il4_fix);
    end
  end

  assign wres_valid = res_f_valid || rs_valid;
  assign wres       = res_f_valid ? res_f : res_d;
  assign res_bypass = rs_valid && !res_f_valid && wres_ready;
  assign res_push   = rs_valid && !res_bypass;

  ebt_fifo #(
    .Width(WresW),
    .Depth(TXOFF_MAX_FRAMES)
  ) u_res_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (res_push),
    .in_ready  (res_in_ready),
    .in_data   (res_d),
    .out_valid (res_f_valid),
    .out_ready (wres_ready && res_f_valid),
    .out_data  (res_f),
    .fifo_count(res_fifo_count)
  );

  // The FIFO holds at most the frames in flight (TXOFF_MAX_FRAMES), so it is never full on a
  // push; the checker asserts it, that the two engines answer together and that the
  // delayed parse result is there when they do.
  logic unused_scan;
  assign unused_scan = ^{res_fifo_count, l4_out_valid, al_valid, iip_out_valid, il4_out_valid};

endmodule
