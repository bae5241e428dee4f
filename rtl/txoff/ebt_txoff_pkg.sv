// ebt_txoff_pkg: widths, encodings and per-frame records of the transmit offload pipeline.
// Function: records passed between the stages of ebt_txoff (window capture, parse, window
//           checksum scan, finalize, TX buffer). Fields have the widths of the largest
//           configuration; a smaller configuration leaves upper bits zero.
// Latency:  none (package).
// Handshakes: none (package).
package ebt_txoff_pkg;

  import ebt_pkg::*;

  localparam int unsigned TXOFF_MAX_FRAMES = 8;  // frames between window capture and commit
  localparam int unsigned TXOFF_ROW_BEATS = 4;  // beats in one TX buffer row
  localparam int unsigned TXOFF_RING_W = 5;  // header ring index, up to 32 beats
  localparam int unsigned TXOFF_NW_W = 6;  // window beats of a frame, up to 32
  localparam int unsigned TXOFF_OFS_W = 9;  // byte offset in the header window
  localparam int unsigned TXOFF_LEN_W = 16;  // frame length, saturating
  localparam int unsigned TXOFF_IPEND_W = 17;  // end of the IP datagram in the frame
  localparam int unsigned TXOFF_ROW_W = 10;  // TX buffer row pointer with wrap bit
  localparam int unsigned TXOFF_NROW_W = 6;  // rows of one frame, up to 32
  localparam int unsigned TXOFF_CUR_W = 13;  // header offsets before the window check
  // Entries of the per-frame record FIFOs kept in RAM (ebt_fifo RamBased): the rows of the
  // smallest register-file macro; at most TXOFF_MAX_FRAMES of them are ever used.
  localparam int unsigned TXOFF_REC_DEPTH = 32;

  // EtherTypes and IP protocol numbers.
  localparam logic [15:0] ETH_TYPE_VLAN = 16'h8100;  // 802.1Q customer tag
  localparam logic [15:0] ETH_TYPE_QINQ = 16'h88A8;  // 802.1ad service tag
  localparam logic [15:0] ETH_TYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETH_TYPE_IPV6 = 16'h86DD;
  localparam logic [7:0] IP_PROTO_HOPOPT = 8'd0;
  localparam logic [7:0] IP_PROTO_TCP = 8'd6;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam logic [7:0] IP_PROTO_ROUTING = 8'd43;
  localparam logic [7:0] IP_PROTO_FRAGMENT = 8'd44;
  localparam logic [7:0] IP_PROTO_DSTOPTS = 8'd60;
  localparam int unsigned IPV6_EXT_MAX = 4;  // extension headers walked
  localparam int unsigned IPV6_HDR_BYTES = 40;  // the fixed IPv6 header
  localparam int unsigned IPV6_DST_OFS = 24;  // destination address in the IPv6 header
  localparam int unsigned IPV6_ADDR_BYTES = 16;  // an IPv6 address
  localparam int unsigned RH_TYPE_OFS = 2;  // routing type, then segments left, in a routing header
  localparam int unsigned RH_ADDR_OFS = 8;  // a routing header's first address (type 2 and 4)
  localparam logic [7:0] RH_MIP6_HEL = 8'd2;  // Hdr Ext Len of a type 2 header: one address
  // Routing types whose final destination the L4 offload takes (at routing header + 8).
  localparam logic [7:0] RH_TYPE_MIP6 = 8'd2;  // Mobile IPv6 type 2: its one address
  localparam logic [7:0] RH_TYPE_SRH = 8'd4;  // Segment Routing Header: Segment List[0]
  localparam logic [1:0] TXOFF_TUN_VXLAN = 2'd1;  // ebt_tun_type_e values as in the meta
  localparam logic [1:0] TXOFF_TUN_GENEVE = 2'd2;

  // TCP flags rewritten per segment of a large send.
  localparam logic [7:0] TCP_FLAG_FIN = 8'h01;
  localparam logic [7:0] TCP_FLAG_PSH = 8'h08;
  localparam logic [7:0] TCP_FLAG_CWR = 8'h80;

  // Segment of a large send, from its meta (every field zero for a packet).
  typedef struct packed {
    logic                   seg;      // job is one segment of a large send
    logic                   first;    // first segment: its data carries the header
    logic                   last;     // last segment of the send
    logic [TSO_CTX_W-1:0]   ctx;      // segmentation context of the port
    logic [SEG_IDX_W-1:0]   idx;      // k: IPv4 identification + k
    logic [PKT_LEN_W-1:0]   off;      // payload offset: sequence number + off
    logic [TXOFF_OFS_W-1:0] hdr_end;  // header bytes as sent: hdr_len, + 4 with vlan_ins
    logic [TXOFF_LEN_W-1:0] len;      // segment frame bytes as sent
  } txoff_seg_t;

  // Job fields of a frame, from its meta.
  typedef struct packed {
    logic [QID_W-1:0]      qid;
    logic [FUNC_W-1:0]     func;
    logic [EPOCH_W-1:0]    epoch;
    logic [JOB_SEQ_W-1:0]  seq;         // job number (a first segment's names its send)
    logic [RING_IDX_W-1:0] first_idx;
    logic [DESC_CNT_W-1:0] desc_count;
    logic                  ip_csum;
    logic                  l4_csum;
    logic [1:0]            tun;         // tunnel type of the request (ebt_tun_type_e, 3)
    logic                  iip_csum;    // inner IPv4 header checksum requested
    logic                  il4_csum;    // inner TCP/UDP checksum requested
    logic                  vlan_ins;
    logic                  runt;        // VLAN insertion into a packet under 14 bytes
    logic                  silent;      // drop without completion: segment of a forgotten send
    logic                  tso_bad;     // large send refused by txdma: complete as TSO_BAD
    logic                  sav_deny;    // source MAC or VLAN not allowed (first beat)
    logic                  seg_end;     // end of a failed large send: complete it, no data
    txoff_seg_t            seg;
  } txoff_job_t;

  // Header window of a frame, complete (capture -> parse).
  typedef struct packed {
    logic [TXOFF_RING_W-1:0] base;       // ring beat holding frame byte 0
    logic [TXOFF_NW_W-1:0]   nw;         // window beats held in the ring
    logic [TXOFF_OFS_W-1:0]  win_bytes;  // frame bytes inside the window
    logic                    req_ip;     // IPv4 header checksum requested
    logic                    req_l4;     // TCP/UDP checksum requested
    logic [1:0]              tun;        // tunnel type of the request (0: plain frame)
    logic                    req_iip;    // inner IPv4 header checksum requested
    logic                    req_il4;    // inner TCP/UDP checksum requested
    logic                    runt;       // VLAN insertion into a packet under 14 bytes
    txoff_seg_t              seg;
  } txoff_win_t;

  // Parse state of a frame, carried with each window beat through the parse stages: the
  // fields extracted from this beat and the earlier ones (a field of a later beat holds
  // an older value until its beat passes). Fields that only the decision reads travel in
  // the parser's record queues instead (IPv4 IHL, total length, identification; the TCP
  // and UDP words).
  typedef struct packed {
    logic                     v4;        // EtherType IPv4 and version 4 (window not checked)
    logic                     v6;        // EtherType IPv6 and version 6 (window not checked)
    logic [TXOFF_OFS_W-1:0]   l3;        // L3 offset: 14, 18 or 22
    logic [TXOFF_OFS_W-1:0]   hdr_end;   // end of the IPv4 header: l3 + 4 IHL
    logic                     frag;      // IPv4 fragment or IPv6 fragment header
    logic [TXOFF_IPEND_W-1:0] ip_end;    // end of the IP datagram
    logic [7:0]               nh;        // next header (IPv4 protocol)
    logic [TXOFF_CUR_W-1:0]   cur;       // offset of the header nh describes
    logic [2:0]               nwalk;     // IPv6 extension headers walked
    logic [TXOFF_CUR_W-1:0]   ext_need;  // window bytes the walked extension headers need
    // Routing header with segments left != 0: the pseudo-header's destination is the final
    // one, the 16 bytes at rh_dst (type 2 or type 4), or the offload cannot build it.
    logic                     rh_fin;    // the final destination is at rh_dst
    logic                     rh_bad;    // another routing type, too short, or a second one
    logic [TXOFF_CUR_W-1:0]   rh_dst;    // routing header + 8
    // Tunnel (a frame whose request names a tunnel): the header at T = outer L4 + 8.
    logic                     tn;        // tunnel header word seen in this frame (E valid)
    logic                     tn_vx;     // T + 0: VXLAN flags with the I flag
    logic                     tn_gn;     // T + 0, T + 2: GENEVE version 0, Protocol Type 6558
    logic [TXOFF_CUR_W-1:0]   e;         // inner Ethernet offset
    // Inner headers (valid with tn; fields of later beats hold older values).
    logic                     iv4;       // inner EtherType IPv4 and version 4
    logic                     iv6;       // inner EtherType IPv6 and version 6
    logic [TXOFF_CUR_W-1:0]   il3;       // inner L3 offset I: E + 14 or E + 18
    logic                     ihdr_ok;   // inner IHL >= 5, total length >= 4 IHL
    logic [TXOFF_CUR_W-1:0]   ihdr_end;  // I + 4 IHL
    logic                     ifrag;     // inner IPv4 fragment
    logic [7:0]               inh;       // inner protocol (IPv6 next header)
    logic [TXOFF_CUR_W-1:0]   icur;      // inner L4 offset
    logic [TXOFF_IPEND_W-1:0] iip_end;   // end of the inner IP datagram
    logic [15:0]              icsum_w;   // inner IPv4 header checksum field as written
  } txoff_pst_t;

  // Parse result of a frame (parse -> window sums -> finalize).
  typedef struct packed {
    logic [TXOFF_RING_W-1:0]  base;        // ring beat holding frame byte 0
    logic [TXOFF_NW_W-1:0]    nw;          // window beats held in the ring
    logic                     malformed;   // a requested offload does not apply
    logic                     ip_en;       // insert the IPv4 header checksum
    logic                     l4_en;       // insert the TCP/UDP checksum
    logic                     udp;         // L4 is UDP (zero result sent as FFFF)
    logic                     seg_tcp;     // segment over TCP: sequence number and flags
    logic [TXOFF_OFS_W-1:0]   l3_ofs;
    logic [TXOFF_OFS_W-1:0]   l4_ofs;
    logic [TXOFF_IPEND_W-1:0] ip_end;      // end of the IP datagram
    // Sum added to the window's L4 sum: the pseudo-header protocol and L4 length, and for a
    // segment its own sequence number and flags (the window sum leaves the template's out).
    logic [15:0]              l4_fix;
    // Large send: the header check of a first segment, and the fields every segment
    // rewrites (the template's values and the segment's).
    logic                     tso_bad;     // not TCP over IPv4/IPv6 ending at hdr_end
    logic                     ipv6;
    logic [15:0]              ip_len_new;  // IPv4 total length or IPv6 payload length
    logic [15:0]              ip_id_new;   // IPv4 identification + k
    logic [31:0]              seq_new;     // TCP sequence number + payload offset
    logic [7:0]               flags_new;   // TCP flags: FIN, PSH last only, CWR first only
    logic [15:0]              ip_m_old;    // template's total length + identification
    logic [15:0]              ip_m_new;    // segment's total length + identification
    // Tunneled packet: inner checksums, and the outer UDP checksum from both layers.
    logic                     tun;         // tunnel request parsed: outer l4 sum as tunnel
    logic                     ozero;       // write 0000 into the outer UDP checksum field
    logic                     iip_en;      // insert the inner IPv4 header checksum
    logic                     il4_en;      // insert the inner TCP/UDP checksum
    logic                     il4_udp;     // inner L4 is UDP (zero result sent as FFFF)
    logic [TXOFF_OFS_W-1:0]   iip_pos;     // inner IPv4 header checksum field
    logic [TXOFF_OFS_W-1:0]   il4_pos;     // inner TCP/UDP checksum field
    logic [15:0]              il4_fix;     // inner pseudo-header protocol and L4 length
    // The outer window sum leaves the inner checksum fields out; the finalize stage adds
    // the inserted value, or the field as written where these flags say it was left out.
    logic                     iip_excl;
    logic                     il4_excl;
    logic [15:0]              iip_orig;
    logic [15:0]              il4_orig;
  } txoff_prs_t;

  // Fields of a frame's window that only the parser's decision reads, in its record queues
  // (ebt_txoff_recq): the IPv4 words of the fixed stage and the TCP/UDP words of the L4
  // stage, as of the window's last beat.
  typedef struct packed {
    logic [3:0]  ihl;  // IPv4 header length in words
    logic [15:0] tl;   // IPv4 total length
    logic [15:0] id;   // IPv4 identification
  } txoff_l3q_t;

  typedef struct packed {
    logic [15:0] w4;     // UDP length; TCP sequence number high word
    logic [15:0] w6;     // TCP sequence number low word
    logic [3:0]  doff;   // TCP data offset
    logic [7:0]  flags;  // TCP flags
  } txoff_l4q_t;

  // Decision of a frame (parse -> window sums -> finalize): the fields of txoff_prs_t known
  // at the window's last beat, as the decision stage takes them. It waits in a FIFO from the
  // decision to the finalize stage.
  typedef struct packed {
    logic                     tso_bad;
    logic [7:0]               flags_new;
    logic [15:0]              ip_m_old;
    logic [TXOFF_RING_W-1:0]  base;
    logic [TXOFF_NW_W-1:0]    nw;
    logic                     malformed;
    logic                     ip_en;
    logic                     l4_en;
    logic                     udp;
    logic [TXOFF_OFS_W-1:0]   l3_ofs;
    logic [TXOFF_OFS_W-1:0]   l4_ofs;
    logic [TXOFF_IPEND_W-1:0] ip_end;
    logic                     ipv6;
    logic                     tun;
    logic                     ozero;
    logic                     iip_en;
    logic                     il4_en;
    logic                     il4_udp;
    logic [TXOFF_OFS_W-1:0]   iip_pos;
    logic [TXOFF_OFS_W-1:0]   il4_pos;
    logic                     iip_excl;
    logic                     il4_excl;
    logic [15:0]              iip_orig;
    logic [15:0]              il4_orig;
  } txoff_dec_t;

  // Sums of a frame that the parser computes after its decision (fix stages): they travel
  // to the engines' answer, where they join the sums.
  typedef struct packed {
    logic [15:0] l4_fix;      // as txoff_prs_t (added to the L4 sum at the answer)
    logic [15:0] il4_fix;     // as txoff_prs_t (added to the inner L4 sum at the answer)
    // IPv6 without a final destination in a routing header: the header's destination
    // (summed by the IPv4 header engine, which has no header to sum) is added to the L4 sum.
    logic        l4_hdr_dst;
  } txoff_pfix_t;

  // Rewritten fields of a segment that the segment stage computes (parse -> finalize), in
  // their own FIFO beside the decision's (values unused for a packet).
  typedef struct packed {
    logic [15:0] ip_len_new;  // as txoff_prs_t
    logic [15:0] ip_id_new;
    logic [31:0] seq_new;
    logic [15:0] ip_m_new;
  } txoff_sval_t;

  // Window sums of a frame (window sums -> finalize), in their own FIFO beside the
  // decision's.
  typedef struct packed {
    logic [15:0] ip_sum;   // IPv4 header, checksum field excluded
    logic [15:0] l4_sum;   // addresses and L4 bytes in the window, rewritten fields excluded
    logic [15:0] iip_sum;  // inner IPv4 header, checksum field excluded
    logic [15:0] il4_sum;  // inner addresses and L4 bytes in the window, field excluded
  } txoff_wsum_t;

  // Window result of a frame as the finalize stage takes it: decision and sums joined.
  typedef struct packed {
    txoff_prs_t  prs;
    logic [15:0] ip_sum;
    logic [15:0] l4_sum;
    logic [15:0] iip_sum;
    logic [15:0] il4_sum;
  } txoff_wres_t;

  // An IPv6 extension header that the parser walks.
  function automatic logic is_ext(logic [7:0] nh);
    return (nh == IP_PROTO_HOPOPT) || (nh == IP_PROTO_ROUTING) || (nh == IP_PROTO_DSTOPTS)
        || (nh == IP_PROTO_FRAGMENT);
  endfunction

  // The decision's fields of a parse result (the later stages' fields are not read).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic txoff_dec_t prs_dec(txoff_prs_t p);
    /* verilator lint_on UNUSEDSIGNAL */
    txoff_dec_t d;
    d.tso_bad   = p.tso_bad;
    d.flags_new = p.flags_new;
    d.ip_m_old  = p.ip_m_old;
    d.base      = p.base;
    d.nw        = p.nw;
    d.malformed = p.malformed;
    d.ip_en     = p.ip_en;
    d.l4_en     = p.l4_en;
    d.udp       = p.udp;
    d.l3_ofs    = p.l3_ofs;
    d.l4_ofs    = p.l4_ofs;
    d.ip_end    = p.ip_end;
    d.ipv6      = p.ipv6;
    d.tun       = p.tun;
    d.ozero     = p.ozero;
    d.iip_en    = p.iip_en;
    d.il4_en    = p.il4_en;
    d.il4_udp   = p.il4_udp;
    d.iip_pos   = p.iip_pos;
    d.il4_pos   = p.il4_pos;
    d.iip_excl  = p.iip_excl;
    d.il4_excl  = p.il4_excl;
    d.iip_orig  = p.iip_orig;
    d.il4_orig  = p.il4_orig;
    return d;
  endfunction

  // The window result of a frame from its decision, its segment values and its sums (the fix
  // sums are already in the L4 sums; seg_tcp, l4_fix and il4_fix are not used after the
  // sums).
  function automatic txoff_wres_t wres_join(txoff_dec_t d, txoff_sval_t v, txoff_wsum_t s);
    txoff_wres_t r;
    r                = '0;
    r.prs.base       = d.base;
    r.prs.nw         = d.nw;
    r.prs.malformed  = d.malformed;
    r.prs.ip_en      = d.ip_en;
    r.prs.l4_en      = d.l4_en;
    r.prs.udp        = d.udp;
    r.prs.l3_ofs     = d.l3_ofs;
    r.prs.l4_ofs     = d.l4_ofs;
    r.prs.ip_end     = d.ip_end;
    r.prs.ipv6       = d.ipv6;
    r.prs.tun        = d.tun;
    r.prs.ozero      = d.ozero;
    r.prs.iip_en     = d.iip_en;
    r.prs.il4_en     = d.il4_en;
    r.prs.il4_udp    = d.il4_udp;
    r.prs.iip_pos    = d.iip_pos;
    r.prs.il4_pos    = d.il4_pos;
    r.prs.iip_excl   = d.iip_excl;
    r.prs.il4_excl   = d.il4_excl;
    r.prs.iip_orig   = d.iip_orig;
    r.prs.il4_orig   = d.il4_orig;
    r.prs.tso_bad    = d.tso_bad;
    r.prs.flags_new  = d.flags_new;
    r.prs.ip_m_old   = d.ip_m_old;
    r.prs.ip_len_new = v.ip_len_new;
    r.prs.ip_id_new  = v.ip_id_new;
    r.prs.seq_new    = v.seq_new;
    r.prs.ip_m_new   = v.ip_m_new;
    r.ip_sum         = s.ip_sum;
    r.l4_sum         = s.l4_sum;
    r.iip_sum        = s.iip_sum;
    r.il4_sum        = s.il4_sum;
    return r;
  endfunction

  // End of a frame (capture -> finalize).
  typedef struct packed {
    txoff_job_t              job;
    logic [TXOFF_LEN_W-1:0]  len;        // bytes after VLAN insertion, saturating
    logic                    err;        // payload read error flagged on the last beat
    logic                    flush;      // job flushed after its meta: drop, no completion
    logic                    too_long;
    logic [TXOFF_ROW_W-1:0]  start_row;
    logic [TXOFF_NROW_W-1:0] rows;       // TX buffer rows the frame occupies
  } txoff_end_t;

  // Frame committed or dropped (finalize -> TX buffer reader), in frame order.
  typedef struct packed {
    logic                    drop;       // free the rows, send nothing
    logic [TXOFF_ROW_W-1:0]  start_row;
    logic [TXOFF_NROW_W-1:0] rows;
    logic [TXOFF_LEN_W-1:0]  len;
  } txoff_rd_t;

endpackage
