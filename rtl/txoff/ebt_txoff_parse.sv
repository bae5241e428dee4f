// ebt_txoff_parse: header parser of the transmit offload pipeline.
// Function: walks the headers of one frame's header window, held in the header ring:
//           Ethernet, up to two VLAN tags (8100/88A8), IPv4 with options or IPv6 with up to
//           four extension headers (hop-by-hop, routing, destination options, fragment),
//           then TCP or UDP. Decides which checksums apply, their field positions, the byte
//           ranges the window checksum scan sums, the pseudo-header protocol and length sum,
//           and whether a requested offload makes the frame malformed. For a segment of a
//           large send: the datagram ends at the segment's end, the header check of the
//           contract, and the rewritten length, identification, sequence number and flags.
// Latency:  7 cycles, fixed: one stage for Ethernet and L3, one per extension header, one
//           for L4 and the decision, one for the segment's values. One frame per cycle.
// Handshakes: win_valid (no ready) in; prs_valid (no ready) out. The ring beats of a frame
//           stay unchanged until the frame is committed, long after its parse.
module ebt_txoff_parse #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg       = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           DataW     = Cfg.data_w,
  localparam int unsigned           RingBeats = 4096 / DataW
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
  // header ring
  input  logic                      [DataW-1:0] ring     [RingBeats],
  // complete header window of a frame
  input  logic                                  win_valid,
  input  ebt_txoff_pkg::txoff_win_t             win,
  // parse result
  output logic                                  prs_valid,
  output ebt_txoff_pkg::txoff_prs_t             prs
);

  import ebt_txoff_pkg::*;

  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned ByteIdxW = $clog2(BeatBytes);
  localparam int unsigned RingIdxW = $clog2(RingBeats);
  localparam int unsigned CurW = 13;  // header offsets before the window check
  localparam int unsigned SL4 = IPV6_EXT_MAX;  // stage read by the L4 step

  // 16-bit network-order word at even window offset ofs of the frame at ring beat base.
  // The ring index is narrower than the record field on Dual.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [15:0] win_word(logic [TXOFF_RING_W-1:0] base,
                                           logic [TXOFF_OFS_W-1:0] ofs);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [RingIdxW-1:0] beat;
    logic [ByteIdxW-2:0] widx;
    logic [   DataW-1:0] data;
    beat = RingIdxW'(base) + RingIdxW'(ofs >> ByteIdxW);
    widx = ofs[ByteIdxW-1:1];
    data = ring[beat];
    return {data[32'd16*widx+:8], data[32'd16*widx+32'd8+:8]};
  endfunction

  function automatic logic is_tpid(logic [15:0] t);
    return (t == ETH_TYPE_VLAN) || (t == ETH_TYPE_QINQ);
  endfunction

  function automatic logic is_ext(logic [7:0] nh);
    return (nh == IP_PROTO_HOPOPT) || (nh == IP_PROTO_ROUTING) || (nh == IP_PROTO_DSTOPTS)
        || (nh == IP_PROTO_FRAGMENT);
  endfunction

  // State carried through the stages.
  typedef struct packed {
    txoff_win_t               win;
    logic                     eth_ok;      // Ethernet header and tags inside the frame
    logic [15:0]              etype;
    logic [TXOFF_OFS_W-1:0]   l3;
    logic                     ipv4_ok;     // IPv4 header valid for the header checksum
    logic                     ipv6_ok;
    logic [TXOFF_OFS_W-1:0]   ip_hdr_end;
    logic                     frag;
    logic [7:0]               nh;          // next header (IPv4 protocol)
    logic [CurW-1:0]          cur;         // offset of the header nh describes
    logic                     walking;     // IPv6 extension walk still in progress
    logic                     ext_bad;     // extension header truncated
    logic [TXOFF_IPEND_W-1:0] ip_end;
    logic [15:0]              tl_raw;      // IPv4 total length as in the window
    logic [15:0]              id_raw;      // IPv4 identification as in the window
  } prs_st_t;

  logic       st_valid  [SL4+2];
  prs_st_t    st        [SL4+1];
  txoff_prs_t st_l4_prs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < SL4 + 2; i++) st_valid[i] <= 1'b0;
    end else begin
      st_valid[0] <= win_valid;
      for (int unsigned i = 1; i < SL4 + 2; i++) st_valid[i] <= st_valid[i-1];
    end
  end

  // ------------------------------------------------------------------------------------
  // s0: Ethernet and VLAN tags (fixed offsets 12, 16, 20)
  // ------------------------------------------------------------------------------------
  prs_st_t        eth_d;
  logic    [15:0] eth_w12;
  logic    [15:0] eth_w16;
  logic    [15:0] eth_w20;
  logic           eth_tag1;
  logic           eth_tag2;

  assign eth_w12  = win_word(win.base, 9'd12);
  assign eth_w16  = win_word(win.base, 9'd16);
  assign eth_w20  = win_word(win.base, 9'd20);
  assign eth_tag1 = is_tpid(eth_w12);
  assign eth_tag2 = eth_tag1 && is_tpid(eth_w16);

  always_comb begin
    eth_d        = '0;
    eth_d.win    = win;
    eth_d.etype  = eth_tag2 ? eth_w20 : (eth_tag1 ? eth_w16 : eth_w12);
    eth_d.l3     = 9'd14 + (eth_tag1 ? 9'd4 : 9'd0) + (eth_tag2 ? 9'd4 : 9'd0);
    eth_d.eth_ok = (win.win_bytes >= eth_d.l3);
  end

  // ------------------------------------------------------------------------------------
  // s0 (same cycle): IPv4 or IPv6 header. Its words are read at the fixed offsets of the
  // three possible L3 starts (14, 18, 22) and selected by the tag count, so that the tags
  // and the L3 header resolve in one cycle.
  // ------------------------------------------------------------------------------------
  prs_st_t                   l3_d;
  logic    [           15:0] l3_cand [3][5];
  /* verilator lint_off UNUSEDSIGNAL */
  // Header words of which only some bits are fields the parser needs.
  logic    [           15:0] l3_w0;
  logic    [           15:0] l3_w8;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [           15:0] l3_w2;
  logic    [           15:0] l3_w4;
  logic    [           15:0] l3_w6;
  logic                      l3_v4;
  logic                      l3_v6;
  logic    [TXOFF_OFS_W-1:0] l3_hlen;
  logic    [            1:0] l3_sel;

  for (genvar c = 0; c < 3; c++) begin : g_l3_cand
    for (genvar k = 0; k < 5; k++) begin : g_word
      assign l3_cand[c][k] = win_word(win.base, TXOFF_OFS_W'(14 + 4 * c + 2 * k));
    end
  end

  assign l3_sel  = eth_tag2 ? 2'd2 : (eth_tag1 ? 2'd1 : 2'd0);
  assign l3_w0   = l3_cand[l3_sel][0];
  assign l3_w2   = l3_cand[l3_sel][1];
  assign l3_w4   = l3_cand[l3_sel][2];
  assign l3_w6   = l3_cand[l3_sel][3];
  assign l3_w8   = l3_cand[l3_sel][4];
  assign l3_v4   = eth_d.eth_ok && (eth_d.etype == ETH_TYPE_IPV4) && (l3_w0[15:12] == 4'd4);
  assign l3_v6   = eth_d.eth_ok && (eth_d.etype == ETH_TYPE_IPV6) && (l3_w0[15:12] == 4'd6);
  assign l3_hlen = {3'b000, l3_w0[11:8], 2'b00};

  always_comb begin
    l3_d = eth_d;
    l3_d.ip_hdr_end = eth_d.l3 + l3_hlen;
    // A segment's total length is rewritten: the template's value is not checked.
    l3_d.ipv4_ok    = l3_v4 && (l3_w0[11:8] >= 4'd5)
                   && ({1'b0, l3_d.ip_hdr_end} <= {1'b0, eth_d.win.win_bytes})
                   && (win.seg.seg || (l3_w2 >= 16'(l3_hlen)));
    l3_d.ipv6_ok = l3_v6 && ({1'b0, eth_d.l3} + 10'd40 <= {1'b0, eth_d.win.win_bytes});
    l3_d.frag = l3_v4 && (l3_w6[13] || (l3_w6[12:0] != 13'd0));
    l3_d.nh = l3_v4 ? l3_w8[7:0] : l3_w6[15:8];
    l3_d.cur = l3_v4 ? CurW'(l3_d.ip_hdr_end) : CurW'(eth_d.l3) + CurW'(32'd40);
    l3_d.walking = l3_d.ipv6_ok;
    l3_d.ip_end     = l3_v4 ? TXOFF_IPEND_W'(eth_d.l3) + TXOFF_IPEND_W'(l3_w2)
                            : TXOFF_IPEND_W'(eth_d.l3) + TXOFF_IPEND_W'(32'd40)
                              + TXOFF_IPEND_W'(l3_w4);
    // A segment's datagram ends with the segment (its length field is rewritten to match).
    if (win.seg.seg) l3_d.ip_end = TXOFF_IPEND_W'(win.seg.len);
    l3_d.tl_raw = l3_w2;
    l3_d.id_raw = l3_w4;
  end

  always_ff @(posedge clk) begin
    if (win_valid) st[0] <= l3_d;
  end

  // ------------------------------------------------------------------------------------
  // s1 .. sIPV6_EXT_MAX: one IPv6 extension header per stage
  // ------------------------------------------------------------------------------------
  for (genvar e = 0; e < IPV6_EXT_MAX; e++) begin : g_ext
    prs_st_t        ext_d;
    logic    [15:0] ext_w;
    logic           ext_here;
    logic           ext_fits;
    logic    [11:0] ext_size;

    assign ext_w    = win_word(st[e].win.base, st[e].cur[TXOFF_OFS_W-1:0]);
    assign ext_here = st[e].walking && is_ext(st[e].nh);
    assign ext_fits = (st[e].cur + CurW'(32'd8) <= CurW'(st[e].win.win_bytes));
    assign ext_size = (st[e].nh == IP_PROTO_FRAGMENT) ? 12'd8 : {1'b0, ext_w[7:0], 3'b000} + 12'd8;

    always_comb begin
      ext_d = st[e];
      if (ext_here && !ext_fits) begin
        ext_d.walking = 1'b0;
        ext_d.ext_bad = 1'b1;
      end else if (ext_here) begin
        ext_d.nh   = ext_w[15:8];
        ext_d.cur  = st[e].cur + CurW'(ext_size);
        ext_d.frag = st[e].frag || (st[e].nh == IP_PROTO_FRAGMENT);
      end else begin
        ext_d.walking = 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (st_valid[e]) st[1+e] <= ext_d;
    end
  end

  // ------------------------------------------------------------------------------------
  // s(1+IPV6_EXT_MAX): TCP or UDP header, and the decision
  // ------------------------------------------------------------------------------------
  // Header words of which only some bits are fields the parser needs.
  /* verilator lint_off UNUSEDSIGNAL */
  prs_st_t                        l4_st;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           l4_tcp;
  logic                           l4_udp;
  // Header words of which only some bits are fields the parser needs.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [             15:0] l4_wt;  // TCP data offset word
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [             15:0] l4_wu;  // UDP length
  logic       [TXOFF_IPEND_W-1:0] l4_ofs_ext;
  logic       [TXOFF_IPEND_W-1:0] l4_len;
  logic                           l4_in_win;  // L4 header through its checksum field in the window
  logic                           l4_in_ip;  // minimum L4 header inside the IP datagram
  logic                           l4_ok;
  logic                           ip_ok;
  txoff_prs_t                     prs_d;
  logic       [TXOFF_IPEND_W-1:0] l4_min;
  logic       [             15:0] l4_wsh;  // TCP sequence number, high word
  logic       [             15:0] l4_wsl;  // TCP sequence number, low word

  assign l4_st = st[SL4];
  assign l4_tcp = (l4_st.nh == IP_PROTO_TCP);
  assign l4_udp = (l4_st.nh == IP_PROTO_UDP);
  assign l4_wt = win_word(l4_st.win.base, l4_st.cur[TXOFF_OFS_W-1:0] + 9'd12);
  assign l4_wu = win_word(l4_st.win.base, l4_st.cur[TXOFF_OFS_W-1:0] + 9'd4);
  assign l4_wsh = l4_wu;
  assign l4_wsl = win_word(l4_st.win.base, l4_st.cur[TXOFF_OFS_W-1:0] + 9'd6);
  assign l4_ofs_ext = TXOFF_IPEND_W'(l4_st.cur);
  assign l4_min = l4_tcp ? TXOFF_IPEND_W'(32'd20) : TXOFF_IPEND_W'(32'd8);
  assign l4_len = l4_st.ip_end - l4_ofs_ext;
  assign l4_in_win = (l4_ofs_ext + l4_min <= TXOFF_IPEND_W'(l4_st.win.win_bytes));
  assign l4_in_ip = (l4_ofs_ext + l4_min <= l4_st.ip_end);
  assign l4_ok      = (l4_st.ipv4_ok || l4_st.ipv6_ok) && !l4_st.ext_bad
                   && !l4_st.frag && (l4_tcp || l4_udp) && l4_in_win && l4_in_ip
                   && (!l4_tcp || (l4_wt[15:12] >= 4'd5))
                   && (!l4_udp || (TXOFF_IPEND_W'(l4_wu) == l4_len));
  assign ip_ok = l4_st.ipv4_ok;

  always_comb begin
    prs_d = '0;
    prs_d.win = l4_st.win;
    prs_d.ip_en = l4_st.win.req_ip && ip_ok;
    prs_d.l4_en = l4_st.win.req_l4 && l4_ok;
    prs_d.malformed  = l4_st.win.runt || (l4_st.win.req_ip && !ip_ok)
                    || (l4_st.win.req_l4 && !l4_ok);
    // A large send implies both checksums (the IPv4 one on IPv4 only); a header that does
    // not fit is refused by the segment check instead of being malformed.
    if (l4_st.win.seg.seg) begin
      prs_d.ip_en     = ip_ok;
      prs_d.l4_en     = l4_ok;
      prs_d.malformed = 1'b0;
    end
    prs_d.ipv6 = l4_st.ipv6_ok;
    prs_d.udp = l4_udp;
    prs_d.l3_ofs = l4_st.l3;
    prs_d.ip_hdr_end = l4_st.ip_hdr_end;
    prs_d.ip_pos = l4_st.l3 + 9'd10;
    prs_d.l4_ofs = l4_st.cur[TXOFF_OFS_W-1:0];
    prs_d.l4_pos = l4_st.cur[TXOFF_OFS_W-1:0] + (l4_tcp ? 9'd16 : 9'd6);
    prs_d.l4_win_end = (l4_st.ip_end < TXOFF_IPEND_W'(l4_st.win.win_bytes))
                     ? l4_st.ip_end[TXOFF_OFS_W-1:0] : l4_st.win.win_bytes;
    prs_d.addr_lo = l4_st.l3 + (l4_st.ipv4_ok ? 9'd12 : 9'd8);
    prs_d.addr_hi = l4_st.l3 + (l4_st.ipv4_ok ? 9'd20 : 9'd40);
    prs_d.ip_end = l4_st.ip_end;
    // Pseudo-header without the addresses: protocol (zero-extended) and L4 length, the
    // same sum for the IPv4 and the IPv6 form.
    prs_d.pseudo = ebt_csum_pkg::ones_add16({8'h00, l4_st.nh}, l4_len[15:0]);
  end

  // Raw fields for the segment stage.
  typedef struct packed {
    logic        hdr_ok;  // TCP over IPv4/IPv6, no fragment, minimum header in the window
    logic [3:0]  doff;
    logic [7:0]  flags;
    logic [31:0] seq;
    logic [15:0] tl;
    logic [15:0] id;
  } seg_raw_t;

  seg_raw_t st_l4_raw;

  always_ff @(posedge clk) begin
    if (st_valid[SL4]) begin
      st_l4_prs <= prs_d;
      st_l4_raw.hdr_ok <= (l4_st.ipv4_ok || l4_st.ipv6_ok) && !l4_st.ext_bad && !l4_st.frag
                       && l4_tcp && l4_in_win;
      st_l4_raw.doff <= l4_wt[15:12];
      st_l4_raw.flags <= l4_wt[7:0];
      st_l4_raw.seq <= {l4_wsh, l4_wsl};
      st_l4_raw.tl <= l4_st.tl_raw;
      st_l4_raw.id <= l4_st.id_raw;
    end
  end

  // ------------------------------------------------------------------------------------
  // s(2+IPV6_EXT_MAX): values of a segment of a large send (unused for a packet)
  // ------------------------------------------------------------------------------------
  txoff_prs_t        sg_d;
  // The segment record of which this stage reads some fields.
  /* verilator lint_off UNUSEDSIGNAL */
  txoff_seg_t        sg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [ 9:0] sg_tcp_end;  // end of the TCP header
  logic       [15:0] sg_ip_len;
  logic       [15:0] sg_ip_id;
  logic       [ 7:0] sg_clr;  // flags this segment clears

  assign sg = st_l4_prs.win.seg;
  assign sg_tcp_end = {1'b0, st_l4_prs.l4_ofs} + {4'b0000, st_l4_raw.doff, 2'b00};
  assign sg_ip_len  = st_l4_prs.ipv6 ? sg.len - 16'(st_l4_prs.l3_ofs) - 16'd40
                                     : sg.len - 16'(st_l4_prs.l3_ofs);
  assign sg_ip_id = st_l4_raw.id + sg.idx;
  assign sg_clr     = (sg.last ? 8'h00 : (TCP_FLAG_FIN | TCP_FLAG_PSH))
                    | (sg.first ? 8'h00 : TCP_FLAG_CWR);

  always_comb begin
    sg_d = st_l4_prs;
    sg_d.tso_bad    = !st_l4_raw.hdr_ok || (st_l4_raw.doff < 4'd5)
                   || (sg_tcp_end != {1'b0, sg.hdr_end})
                   || (sg.hdr_end > st_l4_prs.win.win_bytes);
    sg_d.ip_len_new = sg_ip_len;
    sg_d.ip_id_new = sg_ip_id;
    sg_d.seq_new = st_l4_raw.seq + 32'(sg.off);
    sg_d.flags_new = st_l4_raw.flags & ~sg_clr;
    sg_d.ip_m_old = ebt_csum_pkg::ones_add16(st_l4_raw.tl, st_l4_raw.id);
    sg_d.ip_m_new = ebt_csum_pkg::ones_add16(sg_ip_len, sg_ip_id);
  end

  logic       sg_valid;
  txoff_prs_t sg_prs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sg_valid <= 1'b0;
    else sg_valid <= st_valid[SL4+1];
  end

  always_ff @(posedge clk) begin
    if (st_valid[SL4+1]) sg_prs <= sg_d;
  end

  assign prs_valid = sg_valid;
  assign prs       = sg_prs;

  // The pseudo-header length is 16 bits; a longer datagram fails l4_in_ip first.
  logic unused_parse;
  assign unused_parse = ^l4_len[TXOFF_IPEND_W-1:16];

endmodule
