// ebt_txoff_scan: window checksum sums of the transmit offload pipeline, on the streaming beats.
// Function: takes each window beat from the parser after the extension header walk, with its
//           frame's parse state as of that beat, into ebt_csum engines with byte masks from that
//           state: the IPv4 header (checksum field excluded; on IPv6 the header's destination)
//           and the L4 part of the window plus the pseudo-header addresses (IPv6: the source and
//           a routing header's final destination; the header's destination is added from the
//           other engine when there is none), the L4 checksum field and for a segment over TCP
//           its template's sequence number and flags excluded (l4_fix adds the segment's). Every
//           byte a mask selects lies after the fields that place it, so the state of its own
//           beat decides it; offsets are even (no swap). The fix sums, delayed to the engines'
//           answer, join the sums into the sums FIFO; the decision and a segment's rewritten
//           fields wait in FIFOs of their own (all three ebt_fifo_ram); the heads together are
//           the window result. A tunneled frame also feeds the inner IPv4 header (its own
//           engine, or with beats of 16 bytes the outer header's after that header) and the
//           inner L4 part and addresses; its outer L4 sum leaves both inner checksum fields out.
// Latency:  window's last beat in to its sums csum_latency + 1 cycles (6 on Compact, 7 on
//           Dual); the sums go to the finalize stage at once when their FIFO is empty.
// Handshakes: sc_valid, dec_valid, sv_valid, prs_valid (no ready: fixed latencies); wres_valid
//           and wres_ready out (each FIFO holds at most TXOFF_MAX_FRAMES, the frames in flight).
module ebt_txoff_scan #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg   = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           DataW = Cfg.data_w,
  localparam int unsigned           NbW   = $clog2(DataW / 8) + 1,
  localparam int unsigned           NwW   = ebt_txoff_pkg::TXOFF_NW_W
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
  // beats with their parse state (from the parser, after the walk)
  input  logic                                   sc_valid,
  input  logic                       [DataW-1:0] sc_data,
  input  logic                       [  NbW-1:0] sc_nb,
  input  logic                                   sc_wlast,
  input  logic                       [  NwW-1:0] sc_nw,          // frame beat + 1
  input  logic                                   sc_seg,         // frame is a segment
  // The parse state of which the masks read some fields.
  /* verilator lint_off UNUSEDSIGNAL */
  input  ebt_txoff_pkg::txoff_pst_t              sc_st,
  /* verilator lint_on UNUSEDSIGNAL */
  // decisions (the window's last beat, 5 cycles before its parse values)
  input  logic                                   dec_valid,
  input  ebt_txoff_pkg::txoff_dec_t              dec,
  // a segment's rewritten fields (the cycle after its decision)
  input  logic                                   sv_valid,
  input  ebt_txoff_pkg::txoff_sval_t             sv,
  // fix sums, csum_latency - 5 cycles ahead of the frame's sums
  input  logic                                   prs_valid,
  input  ebt_txoff_pkg::txoff_pfix_t             prs,
  // window sums
  output logic                                   wres_valid,
  input  logic                                   wres_ready,
  output ebt_txoff_pkg::txoff_wres_t             wres,
  // for the checker: the result FIFO on a push, the engines' answers
  output logic                                   res_push,
  output logic                                   res_in_ready,
  output logic                                   dec_push,
  output logic                                   dec_in_ready,
  output logic                                   sv_in_ready,
  output logic                                   sv_head_valid,  // with the decision's
  output logic                                   ip_out_valid,
  output logic                                   l4_out_valid,
  // shared IPv4 header engine: bytes of one part in the other's beats; a first part
  // result while one still waits
  output logic                                   ip_split_bad,
  output logic                                   ip_part_bad,
  output logic                                   al_valid
);

  import ebt_txoff_pkg::*;

  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned Lanes = DataW / 16;
  localparam int unsigned PosW = TXOFF_CUR_W;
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
  logic [     PosW-1:0] m_dst_lo;  // IPv6 header's destination [m_dst_lo, m_dst_hi)
  logic [     PosW-1:0] m_dst_hi;
  logic [     PosW-1:0] m_fin_hi;  // end of a routing header's final destination
  logic [     PosW-1:0] m_l4;
  logic                 m_tcp;
  logic                 m_l4_known;  // the walk ended at TCP or UDP
  logic                 m_seg;  // segment over TCP: sequence number and flags excluded

  assign m_l3 = PosW'(sc_st.l3);
  assign m_hdr_end = PosW'(sc_st.hdr_end);
  assign m_ip_pos = m_l3 + PosW'(32'd10);
  assign m_addr_lo = m_l3 + (sc_st.v4 ? PosW'(32'd12) : PosW'(32'd8));
  // IPv6: the source only; the header's destination goes to the IPv4 header engine (idle on
  // IPv6) and a routing header's final destination to the L4 engine, and the result register
  // adds the header's destination to the L4 sum only when no final destination was found.
  assign m_addr_hi = m_l3 + (sc_st.v4 ? PosW'(32'd20) : PosW'(IPV6_DST_OFS));
  assign m_dst_lo = m_l3 + PosW'(IPV6_DST_OFS);
  assign m_dst_hi = m_l3 + PosW'(IPV6_HDR_BYTES);
  assign m_fin_hi = sc_st.rh_dst + PosW'(IPV6_ADDR_BYTES);
  assign m_l4 = sc_st.cur;
  assign m_tcp = (sc_st.nh == IP_PROTO_TCP);
  assign m_l4_known = m_tcp || (sc_st.nh == IP_PROTO_UDP);
  assign m_l4_pos = m_l4 + (m_tcp ? PosW'(32'd16) : PosW'(32'd6));
  assign m_seg = sc_seg && m_tcp;
  assign m_iip_pos = sc_st.il3 + PosW'(32'd10);
  assign m_itcp = (sc_st.inh == IP_PROTO_TCP);
  assign m_il4_known = sc_st.tn && (sc_st.iv4 || sc_st.iv6)
                    && (m_itcp || (sc_st.inh == IP_PROTO_UDP));
  assign m_il4_pos = sc_st.icur + (m_itcp ? PosW'(32'd16) : PosW'(32'd6));
  assign m_iaddr_lo = sc_st.il3 + (sc_st.iv4 ? PosW'(32'd12) : PosW'(32'd8));
  assign m_iaddr_hi = sc_st.il3 + (sc_st.iv4 ? PosW'(32'd20) : PosW'(IPV6_HDR_BYTES));
  assign m_x_iip     = sc_st.tn && sc_st.iv4
                    && ({{(TXOFF_IPEND_W - PosW) {1'b0}}, m_iip_pos} + TXOFF_IPEND_W'(32'd2)
                        <= sc_st.ip_end);
  assign m_x_il4     = m_il4_known
                    && ({{(TXOFF_IPEND_W - PosW) {1'b0}}, m_il4_pos} + TXOFF_IPEND_W'(32'd2)
                        <= sc_st.ip_end);

  // Byte j of the beat lies at frame byte (beat index) x BeatBytes + j. A range boundary x is
  // split into its beat xh and its lane xl: byte j lies at or after x when the beat is after
  // xh, or is xh and j >= xl; in the word of x when the beat is xh and j / 2 equals xl / 2
  // (every beat starts on an even byte); at x when the beat is xh and j equals xl. One
  // compare of the beat index and one decode of the lane per boundary, with no subtraction
  // and no magnitude compare per byte.
  localparam int unsigned ByteIdxW = $clog2(BeatBytes);
  localparam int unsigned BixW = TXOFF_IPEND_W - ByteIdxW;

  typedef logic [BixW-1:0] bix_t;  // beat index of a frame offset

  function automatic logic [BeatBytes-1:0] at_or_after(logic [TXOFF_IPEND_W-1:0] x, bix_t bi);
    logic [BeatBytes-1:0] m;
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      m[j] = (x[TXOFF_IPEND_W-1:ByteIdxW] < bi)
          || ((x[TXOFF_IPEND_W-1:ByteIdxW] == bi) && (ByteIdxW'(j) >= x[ByteIdxW-1:0]));
    end
    return m;
  endfunction

  // The byte within the word is not compared.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BeatBytes-1:0] in_word_of(logic [TXOFF_IPEND_W-1:0] x, bix_t bi);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [BeatBytes-1:0] m;
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      m[j] = (x[TXOFF_IPEND_W-1:ByteIdxW] == bi) && ((ByteIdxW - 1)'(j / 2) == x[ByteIdxW-1:1]);
    end
    return m;
  endfunction

  function automatic logic [BeatBytes-1:0] at_byte(logic [TXOFF_IPEND_W-1:0] x, bix_t bi);
    logic [BeatBytes-1:0] m;
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      m[j] = (x[TXOFF_IPEND_W-1:ByteIdxW] == bi) && (ByteIdxW'(j) == x[ByteIdxW-1:0]);
    end
    return m;
  endfunction

  function automatic logic [TXOFF_IPEND_W-1:0] ext(logic [PosW-1:0] x);
    return {{(TXOFF_IPEND_W - PosW) {1'b0}}, x};
  endfunction

  bix_t m_bi;  // index of this beat in the frame

  assign m_bi = bix_t'(sc_nw) - bix_t'(1);

  logic [BeatBytes-1:0] b_valid;
  logic [BeatBytes-1:0] b_in_ip;
  logic [BeatBytes-1:0] b_ip_field;
  logic [BeatBytes-1:0] b_in_addr;
  logic [BeatBytes-1:0] b_in_dst6;
  logic [BeatBytes-1:0] b_in_fin;
  logic [BeatBytes-1:0] b_in_l4;
  logic [BeatBytes-1:0] b_l4_field;
  logic [BeatBytes-1:0] b_seq;
  logic [BeatBytes-1:0] b_flags;
  logic [BeatBytes-1:0] b_in_iip;
  logic [BeatBytes-1:0] b_iip_field;
  logic [BeatBytes-1:0] b_in_iaddr;
  logic [BeatBytes-1:0] b_in_il4;
  logic [BeatBytes-1:0] b_il4_field;

  always_comb begin
    for (int unsigned j = 0; j < BeatBytes; j++) b_valid[j] = (NbW'(j) < sc_nb);
  end

  assign b_in_ip = {BeatBytes{sc_st.v4}} & at_or_after(
    ext(m_l3), m_bi
  ) & ~at_or_after(
    ext(m_hdr_end), m_bi
  );
  assign b_ip_field = in_word_of(ext(m_ip_pos), m_bi);
  assign b_in_addr = {BeatBytes{sc_st.v4 || sc_st.v6}} & at_or_after(
    ext(m_addr_lo), m_bi
  ) & ~at_or_after(
    ext(m_addr_hi), m_bi
  );
  assign b_in_dst6 = {BeatBytes{sc_st.v6}} & at_or_after(
    ext(m_dst_lo), m_bi
  ) & ~at_or_after(
    ext(m_dst_hi), m_bi
  );
  // The final destination lies after the routing header's type and segments left, which
  // set rh_fin from their own beat on.
  assign b_in_fin = {BeatBytes{sc_st.v6 && sc_st.rh_fin}} & at_or_after(
    ext(sc_st.rh_dst), m_bi
  ) & ~at_or_after(
    ext(m_fin_hi), m_bi
  );
  assign b_in_l4 = {BeatBytes{m_l4_known}} & at_or_after(
    ext(m_l4), m_bi
  ) & ~at_or_after(
    sc_st.ip_end, m_bi
  );
  assign b_l4_field = in_word_of(ext(m_l4_pos), m_bi);
  assign b_seq = {BeatBytes{m_seg}} & at_or_after(
    ext(m_l4 + PosW'(32'd4)), m_bi
  ) & ~at_or_after(
    ext(m_l4 + PosW'(32'd8)), m_bi
  );
  assign b_flags = {BeatBytes{m_seg}} & at_byte(ext(m_l4 + PosW'(32'd13)), m_bi);
  assign b_in_iip = {BeatBytes{sc_st.tn && sc_st.iv4}} & at_or_after(
    ext(sc_st.il3), m_bi
  ) & ~at_or_after(
    ext(sc_st.ihdr_end), m_bi
  );
  assign b_iip_field = in_word_of(ext(m_iip_pos), m_bi);
  assign b_in_iaddr = {BeatBytes{m_il4_known}} & at_or_after(
    ext(m_iaddr_lo), m_bi
  ) & ~at_or_after(
    ext(m_iaddr_hi), m_bi
  );
  assign b_in_il4 = {BeatBytes{m_il4_known}} & at_or_after(
    ext(sc_st.icur), m_bi
  ) & ~at_or_after(
    sc_st.iip_end, m_bi
  );
  assign b_il4_field = in_word_of(ext(m_il4_pos), m_bi);

  assign ip_mask = b_valid & ((b_in_ip & ~b_ip_field) | b_in_dst6);
  assign l4_mask = b_valid & (b_in_addr | b_in_fin | (b_in_l4 & ~b_l4_field & ~b_seq & ~b_flags
                                           & ~({BeatBytes{m_x_iip}} & b_iip_field)
                                           & ~({BeatBytes{m_x_il4}} & b_il4_field)));
  assign iip_mask = b_valid & b_in_iip & ~b_iip_field;
  assign il4_mask = b_valid & (b_in_iaddr | (b_in_il4 & ~b_il4_field));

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

  assign sc_first = (sc_nw == TXOFF_NW_W'(1));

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

  // The outer IPv4 header (on IPv6 the header's destination) and the inner IPv4 header.
  // Where a beat holds at most 16 bytes (ShareIp) they never share a beat: the inner header
  // starts at least 30 bytes after the last outer byte (outer UDP 8, tunnel header 8, inner
  // Ethernet 14), so one engine sums both, the outer range as the frame's first part (its
  // beats up to the one holding the last outer byte, from the fields of beat 1 on) and the
  // inner range as the rest of the window. The first part's result arrives before the
  // window's and waits in ip_held; a frame whose window ends within the first part has no
  // second part (inner sum zero). Wider beats use an engine each.
  localparam bit ShareIp = (BeatBytes <= 16);

  if (ShareIp) begin : g_ip_shared
    logic [BixW-1:0] sp_last;  // beat holding the last outer byte, at least beat 1
    logic            sp_end;  // this beat ends the first part
    logic            sp_in2;  // this beat belongs to the second part
    logic            sp_after;  // a first part of this frame ended on an earlier beat
    logic            sp_first2;  // ... on the previous beat
    logic            sh_out_valid;
    logic [    15:0] sh_out_sum;
    logic            ip_held_valid;  // the frame's first-part result waits
    logic [    15:0] ip_held;
    logic [PosW-1:0] sp_end_ofs;  // the last outer byte

    assign sp_end_ofs = sc_st.v4 ? m_hdr_end - PosW'(1) : m_l3 + PosW'(IPV6_HDR_BYTES - 1);
    assign sp_last = ((sc_st.v4 || sc_st.v6) && (sp_end_ofs >= PosW'(2 * BeatBytes)))
                   ? bix_t'(sp_end_ofs >> ByteIdxW) : bix_t'(1);
    assign sp_in2 = !sc_first && sp_after;
    assign sp_end = !sp_in2 && (sc_wlast || (m_bi == sp_last));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sp_after  <= 1'b0;
        sp_first2 <= 1'b0;
      end else if (sc_valid) begin
        sp_after  <= !sc_wlast && (sp_in2 || sp_end);
        sp_first2 <= !sc_wlast && sp_end;
      end
    end

    ebt_csum #(
      .Lanes(Lanes)
    ) u_csum_ip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sc_valid),
      .in_start (sc_first || (sp_in2 && sp_first2)),
      .in_last  (sc_wlast || sp_end),
      .in_swap  (1'b0),
      .in_data  (sc_data),
      .in_mask  (sp_in2 ? iip_mask : ip_mask),
      .out_valid(sh_out_valid),
      .out_sum  (sh_out_sum)
    );

    // A result that is not the window's (the L4 engine answers with every window) is a
    // first part; the next result of the engine is then its frame's second part.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) ip_held_valid <= 1'b0;
      else if (l4_out_valid) ip_held_valid <= 1'b0;
      else if (sh_out_valid) ip_held_valid <= 1'b1;
    end

    always_ff @(posedge clk) begin
      if (sh_out_valid && !l4_out_valid) ip_held <= sh_out_sum;
    end

    assign ip_out_valid  = sh_out_valid && l4_out_valid;
    assign iip_out_valid = ip_out_valid;
    assign ip_out_sum    = ip_held_valid ? ip_held : sh_out_sum;
    assign iip_out_sum   = ip_held_valid ? sh_out_sum : 16'h0000;
    assign ip_split_bad  = sc_valid && ((sp_in2 ? ip_mask : iip_mask) != '0);
    assign ip_part_bad   = sh_out_valid && !l4_out_valid && ip_held_valid;
  end else begin : g_ip_apart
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

    assign ip_split_bad = 1'b0;
    assign ip_part_bad  = 1'b0;
  end

  // ------------------------------------------------------------------------------------
  // Parse values delayed to the engines' answer; the sums with them into the sums FIFO;
  // the decision in its own FIFO from the decision on. Both FIFOs are register-file RAMs
  // of TXOFF_REC_DEPTH rows of which the frames in flight use TXOFF_MAX_FRAMES.
  // ------------------------------------------------------------------------------------
  txoff_pfix_t al_prs;

  if (AlignD == 0) begin : g_al0
    assign al_valid = prs_valid;
    assign al_prs   = prs;
  end else begin : g_al
    logic        dl_valid[AlignD];
    txoff_pfix_t dl_prs  [AlignD];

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

  // The sums with the parse values, registered: the L4 sums with the values they left out.
  localparam int unsigned CntW = $clog2(TXOFF_REC_DEPTH + 1);

  // a + b + c in one's complement: one carry-save level, whose carry out of bit 15 wraps to
  // bit 0 (2^16 = 1 modulo 2^16 - 1), then one end-around add. Equal to two ones_add16 in a
  // row, zero included (0000 only when all three are 0000), one full-adder level deeper.
  function automatic logic [15:0] ones_add3(logic [15:0] a, logic [15:0] b, logic [15:0] c);
    logic [15:0] s;
    logic [15:0] m;
    s = a ^ b ^ c;
    m = (a & b) | (a & c) | (b & c);
    return ebt_csum_pkg::ones_add16(s, {m[14:0], m[15]});
  endfunction

  logic                   rs_valid;
  txoff_wsum_t            res_d;
  logic        [CntW-1:0] res_fifo_count;
  logic                   res_empty;  // nothing held: a result may go straight through
  logic                   res_f_valid;
  txoff_wsum_t            res_f;
  logic                   res_bypass;
  logic                   sum_valid;
  txoff_wsum_t            sum;
  logic                   dec_f_valid;
  txoff_dec_t             dec_f;
  logic                   wres_pop;
  logic        [CntW-1:0] dec_fifo_count;  // fill level, not needed
  logic                   sv_f_valid;
  txoff_sval_t            sv_f;
  logic        [CntW-1:0] sv_fifo_count;  // fill level, not needed

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rs_valid <= 1'b0;
    else rs_valid <= ip_out_valid;
  end

  always_ff @(posedge clk) begin
    if (ip_out_valid) begin
      // IPv6: ip_sum is the header's destination (the finalize stage uses it only on IPv4).
      res_d.ip_sum <= ip_out_sum;
      res_d.l4_sum <= ones_add3(
        l4_out_sum, al_prs.l4_fix, al_prs.l4_hdr_dst ? ip_out_sum : 16'h0000
      );
      res_d.iip_sum <= iip_out_sum;
      res_d.il4_sum <= ebt_csum_pkg::ones_add16(il4_out_sum, al_prs.il4_fix);
    end
  end

  // A result that finds the sums FIFO empty goes straight to the finalize stage if it is
  // taken (an entry written into the RAM is visible two cycles later, so the test is the
  // fill level, not the output's valid).
  assign res_empty  = (res_fifo_count == '0);
  assign sum_valid  = res_f_valid || (rs_valid && res_empty);
  assign sum        = res_f_valid ? res_f : res_d;
  assign wres_valid = sum_valid && dec_f_valid && sv_f_valid;
  assign wres_pop   = wres_valid && wres_ready;
  assign res_bypass = rs_valid && res_empty && wres_pop;
  assign res_push   = rs_valid && !res_bypass;
  assign wres       = wres_join(dec_f, sv_f, sum);

  ebt_fifo_ram #(
    .Width($bits(txoff_wsum_t)),
    .Depth(TXOFF_REC_DEPTH)
  ) u_res_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (res_push),
    .in_ready  (res_in_ready),
    .in_data   (res_d),
    .out_valid (res_f_valid),
    .out_ready (wres_pop && res_f_valid),
    .out_data  (res_f),
    .fifo_count(res_fifo_count)
  );

  // The decision is pushed five cycles or more before its sums, so it is at the FIFO's
  // output when they arrive.
  assign dec_push = dec_valid;

  ebt_fifo_ram #(
    .Width($bits(txoff_dec_t)),
    .Depth(TXOFF_REC_DEPTH)
  ) u_dec_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (dec_push),
    .in_ready  (dec_in_ready),
    .in_data   (dec),
    .out_valid (dec_f_valid),
    .out_ready (wres_pop),
    .out_data  (dec_f),
    .fifo_count(dec_fifo_count)
  );

  // A segment's rewritten fields are pushed the cycle after its decision, so they are at
  // their FIFO's output with the decision (asserted).
  ebt_fifo_ram #(
    .Width($bits(txoff_sval_t)),
    .Depth(TXOFF_REC_DEPTH)
  ) u_sv_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (sv_valid),
    .in_ready  (sv_in_ready),
    .in_data   (sv),
    .out_valid (sv_f_valid),
    .out_ready (wres_pop),
    .out_data  (sv_f),
    .fifo_count(sv_fifo_count)
  );

  assign sv_head_valid = !(sum_valid && dec_f_valid) || sv_f_valid;

  // The FIFOs hold at most the frames in flight (TXOFF_MAX_FRAMES), so they are never full
  // on a push; the checker asserts it, that the engines answer together and that the
  // delayed parse values are there when they do.
  logic unused_scan;
  assign unused_scan = ^{dec_fifo_count, sv_fifo_count, l4_out_valid, al_valid, iip_out_valid,
                        il4_out_valid};

endmodule
