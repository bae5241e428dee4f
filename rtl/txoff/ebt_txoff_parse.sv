// ebt_txoff_parse: header parser of the transmit offload pipeline, on the streaming beats.
// Function: parses each frame's header window as its beats stream past, one beat per cycle through
//           a chain of stages: Ethernet, up to two VLAN tags (8100/88A8) and the IPv4 or IPv6
//           header (fields at fixed offsets); one stage per IPv6 extension header
//           (ebt_txoff_parse_ext: hop-by-hop, routing, destination options, fragment; four at most;
//           a routing header with segments left places the pseudo-header's final destination); the
//           TCP or UDP fields; for a tunnel request the VXLAN or GENEVE header, the inner Ethernet,
//           tag and IPv4/IPv6 header, and the inner TCP/UDP fields. Each stage extracts its fields
//           from the beat whose index its offset compare selects (a lane multiplexer per field) and
//           passes the beat on with the frame's parse state, so a header found in a beat is decoded
//           by the next stage from the same beat; fields only the decision reads wait in record
//           queues (ebt_ram_1r1w, a row per frame). At the window's last beat: the decision
//           (checksums, malformed, field positions, a segment's header check and the fields it
//           takes from the template), out at once; then a segment's rewritten fields, out at
//           once, and the fix sums the window sums leave out. The beats leave after the inner
//           headers, with their state, for ebt_txoff_scan.
// Latency:  beat in to its beat out (to the sums) 9 cycles; window's last beat in to the
//           decision 10, to the segment values 11, to the fix sums 14 cycles. One beat per
//           cycle, any gap.
// Handshakes: wb_valid (no ready) in; sc_valid, dec_valid, sv_valid, prs_valid (no ready) out.
module ebt_txoff_parse #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg   = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           DataW = Cfg.data_w,
  localparam int unsigned           NbW   = $clog2(DataW / 8) + 1,
  localparam int unsigned           NwW   = ebt_txoff_pkg::TXOFF_NW_W
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
  // header window beats as routed
  input  logic                                   wb_valid,
  input  logic                       [DataW-1:0] wb_data,
  input  logic                       [  NbW-1:0] wb_nb,      // bytes of the beat
  input  logic                                   wb_wlast,   // last window beat of the frame
  input  ebt_txoff_pkg::txoff_win_t              wb_win,     // window so far (nw: beats through it)
  // beats with their parse state after the walk (to the window sums)
  output logic                                   sc_valid,
  output logic                       [DataW-1:0] sc_data,
  output logic                       [  NbW-1:0] sc_nb,
  output logic                                   sc_wlast,
  output logic                       [  NwW-1:0] sc_nw,      // frame beat + 1
  output logic                                   sc_seg,     // frame is a segment of a large send
  output ebt_txoff_pkg::txoff_pst_t              sc_st,
  // decision, at the window's last beat
  output logic                                   dec_valid,
  output ebt_txoff_pkg::txoff_dec_t              dec,
  // a segment's rewritten fields, the cycle after the decision
  output logic                                   sv_valid,
  output ebt_txoff_pkg::txoff_sval_t             sv,
  // the fix sums, computed after the decision
  output logic                                   prs_valid,
  output ebt_txoff_pkg::txoff_pfix_t             prs
);

  import ebt_txoff_pkg::*;

  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned ByteIdxW = $clog2(BeatBytes);
  localparam int unsigned CurW = TXOFF_CUR_W;
  // fixed fields, walk, L4 fields, tunnel header, inner fixed fields, inner L4 fields
  localparam int unsigned NumStg = IPV6_EXT_MAX + 5;
  localparam int unsigned NumFix = 10;  // fixed words at offsets 12 to 30
  localparam int unsigned NumInW = 9;  // inner words at E + 12 to E + 28

  // Network-order word at lane (word index) w of a beat.
  function automatic logic [15:0] lane_word(logic [DataW-1:0] data, logic [ByteIdxW-2:0] w);
    return {data[32'd16*w+:8], data[32'd16*w+32'd8+:8]};
  endfunction

  // Beat of the frame that holds offset ofs (even), against the beat index of the stage.
  function automatic logic ofs_hit(logic [CurW-1:0] ofs, logic [TXOFF_NW_W-1:0] nw);
    return (ofs >> ByteIdxW) == CurW'(nw - 1'b1);
  endfunction

  function automatic logic is_tpid(logic [15:0] t);
    return (t == ETH_TYPE_VLAN) || (t == ETH_TYPE_QINQ);
  endfunction

  // ------------------------------------------------------------------------------------
  // Beat chain: register k holds the beat that stage k works on (k = 0: the fixed fields;
  // 1 .. IPV6_EXT_MAX: the walk; IPV6_EXT_MAX + 1: the L4 fields; + 2: the tunnel header;
  // + 3: the inner fixed fields; + 4: the inner L4 fields).
  // ------------------------------------------------------------------------------------
  // Packed arrays: the chain is registers of fixed stages, never a memory (the flow would
  // otherwise take the wide ones for RAMs).
  logic       [       NumStg:0]                 bt_valid;
  logic       [       NumStg:0][     DataW-1:0] bt_data;
  logic       [       NumStg:0][       NbW-1:0] bt_nb;
  logic       [       NumStg:0]                 bt_wlast;
  // Of the window record only the beat index, the tunnel type and the segment flag travel
  // with each beat (and the segment length to stage 0); the decision takes the whole record
  // of the window's last beat from the window record queue below.
  logic       [       NumStg:0][TXOFF_NW_W-1:0] bt_nw;
  logic       [       NumStg:0][           1:0] bt_tun;
  logic       [       NumStg:0]                 bt_sseg;
  logic       [TXOFF_LEN_W-1:0]                 bt_slen;  // stage 0: segment bytes as sent
  txoff_pst_t [       NumStg:1]                 bt_st;  // state after the earlier stages
  txoff_pst_t [     NumStg-1:0]                 stg_out;  // state after stage k for its beat

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k <= NumStg; k++) bt_valid[k] <= 1'b0;
    end else begin
      bt_valid[0] <= wb_valid;
      for (int unsigned k = 1; k <= NumStg; k++) bt_valid[k] <= bt_valid[k-1];
    end
  end

  always_ff @(posedge clk) begin
    if (wb_valid) begin
      bt_data[0]  <= wb_data;
      bt_nb[0]    <= wb_nb;
      bt_wlast[0] <= wb_wlast;
      bt_nw[0]    <= wb_win.nw;
      bt_tun[0]   <= wb_win.tun;
      bt_sseg[0]  <= wb_win.seg.seg;
      bt_slen     <= wb_win.seg.len;
    end
    for (int unsigned k = 1; k <= NumStg; k++) begin
      if (bt_valid[k-1]) begin
        bt_data[k]  <= bt_data[k-1];
        bt_nb[k]    <= bt_nb[k-1];
        bt_wlast[k] <= bt_wlast[k-1];
        bt_nw[k]    <= bt_nw[k-1];
        bt_tun[k]   <= bt_tun[k-1];
        bt_sseg[k]  <= bt_sseg[k-1];
        bt_st[k]    <= stg_out[k-1];
      end
    end
  end

  // ------------------------------------------------------------------------------------
  // Stage 0: the words at fixed offsets 12 to 30 (tags, EtherType, the L3 header at its
  // three possible offsets 14, 18, 22), each taken from the beat that holds it.
  // ------------------------------------------------------------------------------------
  logic       [15:0] fx_acc   [NumFix];  // words of the frame's earlier beats
  logic       [15:0] fx_w     [NumFix];  // words as of this beat
  logic              fx_tag1;
  logic              fx_tag2;
  logic       [ 1:0] fx_tags;
  logic       [15:0] fx_etype;
  logic       [15:0] fx_l3w   [     5];  // L3 header words 0, 2, 4, 6, 8
  txoff_pst_t        fx_st;

  for (genvar k = 0; k < NumFix; k++) begin : g_fix
    localparam int unsigned Ofs = 12 + 2 * k;
    logic fx_hit;
    assign fx_hit = (bt_nw[0] == TXOFF_NW_W'(Ofs / BeatBytes + 1));
    assign fx_w[k] = fx_hit ? lane_word(
      bt_data[0], (ByteIdxW - 1)'((Ofs % BeatBytes) / 2)
    ) : fx_acc[k];
    always_ff @(posedge clk) begin
      if (bt_valid[0] && fx_hit) fx_acc[k] <= fx_w[k];
    end
  end

  assign fx_tag1  = is_tpid(fx_w[0]);
  assign fx_tag2  = fx_tag1 && is_tpid(fx_w[2]);
  assign fx_tags  = {fx_tag2, fx_tag1 && !fx_tag2};
  assign fx_etype = fx_tag2 ? fx_w[4] : (fx_tag1 ? fx_w[2] : fx_w[0]);

  // L3 word i at offset 14 + 4 tags + 2 i is fixed word 1 + 2 tags + i.
  for (genvar i = 0; i < 5; i++) begin : g_l3w
    assign fx_l3w[i] = fx_tag2 ? fx_w[5+i] : (fx_tag1 ? fx_w[3+i] : fx_w[1+i]);
  end

  always_comb begin
    fx_st = '0;
    fx_st.l3 = TXOFF_OFS_W'(14) + TXOFF_OFS_W'({fx_tags, 2'b00});
    fx_st.v4 = (fx_etype == ETH_TYPE_IPV4) && (fx_l3w[0][15:12] == 4'd4);
    fx_st.v6 = (fx_etype == ETH_TYPE_IPV6) && (fx_l3w[0][15:12] == 4'd6);
    fx_st.hdr_end = fx_st.l3 + {3'b000, fx_l3w[0][11:8], 2'b00};
    fx_st.frag = fx_st.v4 && (fx_l3w[3][13] || (fx_l3w[3][12:0] != 13'd0));
    fx_st.nh = fx_st.v4 ? fx_l3w[4][7:0] : fx_l3w[3][15:8];
    fx_st.cur = fx_st.v4 ? CurW'(fx_st.hdr_end) : CurW'(fx_st.l3) + CurW'(IPV6_HDR_BYTES);
    fx_st.ip_end  = fx_st.v4 ? TXOFF_IPEND_W'(fx_st.l3) + TXOFF_IPEND_W'(fx_l3w[1])
                             : TXOFF_IPEND_W'(fx_st.l3) + TXOFF_IPEND_W'(IPV6_HDR_BYTES)
                               + TXOFF_IPEND_W'(fx_l3w[2]);
    // A segment's datagram ends with the segment (its length field is rewritten to match).
    if (bt_sseg[0]) fx_st.ip_end = TXOFF_IPEND_W'(bt_slen);
  end

  assign stg_out[0] = fx_st;

  // ------------------------------------------------------------------------------------
  // Stages 1 .. IPV6_EXT_MAX: extension header e, decoded from the beat holding its first
  // word (next header, length); later beats of the frame keep the decoded walk.
  // ------------------------------------------------------------------------------------
  for (genvar e = 0; e < IPV6_EXT_MAX; e++) begin : g_ext
    ebt_txoff_parse_ext #(
      .Cfg  (Cfg),
      .Stage(e)
    ) u_ext (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(bt_valid[1+e]),
      .in_data (bt_data[1+e]),
      .in_nw   (bt_nw[1+e]),
      .in_st   (bt_st[1+e]),
      .out_st  (stg_out[1+e])
    );
  end

  // ------------------------------------------------------------------------------------
  // Stage IPV6_EXT_MAX + 1: TCP and UDP words at the L4 offset + 4, + 6 and + 12.
  // ------------------------------------------------------------------------------------
  localparam int unsigned SL4 = IPV6_EXT_MAX + 1;
  localparam int unsigned NumL4W = 3;

  logic [15:0] l4w_acc[NumL4W];
  logic [15:0] l4w_w  [NumL4W];  // words as of this beat

  for (genvar i = 0; i < NumL4W; i++) begin : g_l4w
    localparam int unsigned Rel = (i == 0) ? 4 : ((i == 1) ? 6 : 12);
    logic [CurW-1:0] l4w_ofs;
    logic            l4w_hit;
    assign l4w_ofs  = bt_st[SL4].cur + CurW'(Rel);
    assign l4w_hit  = ofs_hit(l4w_ofs, bt_nw[SL4]);
    assign l4w_w[i] = l4w_hit ? lane_word(bt_data[SL4], l4w_ofs[ByteIdxW-1:1]) : l4w_acc[i];
    always_ff @(posedge clk) begin
      if (bt_valid[SL4] && l4w_hit) l4w_acc[i] <= l4w_w[i];
    end
  end

  // The words go to the decision through the L4 record queue.
  assign stg_out[SL4] = bt_st[SL4];

  // ------------------------------------------------------------------------------------
  // Stage IPV6_EXT_MAX + 2: tunnel header at T = outer L4 + 8, for a frame whose request
  // names VXLAN or GENEVE and whose outer walk ended at UDP. The words at T and T + 2; the
  // inner Ethernet offset E = T + 8, + 4 x Opt Len for GENEVE. tn marks E valid for the
  // frame from the beat holding T on (cleared at the frame's first beat).
  // ------------------------------------------------------------------------------------
  localparam int unsigned STN = IPV6_EXT_MAX + 2;

  txoff_pst_t            tn_in;
  logic                  tn_gate;
  logic                  tn_first;
  logic       [CurW-1:0] tn_t;
  logic       [CurW-1:0] tn_t2;
  logic                  tn_hit0;
  logic                  tn_hit2;
  logic       [    15:0] tn_w0;
  logic       [    15:0] tn_w2;
  logic       [    15:0] tn_acc0;
  logic       [    15:0] tn_acc2;
  logic                  tn_seen;  // word T seen in an earlier beat of this frame
  logic                  tn_now;
  logic                  tn_geneve;

  assign tn_in = bt_st[STN];
  assign tn_first = (bt_nw[STN] == TXOFF_NW_W'(1));
  assign tn_geneve = (bt_tun[STN] == TXOFF_TUN_GENEVE);
  assign tn_gate   = ((bt_tun[STN] == TXOFF_TUN_VXLAN) || tn_geneve)
                  && (tn_in.v4 || tn_in.v6) && (tn_in.nh == IP_PROTO_UDP);
  assign tn_t = tn_in.cur + CurW'(32'd8);
  assign tn_t2 = tn_in.cur + CurW'(32'd10);
  assign tn_hit0 = tn_gate && ofs_hit(tn_t, bt_nw[STN]);
  assign tn_hit2 = tn_gate && ofs_hit(tn_t2, bt_nw[STN]);
  assign tn_w0 = tn_hit0 ? lane_word(bt_data[STN], tn_t[ByteIdxW-1:1]) : tn_acc0;
  assign tn_w2 = tn_hit2 ? lane_word(bt_data[STN], tn_t2[ByteIdxW-1:1]) : tn_acc2;
  assign tn_now = tn_hit0 || (tn_seen && !tn_first);

  always_comb begin
    stg_out[STN]       = tn_in;
    stg_out[STN].tn    = tn_now;
    // VXLAN: the I flag; GENEVE: version 0 and Protocol Type Ethernet.
    stg_out[STN].tn_vx = (tn_w0[15:8] & ebt_pkg::VXLAN_FLAG_I) != 8'h00;
    stg_out[STN].tn_gn = (tn_w0[15:14] == 2'b00) && (tn_w2 == ebt_pkg::GENEVE_PROTO_ETH);
    stg_out[STN].e     = tn_t + CurW'(32'd8) + (tn_geneve ? CurW'({tn_w0[13:8], 2'b00}) : '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tn_seen <= 1'b0;
    else if (bt_valid[STN]) tn_seen <= tn_now;
  end

  always_ff @(posedge clk) begin
    if (bt_valid[STN] && tn_hit0) tn_acc0 <= tn_w0;
    if (bt_valid[STN] && tn_hit2) tn_acc2 <= tn_w2;
  end

  // ------------------------------------------------------------------------------------
  // Stage IPV6_EXT_MAX + 3: inner words at E + 12 to E + 28 (one tag of 8100 or 88A8, the
  // inner L3 offset I = E + 14 or E + 18, the inner L3 words at both possible offsets), each
  // from the beat that holds it; inner L4 offset I + 4 IHL or I + 40 (no inner extension
  // headers). Every inner field lies after E, so it is read only once tn is set.
  // ------------------------------------------------------------------------------------
  localparam int unsigned SIN = IPV6_EXT_MAX + 3;

  txoff_pst_t        in_in;
  logic       [15:0] in_acc   [NumInW];
  logic       [15:0] in_w     [NumInW];
  logic              in_tag;
  logic       [15:0] in_etype;
  logic       [15:0] in_l3w   [     6];  // inner L3 words 0, 2, 4, 6, 8, 10
  txoff_pst_t        in_st;

  assign in_in = bt_st[SIN];

  for (genvar k = 0; k < NumInW; k++) begin : g_inw
    logic [CurW-1:0] in_ofs;
    logic            in_hit;
    assign in_ofs  = in_in.e + CurW'(12 + 2 * k);
    assign in_hit  = in_in.tn && ofs_hit(in_ofs, bt_nw[SIN]);
    assign in_w[k] = in_hit ? lane_word(bt_data[SIN], in_ofs[ByteIdxW-1:1]) : in_acc[k];
    always_ff @(posedge clk) begin
      if (bt_valid[SIN] && in_hit) in_acc[k] <= in_w[k];
    end
  end

  assign in_tag   = is_tpid(in_w[0]);
  assign in_etype = in_tag ? in_w[2] : in_w[0];

  for (genvar i = 0; i < 6; i++) begin : g_il3w
    assign in_l3w[i] = in_tag ? in_w[3+i] : in_w[1+i];
  end

  always_comb begin
    in_st = in_in;
    in_st.il3 = in_in.e + (in_tag ? CurW'(32'd18) : CurW'(32'd14));
    in_st.iv4 = in_in.tn && (in_etype == ETH_TYPE_IPV4) && (in_l3w[0][15:12] == 4'd4);
    in_st.iv6 = in_in.tn && (in_etype == ETH_TYPE_IPV6) && (in_l3w[0][15:12] == 4'd6);
    in_st.ihdr_end = in_st.il3 + CurW'({in_l3w[0][11:8], 2'b00});
    in_st.ihdr_ok = (in_l3w[0][11:8] >= 4'd5) && (in_l3w[1] >= 16'({in_l3w[0][11:8], 2'b00}));
    in_st.ifrag = in_st.iv4 && (in_l3w[3][13] || (in_l3w[3][12:0] != 13'd0));
    in_st.inh = in_st.iv4 ? in_l3w[4][7:0] : in_l3w[3][15:8];
    in_st.icur = in_st.iv4 ? in_st.ihdr_end : in_st.il3 + CurW'(IPV6_HDR_BYTES);
    in_st.iip_end  = in_st.iv4 ? TXOFF_IPEND_W'(in_st.il3) + TXOFF_IPEND_W'(in_l3w[1])
                               : TXOFF_IPEND_W'(in_st.il3) + TXOFF_IPEND_W'(IPV6_HDR_BYTES)
                                 + TXOFF_IPEND_W'(in_l3w[2]);
    in_st.icsum_w = in_l3w[5];
  end

  assign stg_out[SIN] = in_st;

  // ------------------------------------------------------------------------------------
  // Stage IPV6_EXT_MAX + 4: inner TCP/UDP words at the inner L4 offset + 4, + 12 and the
  // checksum field (+ 16 TCP, + 6 UDP), registered with the beat into the decision.
  // ------------------------------------------------------------------------------------
  localparam int unsigned SIL4 = IPV6_EXT_MAX + 4;
  localparam int unsigned NumIL4W = 3;

  logic [15:0] il4w_acc[NumIL4W];
  logic [15:0] il4w_w  [NumIL4W];
  logic [15:0] il4w_q  [NumIL4W];

  for (genvar i = 0; i < NumIL4W; i++) begin : g_il4w
    logic [CurW-1:0] il4w_ofs;
    logic            il4w_hit;
    logic [CurW-1:0] il4w_rel;
    if (i == 0) begin : g_r4
      assign il4w_rel = CurW'(32'd4);
    end else if (i == 1) begin : g_r12
      assign il4w_rel = CurW'(32'd12);
    end else begin : g_rcs
      assign il4w_rel = (bt_st[SIL4].inh == IP_PROTO_TCP) ? CurW'(32'd16) : CurW'(32'd6);
    end
    assign il4w_ofs  = bt_st[SIL4].icur + il4w_rel;
    assign il4w_hit  = bt_st[SIL4].tn && ofs_hit(il4w_ofs, bt_nw[SIL4]);
    assign il4w_w[i] = il4w_hit ? lane_word(bt_data[SIL4], il4w_ofs[ByteIdxW-1:1]) : il4w_acc[i];
    always_ff @(posedge clk) begin
      if (bt_valid[SIL4] && il4w_hit) il4w_acc[i] <= il4w_w[i];
      if (bt_valid[SIL4]) il4w_q[i] <= il4w_w[i];
    end
  end

  assign stg_out[SIL4] = bt_st[SIL4];

  // Beats leave for the window sums before the inner L4 stage: the L4 bytes of both layers
  // start after every field that places them.
  assign sc_valid      = bt_valid[SIL4];
  assign sc_data       = bt_data[SIL4];
  assign sc_nb         = bt_nb[SIL4];
  assign sc_wlast      = bt_wlast[SIL4];
  assign sc_nw         = bt_nw[SIL4];
  assign sc_seg        = bt_sseg[SIL4];
  assign sc_st         = bt_st[SIL4];

  // ------------------------------------------------------------------------------------
  // Record queues (ebt_txoff_recq): what only the decision reads, a row per frame as of
  // its last window beat: the window record as the beat enters, the IPv4 words of stage 0,
  // the TCP/UDP words of the L4 stage; read one cycle before the beat reaches the decision.
  // ------------------------------------------------------------------------------------
  logic       wq_rd_en;
  txoff_win_t wq_rd_data;
  txoff_l3q_t l3q_rd_data;
  txoff_l4q_t l4q_rd_data;

  assign wq_rd_en = bt_valid[NumStg-1] && bt_wlast[NumStg-1];

  ebt_txoff_recq #(
    .Stages(NumStg)
  ) u_recq (
    .clk        (clk),
    .rst_n      (rst_n),
    .win_wr_en  (wb_valid && wb_wlast),
    .win_wr_data(wb_win),
    .l3_wr_en   (bt_valid[0] && bt_wlast[0]),
    .l3_wr_data ('{ihl: fx_l3w[0][11:8], tl: fx_l3w[1], id: fx_l3w[2]}),
    .l4_wr_en   (bt_valid[SL4] && bt_wlast[SL4]),
    .l4_wr_data ('{w4: l4w_w[0], w6: l4w_w[1], doff: l4w_w[2][15:12], flags: l4w_w[2][7:0]}),
    .rd_en      (wq_rd_en),
    .win_rd_data(wq_rd_data),
    .l3_rd_data (l3q_rd_data),
    .l4_rd_data (l4q_rd_data)
  );

  // ------------------------------------------------------------------------------------
  // Decision, at the window's last beat (register NumStg)
  // ------------------------------------------------------------------------------------
  txoff_win_t                     dc_win;
  txoff_pst_t                     dc_st;
  logic                           dc_valid;
  logic                           dc_eth_ok;
  logic                           dc_ipv4_ok;
  logic                           dc_ipv6_ok;
  logic                           dc_ext_bad;
  logic                           dc_tcp;
  logic                           dc_udp;
  // Header words of which only some bits are fields the parser needs.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [             15:0] dc_wt;  // TCP data offset and flags
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [             15:0] dc_wu;  // UDP length, TCP sequence number high word
  logic       [             15:0] dc_wsl;  // TCP sequence number low word
  logic       [TXOFF_IPEND_W-1:0] dc_l4;
  logic       [TXOFF_IPEND_W-1:0] dc_l4_min;
  logic       [TXOFF_IPEND_W-1:0] dc_l4_len;
  logic                           dc_l4_in_win;
  logic                           dc_l4_in_ip;
  logic                           dc_l4_ok;
  logic                           dc_ip_ok;
  // The decision's record; the later stages' fields of the type are not set here.
  /* verilator lint_off UNUSEDSIGNAL */
  txoff_prs_t                     dc_prs;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [TXOFF_IPEND_W-1:0] dc_win_bytes;

  assign dc_valid = bt_valid[NumStg] && bt_wlast[NumStg];
  assign dc_win = wq_rd_data;
  assign dc_st = bt_st[NumStg];
  assign dc_wu = l4q_rd_data.w4;
  assign dc_wsl = l4q_rd_data.w6;
  assign dc_wt = {l4q_rd_data.doff, 4'h0, l4q_rd_data.flags};
  assign dc_win_bytes = TXOFF_IPEND_W'(dc_win.win_bytes);
  assign dc_eth_ok = (dc_win.win_bytes >= dc_st.l3);
  // A segment's total length is rewritten: the template's value is not checked.
  assign dc_ipv4_ok = dc_eth_ok && dc_st.v4 && (l3q_rd_data.ihl >= 4'd5)
                   && (dc_st.hdr_end <= dc_win.win_bytes)
                   && (dc_win.seg.seg || (l3q_rd_data.tl >= 16'({l3q_rd_data.ihl, 2'b00})));
  assign dc_ipv6_ok = dc_eth_ok && dc_st.v6
                   && (TXOFF_IPEND_W'(dc_st.l3) + TXOFF_IPEND_W'(IPV6_HDR_BYTES) <= dc_win_bytes);
  // An extension header reaching past the window stops the walk: one still to walk (its
  // first word is past the window) or one walked that does not fit.
  assign dc_ext_bad = dc_ipv6_ok && ((is_ext(
    dc_st.nh
  ) && (dc_st.nwalk < 3'(IPV6_EXT_MAX))) || (TXOFF_IPEND_W'(dc_st.ext_need) > dc_win_bytes));
  assign dc_tcp = (dc_st.nh == IP_PROTO_TCP);
  assign dc_udp = (dc_st.nh == IP_PROTO_UDP);
  assign dc_l4 = TXOFF_IPEND_W'(dc_st.cur);
  assign dc_l4_min = dc_tcp ? TXOFF_IPEND_W'(32'd20) : TXOFF_IPEND_W'(32'd8);
  assign dc_l4_len = dc_st.ip_end - dc_l4;
  assign dc_l4_in_win = (dc_l4 + dc_l4_min <= dc_win_bytes);
  assign dc_l4_in_ip = (dc_l4 + dc_l4_min <= dc_st.ip_end);
  // A routing header with segments left whose final destination the offload does not take
  // (dc_st.rh_bad): no pseudo-header, so no L4 checksum.
  assign dc_l4_ok = (dc_ipv4_ok || dc_ipv6_ok) && !dc_ext_bad && !dc_st.frag && !dc_st.rh_bad
                 && (dc_tcp || dc_udp) && dc_l4_in_win && dc_l4_in_ip
                 && (!dc_tcp || (dc_wt[15:12] >= 4'd5))
                 && (!dc_udp || (TXOFF_IPEND_W'(dc_wu) == dc_l4_len));
  assign dc_ip_ok = dc_ipv4_ok;

  // Tunnel request (transmit offload page, "Tunnel offload"): the outer walk ended at UDP
  // with consistent lengths; the requested tunnel header (VXLAN I flag; GENEVE version 0,
  // Protocol Type 6558); the inner Ethernet header inside the window and the outer
  // datagram; the inner rules of a plain frame for each inner request, the inner datagram
  // ending with the outer one; every field read or written inside the window.
  logic                     dc_tun_req;  // tun != 0 with a checksum request
  logic                     dc_tun3;
  logic                     dc_tun_ok;
  logic                     dc_tn_hdr;
  logic                     dc_vx_ok;
  logic                     dc_gn_ok;
  logic [TXOFF_IPEND_W-1:0] dc_e14;
  logic [TXOFF_IPEND_W-1:0] dc_il3;
  logic                     dc_iv4_ok;
  logic                     dc_iv6_ok;
  logic                     dc_itcp;
  logic                     dc_iudp;
  logic [TXOFF_IPEND_W-1:0] dc_il4;
  logic [TXOFF_IPEND_W-1:0] dc_il4_min;
  logic [TXOFF_IPEND_W-1:0] dc_il4_len;
  logic                     dc_il4_ok;
  logic                     dc_il4_known;
  logic [TXOFF_IPEND_W-1:0] dc_iip_pos;
  logic [TXOFF_IPEND_W-1:0] dc_il4_pos;
  // Inner L4 words of which only some bits are fields the parser needs.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [             15:0] dc_iwt;  // inner TCP data offset and flags
  /* verilator lint_on UNUSEDSIGNAL */

  assign dc_iwt = il4w_q[1];
  assign dc_tun3 = (dc_win.tun == 2'd3);
  assign dc_tun_req   = (dc_win.tun != 2'd0)
                     && (dc_win.req_ip || dc_win.req_l4 || dc_win.req_iip || dc_win.req_il4);
  assign dc_e14 = TXOFF_IPEND_W'(dc_st.e) + TXOFF_IPEND_W'(32'd14);
  // VXLAN: the I flag; GENEVE: version 0 and Protocol Type Ethernet.
  assign dc_vx_ok = dc_st.tn_vx;
  assign dc_gn_ok = dc_st.tn_gn;
  assign dc_tn_hdr = (dc_win.tun == TXOFF_TUN_VXLAN) ? dc_vx_ok : dc_gn_ok;
  assign dc_tun_ok    = dc_l4_ok && dc_udp && dc_st.tn && dc_tn_hdr
                     && (dc_e14 <= dc_win_bytes) && (dc_e14 <= dc_st.ip_end);
  assign dc_il3 = TXOFF_IPEND_W'(dc_st.il3);
  assign dc_iv4_ok    = dc_tun_ok && dc_st.iv4 && dc_st.ihdr_ok
                     && (TXOFF_IPEND_W'(dc_st.ihdr_end) <= dc_win_bytes);
  assign dc_iv6_ok = dc_tun_ok && dc_st.iv6
                  && (dc_il3 + TXOFF_IPEND_W'(IPV6_HDR_BYTES) <= dc_win_bytes);
  assign dc_itcp = (dc_st.inh == IP_PROTO_TCP);
  assign dc_iudp = (dc_st.inh == IP_PROTO_UDP);
  assign dc_il4_known = (dc_iv4_ok || dc_iv6_ok) && (dc_itcp || dc_iudp);
  assign dc_il4 = TXOFF_IPEND_W'(dc_st.icur);
  assign dc_il4_min = dc_itcp ? TXOFF_IPEND_W'(32'd20) : TXOFF_IPEND_W'(32'd8);
  assign dc_il4_len = dc_st.iip_end - dc_il4;
  assign dc_il4_ok    = dc_il4_known && !dc_st.ifrag
                     && (dc_il4 + dc_il4_min <= dc_win_bytes)
                     && (dc_il4 + dc_il4_min <= dc_st.iip_end)
                     && (dc_st.iip_end == dc_st.ip_end)
                     && (!dc_itcp || (dc_iwt[15:12] >= 4'd5))
                     && (!dc_iudp || (TXOFF_IPEND_W'(il4w_q[0]) == dc_il4_len));
  assign dc_iip_pos = dc_il3 + TXOFF_IPEND_W'(32'd10);
  assign dc_il4_pos = dc_il4 + (dc_itcp ? TXOFF_IPEND_W'(32'd16) : TXOFF_IPEND_W'(32'd6));

  // Large send: the header check of a first segment (TCP over IPv4/IPv6, no fragment, the
  // minimum header in the window, the TCP header ending at hdr_end inside the window), the
  // flags it sends (FIN and PSH on the last segment only, CWR on the first only) and the
  // one's-complement sum of the template's total length and identification.
  logic                 dc_hdr_ok;
  logic [TXOFF_OFS_W:0] dc_tcp_end;  // end of the TCP header
  logic [          7:0] dc_flags_clr;  // flags this segment clears

  assign dc_hdr_ok = (dc_ipv4_ok || dc_ipv6_ok) && !dc_ext_bad && !dc_st.frag && dc_tcp
                  && dc_l4_in_win && (dc_win.tun == 2'd0) && !dc_st.rh_bad;
  assign dc_tcp_end = {1'b0, dc_st.cur[TXOFF_OFS_W-1:0]}
                    + (TXOFF_OFS_W + 1)'({dc_wt[15:12], 2'b00});
  assign dc_flags_clr = (dc_win.seg.last ? 8'h00 : (TCP_FLAG_FIN | TCP_FLAG_PSH))
                      | (dc_win.seg.first ? 8'h00 : TCP_FLAG_CWR);

  always_comb begin
    dc_prs = '0;
    dc_prs.tso_bad   = !dc_hdr_ok || (dc_wt[15:12] < 4'd5)
                    || (dc_tcp_end != {1'b0, dc_win.seg.hdr_end})
                    || (dc_win.seg.hdr_end > dc_win.win_bytes);
    dc_prs.flags_new = dc_wt[7:0] & ~dc_flags_clr;
    dc_prs.ip_m_old = ebt_csum_pkg::ones_add16(l3q_rd_data.tl, l3q_rd_data.id);
    dc_prs.base = dc_win.base;
    dc_prs.nw = dc_win.nw;
    dc_prs.ip_en = dc_win.req_ip && dc_ip_ok;
    dc_prs.l4_en = dc_win.req_l4 && dc_l4_ok;
    dc_prs.malformed = dc_win.runt || (dc_win.req_ip && !dc_ip_ok) || (dc_win.req_l4 && !dc_l4_ok);
    // A large send implies both checksums (the IPv4 one on IPv4 only); a header that does
    // not fit is refused by the segment check instead of being malformed.
    if (dc_win.seg.seg) begin
      dc_prs.ip_en     = dc_ip_ok;
      dc_prs.l4_en     = dc_l4_ok;
      dc_prs.malformed = 1'b0;
    end
    dc_prs.ipv6 = dc_ipv6_ok;
    dc_prs.udp = dc_udp;
    dc_prs.seg_tcp = dc_win.seg.seg && dc_tcp;
    dc_prs.l3_ofs = dc_st.l3;
    dc_prs.l4_ofs = dc_st.cur[TXOFF_OFS_W-1:0];
    dc_prs.ip_end = dc_st.ip_end;
    // Pseudo-header without the addresses: protocol (zero-extended) and L4 length, the
    // same sum for the IPv4 and the IPv6 form.
    dc_prs.l4_fix = ebt_csum_pkg::ones_add16({8'h00, dc_st.nh}, dc_l4_len[15:0]);
    // Tunneled packet: the four requests, independent; over outer IPv6 an inner request
    // needs the outer UDP checksum; without it over outer IPv4 the field is written zero.
    dc_prs.il4_fix = ebt_csum_pkg::ones_add16({8'h00, dc_st.inh}, dc_il4_len[15:0]);
    dc_prs.iip_pos = TXOFF_OFS_W'(dc_iip_pos);
    dc_prs.il4_pos = TXOFF_OFS_W'(dc_il4_pos);
    dc_prs.il4_udp = dc_iudp;
    dc_prs.iip_orig = dc_st.icsum_w;
    dc_prs.il4_orig = il4w_q[2];
    dc_prs.iip_excl = dc_st.tn && dc_st.iv4 && (dc_iip_pos + TXOFF_IPEND_W'(32'd2) <= dc_win_bytes)
                   && (dc_iip_pos + TXOFF_IPEND_W'(32'd2) <= dc_st.ip_end);
    dc_prs.il4_excl = dc_st.tn && (dc_st.iv4 || dc_st.iv6) && (dc_itcp || dc_iudp)
                   && (dc_il4_pos + TXOFF_IPEND_W'(32'd2) <= dc_win_bytes)
                   && (dc_il4_pos + TXOFF_IPEND_W'(32'd2) <= dc_st.ip_end);
    if ((dc_win.tun != 2'd0) && !dc_win.seg.seg) begin
      dc_prs.tun = dc_tun_req && dc_tun_ok;
      dc_prs.ip_en = dc_win.req_ip && dc_tun_ok && dc_ip_ok;
      dc_prs.l4_en = dc_win.req_l4 && dc_tun_ok;
      dc_prs.ozero = dc_tun_req && dc_tun_ok && !dc_win.req_l4 && dc_ipv4_ok;
      dc_prs.iip_en = dc_win.req_iip && dc_iv4_ok;
      dc_prs.il4_en = dc_win.req_il4 && dc_il4_ok;
      dc_prs.malformed = dc_win.runt || dc_tun3 || (dc_tun_req && !dc_tun_ok)
                      || (dc_win.req_ip && !dc_ip_ok) || (dc_win.req_iip && !dc_iv4_ok)
                      || (dc_win.req_il4 && !dc_il4_ok)
                      || ((dc_win.req_iip || dc_win.req_il4) && dc_ipv6_ok && !dc_win.req_l4);
    end
    // A large send: tunneled segmentation is not built (the segment check refuses it).
    if (dc_win.seg.seg) begin
      dc_prs.iip_excl = 1'b0;
      dc_prs.il4_excl = 1'b0;
    end
  end

  assign dec_valid = dc_valid;
  assign dec       = prs_dec(dc_prs);

  // Fields for the segment stage, and the decision's fields it and the fix stages read.
  typedef struct packed {
    logic [TXOFF_OFS_W-1:0] l3_ofs;
    logic                   ipv6;
    logic                   seg_tcp;
    logic [7:0]             flags_new;
    logic [31:0]            seq;
    logic [15:0]            id;
  } seg_raw_t;

  logic                                 sr_valid;
  txoff_pfix_t                          sr_fix;
  seg_raw_t                             sr_raw;
  logic        [ebt_pkg::PKT_LEN_W-1:0] sr_off;
  logic        [ebt_pkg::SEG_IDX_W-1:0] sr_idx;
  logic        [       TXOFF_LEN_W-1:0] sr_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sr_valid <= 1'b0;
    else sr_valid <= dc_valid;
  end

  always_ff @(posedge clk) begin
    if (dc_valid) begin
      sr_fix.l4_fix     <= dc_prs.l4_fix;
      sr_fix.il4_fix    <= dc_prs.il4_fix;
      // The window sums' masks give the IPv6 header's destination to the IPv4 header engine
      // (on the beat state's v6) and a final destination's bytes to the L4 engine.
      sr_fix.l4_hdr_dst <= dc_st.v6 && !dc_st.rh_fin;
      sr_raw.l3_ofs     <= dc_prs.l3_ofs;
      sr_raw.ipv6       <= dc_prs.ipv6;
      sr_raw.seg_tcp    <= dc_prs.seg_tcp;
      sr_raw.flags_new  <= dc_prs.flags_new;
      sr_raw.seq        <= {dc_wu, dc_wsl};
      sr_raw.id         <= l3q_rd_data.id;
      sr_off            <= dc_win.seg.off;
      sr_idx            <= dc_win.seg.idx;
      sr_len            <= dc_win.seg.len;
    end
  end

  // ------------------------------------------------------------------------------------
  // Rewritten fields of a segment of a large send (unused for a packet): out at once
  // ------------------------------------------------------------------------------------
  logic [15:0] sg_ip_len;
  logic [15:0] sg_ip_id;

  assign sg_ip_len = sr_raw.ipv6 ? sr_len - 16'(sr_raw.l3_ofs) - 16'd40
                                 : sr_len - 16'(sr_raw.l3_ofs);
  assign sg_ip_id = sr_raw.id + sr_idx;

  assign sv_valid = sr_valid;
  assign sv.ip_len_new = sg_ip_len;
  assign sv.ip_id_new = sg_ip_id;
  assign sv.seq_new = sr_raw.seq + 32'(sr_off);
  assign sv.ip_m_new = ebt_csum_pkg::ones_add16(sg_ip_len, sg_ip_id);

  logic               sg_valid;
  logic               sg_seg_tcp;
  txoff_pfix_t        sg_fix;
  logic        [31:0] sg_seq;
  logic        [ 7:0] sg_flags;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sg_valid <= 1'b0;
    else sg_valid <= sr_valid;
  end

  always_ff @(posedge clk) begin
    if (sr_valid) begin
      sg_fix     <= sr_fix;
      sg_seg_tcp <= sr_raw.seg_tcp;
      sg_seq     <= sv.seq_new;
      sg_flags   <= sr_raw.flags_new;
    end
  end

  // ------------------------------------------------------------------------------------
  // Sum of the values the window sums leave out, in two adder levels: the pseudo-header
  // sum and, for a segment over TCP, its sequence number words and flags.
  // ------------------------------------------------------------------------------------
  logic               fa_valid;
  txoff_pfix_t        fa_fix;
  logic        [15:0] fa_seq;  // sequence number words, summed

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fa_valid  <= 1'b0;
      prs_valid <= 1'b0;
    end else begin
      fa_valid  <= sg_valid;
      prs_valid <= fa_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sg_valid) begin
      fa_fix <= sg_fix;
      if (sg_seg_tcp) begin
        fa_fix.l4_fix <= ebt_csum_pkg::ones_add16(sg_fix.l4_fix, {8'h00, sg_flags});
        fa_seq        <= ebt_csum_pkg::ones_add16(sg_seq[31:16], sg_seq[15:0]);
      end else begin
        fa_seq <= '0;
      end
    end
    if (fa_valid) begin
      prs        <= fa_fix;
      prs.l4_fix <= ebt_csum_pkg::ones_add16(fa_fix.l4_fix, fa_seq);
    end
  end

  // The pseudo-header length is 16 bits; a longer datagram fails dc_l4_in_ip first.
  logic unused_parse;
  assign unused_parse = ^{dc_l4_len[TXOFF_IPEND_W-1:16], dc_il4_len[TXOFF_IPEND_W-1:16],
                         dc_iip_pos[TXOFF_IPEND_W-1:TXOFF_OFS_W],
                         dc_il4_pos[TXOFF_IPEND_W-1:TXOFF_OFS_W], bt_nb[NumStg],
                         bt_nw[NumStg], bt_tun[NumStg:STN+1],
                         bt_sseg[NumStg:SIL4+1], dc_st.rh_dst};

endmodule
