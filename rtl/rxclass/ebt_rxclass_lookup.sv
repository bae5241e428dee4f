// ebt_rxclass_lookup: classification pipeline of one port, with its copy of the filter sets.
// Function: p0 set read, CAM compare and CAM hit select, p1 way compare and entry select,
//           p2 enabled functions and decision, the function's active copy and RSS enable,
//           the exact-match key of a single-destination IP frame whose function is not in
//           reset registered; from p2's registers the hash unit (rxclass_hash) reads the
//           key of that copy, hashes in p3 and p4 and reads the indirection word, while the
//           exact-match unit (rxem) looks the key up in p3; p5 exact-match action and RSS
//           entry (both units' results), queue translation and range check, p6 result into
//           the output FIFO. Filter writes from the command engine go to this copy at the
//           same edge as to every other copy.
// Latency:  classification in the output FIFO 7 cycles after the header is accepted,
//           visible one cycle later. One header per cycle sustained.
// Handshakes: hdr valid/ready (ready from the registered count of frames in flight and in
//           the output FIFO), cls valid/ready.
module ebt_rxclass_lookup
  import ebt_pkg::*;
  import ebt_cfg_pkg::*;
  import ebt_rxclass_pkg::*;
  import ebt_rxem_pkg::*;
#(
  parameter  ebt_cfg_t    Cfg      = CFG_DUAL,
  localparam int unsigned NumFunc  = Cfg.num_func,
  localparam int unsigned Ways     = Cfg.filt_ways,
  localparam int unsigned Sets     = Cfg.filt_hashed / Cfg.filt_ways,
  localparam int unsigned SetW     = idx_w(Sets),
  localparam int unsigned CamN     = Cfg.filt_cam,
  localparam int unsigned CamW     = idx_w(CamN),
  localparam int unsigned FuncIdxW = idx_w(NumFunc)
) (
  input  logic                                         clk,
  input  logic                                         rst_n,
  // header record in
  input  logic                                         hdr_valid,
  output logic                                         hdr_ready,
  input  ebt_rx_hdr_t                                  hdr,
  // classification out
  output logic                                         cls_valid,
  input  logic                                         cls_ready,
  output ebt_rx_cls_t                                  cls,
  // filter state (command engine)
  input  logic               [    Sets-1:0][ Ways-1:0] set_valid,
  input  ebt_filt_entry_t    [    CamN-1:0]            cam_entry,
  input  logic               [    CamN-1:0]            cam_valid,
  input  logic                                         set_wr_en,
  input  logic               [    SetW-1:0]            set_wr_addr,
  input  ebt_filt_entry_t    [    Ways-1:0]            set_wr_data,
  // function settings
  input  logic               [ NumFunc-1:0]            func_en,       // FN_CFG.enable
  input  logic               [ NumFunc-1:0]            flr_active,    // in function-level reset
  input  logic               [ NumFunc-1:0]            rss_en,
  input  logic               [ NumFunc-1:0]            rss_bank,      // active copy
  input  logic               [ NumFunc-1:0][QID_W-1:0] defq,          // function-relative
  input  logic               [ NumFunc-1:0][QID_W-1:0] rxq_base,
  input  logic               [ NumFunc-1:0][  QID_W:0] rxq_count,
  input  logic                                         miss_to_pf,    // RX_MISS
  // filter miss of a frame (one pulse per frame)
  output logic                                         miss_pulse,
  // exact-match lookup (p3, from registers) and its result (p5, rxem's registers)
  output logic                                         em_lk_valid,
  output ebt_em_key_t                                  em_lk_key,
  input  logic                                         em_res_valid,
  input  logic                                         em_res_hit,
  input  ebt_em_act_t                                  em_res_act,
  // RSS hash unit: p2 registers out, hash and indirection words of both copies in p5
  output logic                                         hash_valid,
  output logic               [        63:0]            hash_map,
  output logic               [RSS_IN_W-1:0]            hash_in,
  input  logic               [        31:0]            hash_p5,
  input  ebt_rss_ind_words_t                           hash_ind_p5
);

  localparam int unsigned OutDepth = 16;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);

  if (Sets * Ways != Cfg.filt_hashed) begin : g_bad_sets
    $error("ebt_rxclass_lookup: filt_hashed must be a multiple of filt_ways");
  end
  if ((1 << $clog2(Cfg.rss_table)) != Cfg.rss_table) begin : g_bad_ind
    $error("ebt_rxclass_lookup: rss_table must be a power of two");
  end
  if (Cfg.rss_table > 128) begin : g_bad_ind_size
    $error("ebt_rxclass_lookup: RSS_IND holds at most 128 entries");
  end

  typedef enum logic [1:0] {
    DEC_DROP      = 2'd0,  // no enabled destination (FN_CFG.enable)
    DEC_SINGLE    = 2'd1,  // unicast to one function: RSS or its default queue
    DEC_REPLICATE = 2'd2,  // broadcast, multicast or several functions
    DEC_MISS      = 2'd3   // filter miss, PF's default queue
  } dec_e;

  // ---------------------------------------------------------------------------------------
  // Acceptance and output FIFO room
  // ---------------------------------------------------------------------------------------
  logic               hdr_accept;
  logic [OutCntW-1:0] out_count;
  logic [OutCntW-1:0] inflight;
  logic               p6_valid;

  assign hdr_ready  = (OutCntW'(inflight + out_count) < OutCntW'(OutDepth));
  assign hdr_accept = hdr_valid && hdr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= '0;
    end else if (hdr_accept && !p6_valid) begin
      inflight <= inflight + 1'b1;
    end else if (!hdr_accept && p6_valid) begin
      inflight <= inflight - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // p0: registered header; set read, CAM compare, Toeplitz input
  // ---------------------------------------------------------------------------------------
  logic        p0_valid;
  ebt_rx_hdr_t p0_hdr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p0_valid <= 1'b0;
    end else begin
      p0_valid <= hdr_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_accept) begin
      p0_hdr <= hdr;
    end
  end

  logic           [     SetW-1:0] p0_set;
  logic           [VLAN_ID_W-1:0] p0_vid;
  logic           [     CamN-1:0] p0_cam_hit;
  logic           [     CamN-1:0] p0_cam_spec;
  logic                           p0_cam_spec_found;
  logic           [     CamW-1:0] p0_cam_spec_idx;
  logic                           p0_cam_any_found;
  logic           [     CamW-1:0] p0_cam_any_idx;
  logic           [ RSS_IN_W-1:0] p0_rss_in;
  ebt_hash_type_e                 p0_htype;
  logic                           p0_l4;

  assign p0_set = SetW'(set_hash(p0_hdr.dmac, SetW));
  assign p0_vid = p0_hdr.vlan_tci[VLAN_ID_W-1:0];

  always_comb begin
    for (int unsigned e = 0; e < CamN; e++) begin
      p0_cam_hit[e]  = cam_valid[e] && entry_match(cam_entry[e], p0_hdr.dmac, p0_hdr.vlan, p0_vid);
      p0_cam_spec[e] = cam_entry[e].vlan_match;
    end
  end

  // The CAM's first VLAN-specific hit and first VLAN-agnostic hit, with their function maps,
  // are taken in p0 together with the hit bits: every part of the filter a frame uses (set
  // RAM, set valid bits, CAM) is sampled at the same edge, so a command's write is seen
  // whole or not at all.
  ebt_prio_enc #(
    .N(CamN)
  ) u_cam_spec_enc (
    .req  (p0_cam_hit & p0_cam_spec),
    .found(p0_cam_spec_found),
    .idx  (p0_cam_spec_idx)
  );
  ebt_prio_enc #(
    .N(CamN)
  ) u_cam_any_enc (
    .req  (p0_cam_hit & ~p0_cam_spec),
    .found(p0_cam_any_found),
    .idx  (p0_cam_any_idx)
  );

  // Hash input: source address, destination address, source port, destination port.
  assign p0_l4 = !p0_hdr.fragment && ((p0_hdr.l4_type == L4_TCP) || (p0_hdr.l4_type == L4_UDP));

  always_comb begin
    p0_rss_in = '0;
    p0_htype  = HASH_NONE;
    if (p0_hdr.l3_type == L3_IPV4) begin
      p0_rss_in[RSS_IN_W-1-:64] = {p0_hdr.src_ip[31:0], p0_hdr.dst_ip[31:0]};
      if (p0_l4) begin
        p0_rss_in[RSS_IN_W-65-:32] = {p0_hdr.src_port, p0_hdr.dst_port};
      end
      p0_htype = !p0_l4 ? HASH_IPV4 : ((p0_hdr.l4_type == L4_TCP) ? HASH_IPV4_TCP : HASH_IPV4_UDP);
    end else if (p0_hdr.l3_type == L3_IPV6) begin
      p0_rss_in[RSS_IN_W-1-:256] = {p0_hdr.src_ip, p0_hdr.dst_ip};
      if (p0_l4) begin
        p0_rss_in[31:0] = {p0_hdr.src_port, p0_hdr.dst_port};
      end
      p0_htype = !p0_l4 ? HASH_IPV6 : ((p0_hdr.l4_type == L4_TCP) ? HASH_IPV6_TCP : HASH_IPV6_UDP);
    end
  end

  ebt_filt_entry_t [Ways-1:0] p1_set_data;

  ebt_ram_1r1w #(
    .Width(Ways * FILT_ENTRY_W),
    .Depth(Sets)
  ) u_set_ram (
    .clk    (clk),
    .wr_en  (set_wr_en),
    .wr_addr(set_wr_addr),
    .wr_data(set_wr_data),
    .rd_en  (p0_valid),
    .rd_addr(p0_set),
    .rd_data(p1_set_data)
  );

  logic                           p1_valid;
  logic           [    MAC_W-1:0] p1_dmac;
  logic                           p1_vlan;
  logic           [VLAN_ID_W-1:0] p1_vid;
  logic           [     Ways-1:0] p1_way_valid;
  logic                           p1_cam_spec_found;
  logic           [         63:0] p1_cam_spec_map;
  logic                           p1_cam_any_found;
  logic           [         63:0] p1_cam_any_map;
  logic           [ RSS_IN_W-1:0] p1_rss_in;
  ebt_hash_type_e                 p1_htype;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= p0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p0_valid) begin
      p1_dmac           <= p0_hdr.dmac;
      p1_vlan           <= p0_hdr.vlan;
      p1_vid            <= p0_vid;
      p1_way_valid      <= set_valid[p0_set];
      p1_cam_spec_found <= p0_cam_spec_found;
      p1_cam_spec_map   <= cam_entry[p0_cam_spec_idx].func_map;
      p1_cam_any_found  <= p0_cam_any_found;
      p1_cam_any_map    <= cam_entry[p0_cam_any_idx].func_map;
      p1_rss_in         <= p0_rss_in;
      p1_htype          <= p0_htype;
    end
  end

  // ---------------------------------------------------------------------------------------
  // p1: way compare; precedence: VLAN-specific ways, VLAN-specific CAM slots, then the
  //     VLAN-agnostic ways and CAM slots, each in index order (the CAM's first hit of each
  //     kind was chosen in p0)
  // ---------------------------------------------------------------------------------------
  localparam int unsigned NumCand = 2 * Ways + 2;

  logic [          Ways-1:0] p1_way_hit;
  logic [          Ways-1:0] p1_way_spec;
  logic [       NumCand-1:0] p1_cand;
  logic [              63:0] p1_cand_map [NumCand];
  logic                      p1_hit;
  logic [idx_w(NumCand)-1:0] p1_sel;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      p1_way_hit[w]  = p1_way_valid[w] && entry_match(p1_set_data[w], p1_dmac, p1_vlan, p1_vid);
      p1_way_spec[w] = p1_set_data[w].vlan_match;
    end
  end

  assign p1_cand = {
    p1_cam_any_found, p1_way_hit & ~p1_way_spec, p1_cam_spec_found, p1_way_hit & p1_way_spec
  };

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      p1_cand_map[w]        = p1_set_data[w].func_map;
      p1_cand_map[Ways+1+w] = p1_set_data[w].func_map;
    end
    p1_cand_map[Ways]     = p1_cam_spec_map;
    p1_cand_map[2*Ways+1] = p1_cam_any_map;
  end

  ebt_prio_enc #(
    .N(NumCand)
  ) u_hit_enc (
    .req  (p1_cand),
    .found(p1_hit),
    .idx  (p1_sel)
  );

  logic                          p2_valid;
  logic                          p2_hit;
  logic           [        63:0] p2_map;
  logic                          p2_group;  // I/G bit: broadcast or multicast
  logic           [RSS_IN_W-1:0] p2_rss_in;
  ebt_hash_type_e                p2_htype;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= p1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_valid) begin
      p2_hit    <= p1_hit;
      p2_map    <= p1_hit ? p1_cand_map[p1_sel] : 64'h0;
      p2_group  <= p1_dmac[40];
      p2_rss_in <= p1_rss_in;
      p2_htype  <= p1_htype;
    end
  end

  // ---------------------------------------------------------------------------------------
  // p2: enabled destinations, decision, key read
  // ---------------------------------------------------------------------------------------
  // A function in its function-level reset stays in the map: its frame or replica reaches
  // rxbuf, which refuses it at admission as a drop of the function and queue (FUNC_OFF).
  logic [      63:0] p2_map_en;
  logic              p2_any;
  logic [       5:0] p2_first;
  logic              p2_single;
  dec_e              p2_dec;
  logic [FUNC_W-1:0] p2_func;
  logic              p2_fn_rst;  // a destination is in reset (a single one: that function)

  assign p2_map_en = p2_map & 64'(func_en);
  assign p2_fn_rst = |(p2_map_en & 64'(flr_active));

  ebt_prio_enc #(
    .N(64)
  ) u_func_enc (
    .req  (p2_map_en),
    .found(p2_any),
    .idx  (p2_first)
  );

  assign p2_single = p2_any && (p2_map_en == (64'd1 << p2_first));

  always_comb begin
    if (!p2_hit) begin
      p2_dec = DEC_MISS;
    end else if (!p2_any) begin
      p2_dec = DEC_DROP;
    end else if (p2_single && !p2_group) begin
      p2_dec = DEC_SINGLE;
    end else begin
      p2_dec = DEC_REPLICATE;
    end
  end

  assign p2_func    = (p2_dec == DEC_SINGLE) ? p2_first : '0;
  assign miss_pulse = p2_valid && !p2_hit;

  // The function's active copy and RSS enable are taken here, once: the hash unit takes the
  // same copy from the same active-copy bits in this cycle for the key read and the
  // indirection read of p4, so a frame uses one copy wholly. For a single destination the
  // enabled map has one bit, so an AND-OR over it selects that function's bits without
  // waiting for the priority encoder; other decisions do not use them.
  logic p2_bank;
  logic p2_rss_en;

  assign p2_bank    = |(p2_map_en & 64'(rss_bank));
  assign p2_rss_en  = |(p2_map_en & 64'(rss_en));

  // The hash unit reads the key of the frame's function and copy from p2's registers.
  assign hash_valid = p2_valid;
  assign hash_map   = p2_map;
  assign hash_in    = p2_rss_in;

  // Exact-match key from the Toeplitz input: the addresses, and the ports exactly when the
  // frame is hashed with them (TCP or UDP, not a fragment), which is the key's l4_type. Key
  // and lookup valid are registered at the end of p2, so that they leave for rxem from
  // registers in p3. A function in reset is not looked up: an entry's drop would make its
  // frame a port no-destination drop instead of the function's refusal at admission.
  // flr_active is sampled in p2 with the enables.
  ebt_em_key_t p2_em_key;
  logic        p2_em_valid;
  logic        p3_em_valid;
  ebt_em_key_t p3_em_key;

  always_comb begin
    p2_em_key      = '0;
    p2_em_key.func = EM_FUNC_W'(p2_func);
    case (p2_htype)
      HASH_IPV4, HASH_IPV4_TCP, HASH_IPV4_UDP: begin
        p2_em_key.l3_type  = 2'd1;
        p2_em_key.src_ip   = IP_ADDR_W'(p2_rss_in[RSS_IN_W-1-:32]);
        p2_em_key.dst_ip   = IP_ADDR_W'(p2_rss_in[RSS_IN_W-33-:32]);
        p2_em_key.src_port = p2_rss_in[RSS_IN_W-65-:16];
        p2_em_key.dst_port = p2_rss_in[RSS_IN_W-81-:16];
      end
      HASH_IPV6, HASH_IPV6_TCP, HASH_IPV6_UDP: begin
        p2_em_key.l3_type  = 2'd2;
        p2_em_key.src_ip   = p2_rss_in[RSS_IN_W-1-:IP_ADDR_W];
        p2_em_key.dst_ip   = p2_rss_in[RSS_IN_W-IP_ADDR_W-1-:IP_ADDR_W];
        p2_em_key.src_port = p2_rss_in[31:16];
        p2_em_key.dst_port = p2_rss_in[15:0];
      end
      default: ;
    endcase
    if ((p2_htype == HASH_IPV4_TCP) || (p2_htype == HASH_IPV6_TCP)) begin
      p2_em_key.l4_type = 4'(L4_TCP);
    end else if ((p2_htype == HASH_IPV4_UDP) || (p2_htype == HASH_IPV6_UDP)) begin
      p2_em_key.l4_type = 4'(L4_UDP);
    end
  end

  assign p2_em_valid = p2_valid && (p2_dec == DEC_SINGLE) && (p2_htype != HASH_NONE) && !p2_fn_rst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_em_valid <= 1'b0;
    end else begin
      p3_em_valid <= p2_em_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_em_valid) begin
      p3_em_key <= p2_em_key;
    end
  end

  assign em_lk_valid = p3_em_valid;
  assign em_lk_key   = p3_em_key;

  logic                        p3_valid;
  dec_e                        p3_dec;
  logic                        p3_bank;
  logic                        p3_rss_en;
  logic           [FUNC_W-1:0] p3_func;
  logic           [      63:0] p3_map;
  ebt_hash_type_e              p3_htype;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid <= 1'b0;
    end else begin
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid) begin
      p3_dec    <= p2_dec;
      p3_bank   <= p2_bank;
      p3_rss_en <= p2_rss_en;
      p3_func   <= p2_func;
      p3_map    <= p2_map_en;
      p3_htype  <= p2_htype;
    end
  end

  // ---------------------------------------------------------------------------------------
  // p3 and p4: the hash unit computes the hash and reads the indirection words
  // ---------------------------------------------------------------------------------------
  logic                        p4_valid;
  dec_e                        p4_dec;
  logic                        p4_bank;
  logic                        p4_rss_en;
  logic           [FUNC_W-1:0] p4_func;
  logic           [      63:0] p4_map;
  ebt_hash_type_e              p4_htype;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_valid <= 1'b0;
    end else begin
      p4_valid <= p3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p3_valid) begin
      p4_dec    <= p3_dec;
      p4_bank   <= p3_bank;
      p4_rss_en <= p3_rss_en;
      p4_func   <= p3_func;
      p4_map    <= p3_map;
      p4_htype  <= p3_htype;
    end
  end

  logic           [2*RSS_IND_E_W-1:0] p5_ind_word;
  logic           [             31:0] p5_hash;

  logic                               p5_valid;
  dec_e                               p5_dec;
  logic                               p5_bank;
  logic                               p5_rss_en;
  logic           [       FUNC_W-1:0] p5_func;
  logic           [             63:0] p5_map;
  ebt_hash_type_e                     p5_htype;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p5_valid <= 1'b0;
    end else begin
      p5_valid <= p4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p4_valid) begin
      p5_dec    <= p4_dec;
      p5_bank   <= p4_bank;
      p5_rss_en <= p4_rss_en;
      p5_func   <= p4_func;
      p5_map    <= p4_map;
      p5_htype  <= p4_htype;
    end
  end

  // The hash unit's results of this frame: its hash register and the indirection word of
  // the frame's copy.
  assign p5_hash     = hash_p5;
  assign p5_ind_word = hash_ind_p5[p5_bank];

  // ---------------------------------------------------------------------------------------
  // p5: queue: RSS entry or default queue, range-checked against the function's queues
  // ---------------------------------------------------------------------------------------
  logic        [FuncIdxW-1:0] p5_fidx;
  logic                       p5_rss;
  logic        [   QID_W-1:0] p5_entry;
  logic        [   QID_W-1:0] p5_defq;
  logic        [     QID_W:0] p5_count;
  logic                       p5_entry_ok;
  logic                       p5_defq_ok;
  logic        [   QID_W-1:0] p5_rel;
  ebt_rx_cls_t                p5_cls;

  assign p5_fidx = FuncIdxW'(p5_func);
  assign p5_rss = (p5_dec == DEC_SINGLE) && p5_rss_en && (p5_htype != HASH_NONE);
  assign p5_entry    = p5_hash[0] ? p5_ind_word[2*RSS_IND_E_W-1:RSS_IND_E_W]
                                  : p5_ind_word[RSS_IND_E_W-1:0];
  assign p5_defq = defq[p5_fidx];
  assign p5_count = rxq_count[p5_fidx];
  assign p5_entry_ok = ({1'b0, p5_entry} < p5_count);
  assign p5_defq_ok = ({1'b0, p5_defq} < p5_count);
  // Exact-match action of a single-destination frame (the lookup of two cycles ago).
  logic p5_em;
  logic p5_em_q;
  logic p5_em_mark;
  logic p5_em_drop;
  logic p5_em_q_ok;
  logic p5_q_ok;

  assign p5_em = (p5_dec == DEC_SINGLE) && em_res_valid && em_res_hit;
  assign p5_em_q    = p5_em && ((em_res_act.act_type == EM_ACT_QUEUE) ||
                                (em_res_act.act_type == EM_ACT_QUEUE_MARK));
  assign p5_em_mark = p5_em && ((em_res_act.act_type == EM_ACT_MARK) ||
                                (em_res_act.act_type == EM_ACT_QUEUE_MARK));
  assign p5_em_drop = p5_em && (em_res_act.act_type == EM_ACT_DROP);
  assign p5_em_q_ok = ({1'b0, em_res_act.rel_queue} < p5_count);

  // An entry's queue out of range falls back to RX_DEFQ, as an RSS entry does.
  always_comb begin
    if (p5_em_q) begin
      p5_rel  = p5_em_q_ok ? em_res_act.rel_queue : p5_defq;
      p5_q_ok = p5_em_q_ok || p5_defq_ok;
    end else begin
      p5_rel  = (p5_rss && p5_entry_ok) ? p5_entry : p5_defq;
      p5_q_ok = (p5_rss && p5_entry_ok) || p5_defq_ok;
    end
  end

  always_comb begin
    p5_cls = '0;
    case (p5_dec)
      DEC_SINGLE, DEC_MISS: begin
        p5_cls.drop = ((p5_dec == DEC_MISS) && !miss_to_pf) || !p5_q_ok || p5_em_drop;
        p5_cls.func = p5_func;
        p5_cls.qid  = rxq_base[p5_fidx] + p5_rel;
        if (p5_em_mark) begin
          p5_cls.rss_hash  = em_res_act.mark;
          p5_cls.hash_type = HASH_MARK;
        end else if (p5_rss) begin
          p5_cls.rss_hash  = p5_hash;
          p5_cls.hash_type = p5_htype;
        end
        p5_cls.em_hit = p5_em && !p5_em_drop;
      end
      DEC_REPLICATE: begin
        p5_cls.replicate = 1'b1;
        p5_cls.func_map  = p5_map;
      end
      DEC_DROP: begin
        p5_cls.drop = 1'b1;
      end
      default: begin
        p5_cls.drop = 1'b1;
      end
    endcase
  end

  ebt_rx_cls_t p6_cls;
  logic        out_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p6_valid <= 1'b0;
    end else begin
      p6_valid <= p5_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p5_valid) begin
      p6_cls <= p5_cls;
    end
  end

  ebt_fifo #(
    .Width   ($bits(ebt_rx_cls_t)),
    .Depth   (OutDepth),
    .RamBased(1'b0)
  ) u_out_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (p6_valid),
    .in_ready  (out_in_ready),
    .in_data   (p6_cls),
    .out_valid (cls_valid),
    .out_ready (cls_ready),
    .out_data  (cls),
    .fifo_count(out_count)
  );

  // Room is reserved at acceptance (asserted in ebt_rxclass_chk).
  logic unused_ready;
  assign unused_ready = out_in_ready;

  // The source MAC is not classified on.
  logic unused_fields;
  assign unused_fields = ^p0_hdr.smac;

endmodule
