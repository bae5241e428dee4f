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
  // an older value until its beat passes).
  typedef struct packed {
    logic                     v4;        // EtherType IPv4 and version 4 (window not checked)
    logic                     v6;        // EtherType IPv6 and version 6 (window not checked)
    logic [TXOFF_OFS_W-1:0]   l3;        // L3 offset: 14, 18 or 22
    logic [3:0]               ihl;       // IPv4 header length in words
    logic [TXOFF_OFS_W-1:0]   hdr_end;   // end of the IPv4 header: l3 + 4 ihl
    logic [15:0]              tl;        // IPv4 total length
    logic [15:0]              id;        // IPv4 identification
    logic                     frag;      // IPv4 fragment or IPv6 fragment header
    logic [TXOFF_IPEND_W-1:0] ip_end;    // end of the IP datagram
    logic [7:0]               nh;        // next header (IPv4 protocol)
    logic [TXOFF_CUR_W-1:0]   cur;       // offset of the header nh describes
    logic [2:0]               nwalk;     // IPv6 extension headers walked
    logic [TXOFF_CUR_W-1:0]   ext_need;  // window bytes the walked extension headers need
    // Outer L4 words at the L4 offset + 4, + 6, + 12 (UDP length; TCP sequence, flags).
    logic [15:0]              o_w4;
    logic [15:0]              o_w6;
    logic [15:0]              o_w12;
    // Tunnel (a frame whose request names a tunnel): the header at T = outer L4 + 8.
    logic                     tn;        // tunnel header word seen in this frame (E valid)
    logic [15:0]              tn_w0;     // T + 0: VXLAN flags; GENEVE version and Opt Len
    logic [15:0]              tn_w2;     // T + 2: GENEVE Protocol Type
    logic [TXOFF_CUR_W-1:0]   e;         // inner Ethernet offset
    // Inner headers (valid with tn; fields of later beats hold older values).
    logic                     iv4;       // inner EtherType IPv4 and version 4
    logic                     iv6;       // inner EtherType IPv6 and version 6
    logic [TXOFF_CUR_W-1:0]   il3;       // inner L3 offset I: E + 14 or E + 18
    logic [3:0]               iihl;      // inner IPv4 header length in words
    logic [TXOFF_CUR_W-1:0]   ihdr_end;  // I + 4 IHL
    logic [15:0]              itl;       // inner IPv4 total length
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

  // Window checksum sums of a frame (window sums -> finalize).
  typedef struct packed {
    txoff_prs_t  prs;
    logic [15:0] ip_sum;   // IPv4 header, checksum field excluded
    logic [15:0] l4_sum;   // addresses and L4 bytes in the window, rewritten fields excluded
    logic [15:0] iip_sum;  // inner IPv4 header, checksum field excluded
    logic [15:0] il4_sum;  // inner addresses and L4 bytes in the window, field excluded
  } txoff_wres_t;

  // End of a frame (capture -> finalize).
  typedef struct packed {
    txoff_job_t              job;
    logic [TXOFF_LEN_W-1:0]  len;        // bytes after VLAN insertion, saturating
    logic                    err;        // payload read error flagged on the last beat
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
