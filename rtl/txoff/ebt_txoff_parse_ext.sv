// ebt_txoff_parse_ext: one IPv6 extension-header stage of the transmit offload parser.
// Function: for the frame's Stage-th extension header (hop-by-hop, routing, destination
//           options, fragment) decodes next header and length from the beat that holds its
//           first word and advances the walk (offset, fragment flag, walk count, bytes
//           needed); keeps the decoded walk for the frame's later beats. For a routing
//           header, from the beat that holds its bytes 2-3 (routing type, segments left),
//           decides whether it places the pseudo-header's final destination (type 2 with one
//           address, or type 4: the address at its byte 8) or makes the frame bad (another
//           type with segments left, or a second routing header with segments left).
// Latency:  combinational from the stage's beat register to its state out (the parser's
//           chain registers it); the kept walk is written at the beat.
// Handshakes: none (in_valid marks a beat of the stage; no ready).
module ebt_txoff_parse_ext #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg   = ebt_cfg_pkg::CFG_DUAL,
  parameter  int unsigned           Stage = 0,
  localparam int unsigned           DataW = Cfg.data_w,
  localparam int unsigned           NwW   = ebt_txoff_pkg::TXOFF_NW_W
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
  // the stage's beat and the frame's parse state after the earlier stages
  input  logic                                  in_valid,
  input  logic                      [DataW-1:0] in_data,
  input  logic                      [  NwW-1:0] in_nw,     // frame beat + 1
  input  ebt_txoff_pkg::txoff_pst_t             in_st,
  // the parse state after this stage, for the stage's beat
  output ebt_txoff_pkg::txoff_pst_t             out_st
);

  import ebt_txoff_pkg::*;

  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned ByteIdxW = $clog2(BeatBytes);
  localparam int unsigned CurW = TXOFF_CUR_W;

  if (Stage >= IPV6_EXT_MAX) begin : g_bad_stage
    $error("ebt_txoff_parse_ext: Stage must be below IPV6_EXT_MAX");
  end

  // Network-order word at lane (word index) w of a beat.
  function automatic logic [15:0] lane_word(logic [DataW-1:0] data, logic [ByteIdxW-2:0] w);
    return {data[32'd16*w+:8], data[32'd16*w+32'd8+:8]};
  endfunction

  // Beat of the frame that holds offset ofs (even), against the beat index of the stage.
  function automatic logic ofs_hit(logic [CurW-1:0] ofs, logic [TXOFF_NW_W-1:0] nw);
    return (ofs >> ByteIdxW) == CurW'(nw - 1'b1);
  endfunction

  txoff_pst_t            ext_in;
  txoff_pst_t            ext_d;  // the walk after this header
  // The walk this stage decoded for the frame (its walk fields are used).
  /* verilator lint_off UNUSEDSIGNAL */
  txoff_pst_t            ext_acc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  ext_done;  // ext_acc belongs to the frame of this beat
  logic                  ext_fire;
  logic       [    15:0] ext_w;
  logic       [    11:0] ext_size;
  logic                  ext_first;
  // Routing header: its bytes 2-3 (routing type, segments left) at cur + 2, in the beat of
  // its first word or, when that word ends the beat, in the next one.
  logic       [CurW-1:0] ext_p2;
  logic                  ext_rh_hit;  // this beat holds them
  logic       [    15:0] ext_w2;
  logic       [     7:0] ext_hel;  // Hdr Ext Len as of this beat
  logic       [     7:0] ext_hel_acc;
  logic                  ext_rh_left;  // a routing header with segments left != 0
  logic                  ext_rh_ok;  // of type 2 (one address) or 4 (Segment List[0] at + 8)

  assign ext_in = in_st;
  assign ext_first = (in_nw == TXOFF_NW_W'(1));
  assign ext_w = lane_word(in_data, ext_in.cur[ByteIdxW-1:1]);
  assign ext_fire = ext_in.v6 && is_ext(
    ext_in.nh
  ) && (ext_in.nwalk == 3'(Stage)) && ofs_hit(
    ext_in.cur, in_nw
  );
  assign ext_size = (ext_in.nh == IP_PROTO_FRAGMENT) ? 12'd8 : {1'b0, ext_w[7:0], 3'b000} + 12'd8;
  // The header's offset and next header stay the frame's from its first word's beat on.
  assign ext_p2 = ext_in.cur + CurW'(RH_TYPE_OFS);
  assign ext_rh_hit = ext_in.v6 && (ext_in.nh == IP_PROTO_ROUTING)
                   && (ext_in.nwalk == 3'(Stage)) && ofs_hit(
    ext_p2, in_nw
  );
  assign ext_w2 = lane_word(in_data, ext_p2[ByteIdxW-1:1]);
  assign ext_hel = ext_fire ? ext_w[7:0] : ext_hel_acc;
  assign ext_rh_left = ext_rh_hit && (ext_w2[7:0] != 8'd0);
  assign ext_rh_ok = ((ext_w2[15:8] == RH_TYPE_MIP6) && (ext_hel == RH_MIP6_HEL))
                  || ((ext_w2[15:8] == RH_TYPE_SRH) && (ext_hel >= 8'd2));

  always_comb begin
    ext_d          = ext_in;
    ext_d.nh       = ext_w[15:8];
    ext_d.cur      = ext_in.cur + CurW'(ext_size);
    ext_d.frag     = ext_in.frag || (ext_in.nh == IP_PROTO_FRAGMENT);
    ext_d.nwalk    = 3'(Stage + 1);
    ext_d.ext_need = ext_in.cur + CurW'(32'd8);
    out_st         = ext_in;
    if (ext_fire) begin
      out_st = ext_d;
    end else if (ext_done && !ext_first) begin
      out_st.nh       = ext_acc.nh;
      out_st.cur      = ext_acc.cur;
      out_st.frag     = ext_acc.frag;
      out_st.nwalk    = ext_acc.nwalk;
      out_st.ext_need = ext_acc.ext_need;
      out_st.rh_fin   = ext_acc.rh_fin;
      out_st.rh_bad   = ext_acc.rh_bad;
      out_st.rh_dst   = ext_acc.rh_dst;
    end
    // Earlier routing headers were decided by this beat (their bytes 2-3 come first).
    if (ext_rh_left) begin
      out_st.rh_fin = ext_rh_ok && !ext_in.rh_fin && !ext_in.rh_bad;
      out_st.rh_bad = !ext_rh_ok || ext_in.rh_fin || ext_in.rh_bad;
      out_st.rh_dst = ext_in.cur + CurW'(RH_ADDR_OFS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ext_done <= 1'b0;
    else if (in_valid) ext_done <= ext_fire || (ext_done && !ext_first);
  end

  always_ff @(posedge clk) begin
    if (in_valid && (ext_fire || ext_rh_hit)) ext_acc <= out_st;
    if (in_valid && ext_fire) ext_hel_acc <= ext_w[7:0];
  end

endmodule
