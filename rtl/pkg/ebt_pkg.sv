// ebt_pkg: widths, encodings and the packed structs of every inter-unit channel and every
//          host-visible format (descriptors, completions, doorbells) of Ebbtide-NIC.
// Function: shared definitions only. Identifier widths are the largest configuration's;
//           a smaller configuration leaves the upper bits zero and units index their RAMs
//           with the low bits. Data beats are not in structs: their width is a parameter.
// Latency:  none (package).
// Handshakes: described per channel in the interface pages of the specification.
package ebt_pkg;

  // Shared constants: each unit uses only some of them.
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------------------
  // Identifier and field widths
  // ---------------------------------------------------------------------------------------
  localparam int unsigned FUNC_W = 6;  // function number, 64 functions
  localparam int unsigned QID_W = 10;  // absolute queue number, 1,024 per direction
  localparam int unsigned RING_IDX_W = 16;  // descriptor and completion ring index
  localparam int unsigned EPOCH_W = 4;  // queue epoch
  localparam int unsigned PORT_W = 1;  // Ethernet port number
  localparam int unsigned ADDR_W = 64;  // host address
  localparam int unsigned AXI_ID_W = 8;  // AXI ID on the manager port
  localparam int unsigned AXI_TAG_W = 7;  // client tag (AXI ID without the client bit)
  localparam int unsigned AXI_LEN_W = 8;  // AxLEN
  localparam int unsigned STREAM_ID_W = 16;  // AxUSER, stream identifier of a function
  localparam int unsigned BUF_LEN_W = 16;  // TX descriptor buffer length in bytes
  localparam int unsigned PKT_LEN_W = 18;  // TX packet length, a large send included
  localparam int unsigned FRM_LEN_W = 14;  // RX frame length in bytes
  localparam int unsigned DESC_CNT_W = 5;  // descriptors of one packet, 1..16
  localparam int unsigned VEC_W = 4;  // MSI vector of a function, 16 vectors
  localparam int unsigned MSS_W = 16;
  localparam int unsigned HDR_LEN_W = 8;
  localparam int unsigned RSS_HASH_W = 32;
  localparam int unsigned REG_OFS_W = 12;  // byte offset inside a 4 KB register page
  localparam int unsigned REG_DATA_W = 32;
  localparam int unsigned MAC_W = 48;
  localparam int unsigned VLAN_TCI_W = 16;
  localparam int unsigned IP_ADDR_W = 128;  // IPv4 addresses use the low 32 bits
  localparam int unsigned L4_PORT_W = 16;
  localparam int unsigned CSUM_W = 16;
  localparam int unsigned RING_LOG2_W = 4;  // log2 of ring entries
  localparam int unsigned MOD_CNT_W = 8;  // interrupt moderation count
  localparam int unsigned MOD_TMR_W = 16;  // interrupt moderation timer, in ticks
  localparam int unsigned JOB_SEQ_W = 8;  // per-port TX job sequence number
  localparam int unsigned TSO_CTX_W = 4;  // segmentation context of a port, 16 at most
  localparam int unsigned SEG_IDX_W = 16;  // segment number k of a large send (IPv4 ID + k)
  localparam int unsigned LANE_W = 6;  // byte lane of a beat, 64 lanes at most

  localparam int unsigned TX_DESC_BYTES = 16;
  localparam int unsigned RX_DESC_BYTES = 8;
  localparam int unsigned CMPL_BYTES = 16;
  localparam int unsigned DESC_BATCH = 8;  // descriptors per prefetch read at most
  localparam int unsigned MAX_GATHER = 16;  // buffers of one TX packet at most
  localparam int unsigned MIN_FRAME_BYTES = 60;  // TX frames are padded to this (no FCS)

  // Large send (TSO) limits of the host interface. A large send outside them is refused
  // with TXS_TSO_BAD (txdma checks the descriptor fields, txoff the parsed header).
  localparam int unsigned TSO_MIN_MSS = 64;  // smallest MSS accepted
  localparam int unsigned TSO_MIN_HDR = 54;  // smallest header: Ethernet, IPv4, TCP
  localparam int unsigned TSO_MAX_SEND = (1 << PKT_LEN_W) - 1;  // bytes, header included

  // Source address check (SAV): allowed source MACs and VLAN IDs per function.
  localparam int unsigned SAV_MACS = 4;
  localparam int unsigned SAV_VLANS = 4;
  localparam int unsigned VLAN_ID_W = 12;
  localparam int unsigned SAV_LAT = 2;  // lookup request to response, cycles

  // Function-level reset: longest wait for the function's AXI transactions to drain.
  localparam int unsigned FLR_DRAIN_CYCLES = 65536;

  // ---------------------------------------------------------------------------------------
  // Host formats (little-endian in host memory: byte 0 is bits [7:0])
  // ---------------------------------------------------------------------------------------

  // TX descriptor, 16 bytes. The offload fields are read from the first descriptor of a
  // packet only; the packet ends at the descriptor with eop set.
  typedef struct packed {
    logic [VLAN_TCI_W-1:0] vlan_tci;  // bytes 14-15: tag to insert when vlan_ins
    logic [MSS_W-1:0]      mss;       // bytes 12-13: TSO maximum segment size (payload)
    logic [HDR_LEN_W-1:0]  hdr_len;   // byte 11: TSO header length, L2 through L4
    logic [2:0]            rsvd;      // byte 10 [7:5]: zero
    logic                  vlan_ins;  // byte 10 [4]: insert vlan_tci after the source MAC
    logic                  tso;       // byte 10 [3]: segment at mss
    logic                  l4_csum;   // byte 10 [2]: insert the TCP or UDP checksum
    logic                  ip_csum;   // byte 10 [1]: insert the IPv4 header checksum
    logic                  eop;       // byte 10 [0]: last descriptor of the packet
    logic [BUF_LEN_W-1:0]  len;       // bytes 8-9: buffer length in bytes, 1..65535
    logic [ADDR_W-1:0]     addr;      // bytes 0-7: buffer address, any byte alignment
  } ebt_tx_desc_t;

  // RX descriptor, 8 bytes: buffer address, 64-byte aligned (bits [5:0] are ignored).
  typedef struct packed {logic [ADDR_W-1:0] addr;} ebt_rx_desc_t;

  // RX completion flags.
  typedef struct packed {
    logic [2:0] rsvd;      // [15:13]
    logic       em_hit;    // [12] matched an exact-match entry (queue, mark, queue and mark)
    logic       no_buf;    // [11] dropped, not written: fewer good buffers than the frame
                           //      needs before a descriptor-read error (rxdma only)
    logic       vlan;      // [10] frame carried a VLAN tag (vlan_tci valid)
    logic       dma_err;   // [9]  a payload write failed; the queue has stopped
    logic       oversize;  // [8]  longer than the maximum frame
    logic       bad_len;   // [7]  IP length disagrees with the frame length
    logic       fcs_err;   // [6]  the MAC flagged an FCS or PHY error
    logic       runt;      // [5]  shorter than 60 bytes
    logic       fragment;  // [4]  IPv4 MF or offset, or an IPv6 fragment header
    logic       l4_bad;    // [3]  TCP or UDP checksum wrong
    logic       l4_good;   // [2]  TCP or UDP checksum right (neither: not checked)
    logic       ip_bad;    // [1]  IPv4 header checksum wrong
    logic       ip_good;   // [0]  IPv4 header checksum right
  } ebt_rx_flags_t;

  typedef enum logic [3:0] {
    L3_NONE = 4'd0,
    L3_IPV4 = 4'd1,
    L3_IPV6 = 4'd2
  } ebt_l3_type_e;

  typedef enum logic [3:0] {
    L4_NONE = 4'd0,
    L4_TCP  = 4'd1,
    L4_UDP  = 4'd2
  } ebt_l4_type_e;

  typedef enum logic [3:0] {
    HASH_NONE           = 4'd0,
    HASH_IPV4           = 4'd1,
    HASH_IPV4_TCP       = 4'd2,
    HASH_IPV4_UDP       = 4'd3,
    HASH_IPV6           = 4'd4,
    HASH_IPV6_TCP       = 4'd5,
    HASH_IPV6_UDP       = 4'd6,
    // Tunnel offload (specified in the host interface, not yet built): 7 is the mark of an
    // exact-match entry; 8 + a code above is the same tuple taken over the inner headers.
    HASH_MARK           = 4'd7,
    HASH_INNER_IPV4     = 4'd9,
    HASH_INNER_IPV4_TCP = 4'd10,
    HASH_INNER_IPV4_UDP = 4'd11,
    HASH_INNER_IPV6     = 4'd12,
    HASH_INNER_IPV6_TCP = 4'd13,
    HASH_INNER_IPV6_UDP = 4'd14
  } ebt_hash_type_e;

  // ---------------------------------------------------------------------------------------
  // Tunnel offload (VXLAN, GENEVE): host formats of the host interface's section "Tunnel
  // offload fields". A TX descriptor with tun != TUN_NONE takes the tunnel layout below
  // (decoded by txdma into ebt_tx_meta_t); the RX completion's tunnel layout is not yet
  // used by any unit. tun = 3 is reserved: txdma passes it on and txoff drops the packet
  // as malformed.
  // ---------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    TUN_NONE   = 2'd0,
    TUN_VXLAN  = 2'd1,
    TUN_GENEVE = 2'd2
  } ebt_tun_type_e;

  localparam logic [15:0] TUN_VXLAN_PORT_RST = 16'd4789;  // TUN_PORT reset values
  localparam logic [15:0] TUN_GENEVE_PORT_RST = 16'd6081;
  localparam logic [7:0] VXLAN_FLAG_I = 8'h08;  // VXLAN flags byte: VNI valid
  localparam logic [15:0] GENEVE_PROTO_ETH = 16'h6558;  // GENEVE Protocol Type: Ethernet
  localparam int unsigned TUN_HDR_BYTES = 8;  // VXLAN header, GENEVE header without options
  localparam int unsigned TSO_MIN_HDR_TUN = 104;  // VXLAN, IPv4, inner Ethernet, IPv4, TCP
  localparam int unsigned VNI_W = 24;
  localparam int unsigned TUN_MSS_W = 14;
  localparam int unsigned TUN_HDR_LEN_W = 9;  // header bytes of a tunneled large send

  // Header window of the transmit offload pipeline (transmit offload page, "Header window
  // and ring"): one TX buffer row of four beats, at least 128 bytes (Dual 256, Compact 128).
  // A tunneled frame uses the same window as built (the doubled tunnel window is not built).
  function automatic int unsigned tx_win_bytes(int unsigned data_w);
    return (data_w / 2 >= 128) ? data_w / 2 : 128;
  endfunction

  // TX descriptor, tunnel layout (first descriptor, tun != TUN_NONE).
  typedef struct packed {
    logic [VLAN_TCI_W-1:0] vlan_tci;  // bytes 14-15: outer tag to insert when vlan_ins
    logic                  il4_csum;  // byte 13 [7]: inner TCP or UDP checksum
    logic                  iip_csum;  // byte 13 [6]: inner IPv4 header checksum
    logic [TUN_MSS_W-1:0]  mss;       // bytes 12-13 [13:0]: inner payload per segment
    logic [7:0]            hlen2;     // byte 11: header bytes / 2, through the inner TCP
    logic                  rsvd;      // byte 10 [7]: zero
    ebt_tun_type_e         tun;       // byte 10 [6:5]: tunnel type (3: malformed)
    logic                  vlan_ins;  // byte 10 [4]
    logic                  tso;       // byte 10 [3]: tunneled large send
    logic                  l4_csum;   // byte 10 [2]: outer UDP checksum
    logic                  ip_csum;   // byte 10 [1]: outer IPv4 header checksum
    logic                  eop;       // byte 10 [0]
    logic [BUF_LEN_W-1:0]  len;       // bytes 8-9
    logic [ADDR_W-1:0]     addr;      // bytes 0-7
  } ebt_tx_desc_tun_t;

  // RX completion, tunnel layout (a recognised tunneled frame of a function with tunnel
  // completions enabled). Fields not commented are as in ebt_rx_cmpl_t.
  typedef struct packed {
    logic                  phase;      // [127]
    logic                  rsvd0;      // [126]
    ebt_tun_type_e         tun_type;   // [125:124] VXLAN or GENEVE
    logic [7:0]            vni_hi;     // [123:116] VNI [23:16]
    logic [11:0]           flags;      // [115:104] ebt_rx_flags_t [11:0]: bits 0-4, 7 inner
    logic                  oudp_bad;   // [103] outer UDP checksum wrong
    logic                  oudp_good;  // [102] outer UDP checksum right (neither: zero)
    logic                  oip_bad;    // [101] outer IPv4 header checksum wrong
    logic                  oip_good;   // [100] outer IPv4 header checksum right
    ebt_hash_type_e        hash_type;  // [99:96] inner codes 9-14 when hashed inside
    logic [RSS_HASH_W-1:0] rss_hash;   // [95:64]
    logic [15:0]           vni_lo;     // [63:48] VNI [15:0] (replaces vlan_tci)
    logic [RING_IDX_W-1:0] desc_idx;   // [47:32]
    ebt_l4_type_e          l4_type;    // [31:28] inner L4
    ebt_l3_type_e          l3_type;    // [27:24] inner L3
    logic [7:0]            buf_count;  // [23:16]
    logic [15:0]           length;     // [15:0]
  } ebt_rx_cmpl_tun_t;

  // RX completion, 16 bytes. The phase bit is 1 on the first pass through the ring and
  // toggles on every wrap; the producer of a completion request leaves it zero.
  typedef struct packed {
    logic                  phase;      // [127]
    logic [6:0]            rsvd0;      // [126:120]
    ebt_rx_flags_t         flags;      // [119:104]
    logic [3:0]            rsvd1;      // [103:100]
    ebt_hash_type_e        hash_type;  // [99:96]
    logic [RSS_HASH_W-1:0] rss_hash;   // [95:64]
    logic [VLAN_TCI_W-1:0] vlan_tci;   // [63:48] outer VLAN tag when flags.vlan
    logic [RING_IDX_W-1:0] desc_idx;   // [47:32] ring index of the first descriptor used
    ebt_l4_type_e          l4_type;    // [31:28]
    ebt_l3_type_e          l3_type;    // [27:24]
    logic [7:0]            buf_count;  // [23:16] descriptors (buffers) used, 1..n
    logic [15:0]           length;     // [15:0] frame length in bytes, without FCS
  } ebt_rx_cmpl_t;

  typedef enum logic [7:0] {
    TXS_OK         = 8'd0,  // sent
    TXS_RD_ERR     = 8'd1,  // payload read answered SLVERR or DECERR; queue stopped
    TXS_MALFORMED  = 8'd2,  // offload requested on a header that does not parse
    TXS_TOO_LONG   = 8'd3,  // longer than the maximum frame (without TSO)
    TXS_SRC_DENIED = 8'd4,  // source MAC or VLAN not allowed for the function
    TXS_TSO_BAD    = 8'd5,  // TSO header length or MSS inconsistent with the headers
    TXS_FLUSHED    = 8'd6   // reserved: a flushed job has no completion
  } ebt_tx_status_e;

  // TX completion, 16 bytes: one per packet (one per large send), in ring order.
  typedef struct packed {
    logic                  phase;       // [127]
    logic [94:0]           rsvd0;       // [126:32]
    ebt_tx_status_e        status;      // [31:24]
    logic [7:0]            desc_count;  // [23:16] descriptors of the packet
    logic [RING_IDX_W-1:0] desc_idx;    // [15:0] ring index of the packet's first descriptor
  } ebt_tx_cmpl_t;

  // Doorbell write data (TXDB and RXDB registers).
  typedef struct packed {
    logic [5:0]            rsvd;      // [31:26]
    logic [QID_W-1:0]      rel_qid;   // [25:16] function-relative queue
    logic [RING_IDX_W-1:0] prod_idx;  // [15:0] new producer index
  } ebt_db_t;

  // Completion-ring doorbell write data (CQDB register).
  typedef struct packed {
    logic                  arm;       // [31] re-arm the queue's interrupt
    logic                  rx;        // [30] 1: RX queue's completion ring, 0: TX
    logic [3:0]            rsvd;      // [29:26]
    logic [QID_W-1:0]      rel_qid;   // [25:16] function-relative queue
    logic [RING_IDX_W-1:0] cons_idx;  // [15:0] software's consumer index
  } ebt_cqdb_t;

  // ---------------------------------------------------------------------------------------
  // Register bus: regs -> each register target, responses in request order
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic                  wr;     // 1: write, 0: read
    logic                  pf;     // offset is in the PF-reserved region (0x800-0xFFF)
    logic [FUNC_W-1:0]     func;   // page's function; FSEL's function when pf
    logic [REG_OFS_W-1:0]  addr;   // byte offset in the page, word aligned
    logic [REG_DATA_W-1:0] wdata;
    logic [3:0]            wstrb;
  } ebt_reg_req_t;

  typedef struct packed {
    logic [REG_DATA_W-1:0] rdata;  // zero for writes
    logic                  err;    // 1: answer SLVERR
  } ebt_reg_rsp_t;

  // ---------------------------------------------------------------------------------------
  // Function table (fm -> all): resources the PF assigned to each function
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic                   enable;      // function may use its queues
    logic                   rx_discard;  // discard errored RX frames (counted as error drops)
    logic [STREAM_ID_W-1:0] stream_id;   // AxUSER of every request for the function
    logic [QID_W-1:0]       txq_base;    // first absolute TX queue
    logic [QID_W:0]         txq_count;   // TX queues owned, 0..1024
    logic [QID_W-1:0]       rxq_base;    // first absolute RX queue
    logic [QID_W:0]         rxq_count;   // RX queues owned, 0..1024
    logic                   flr_active;  // function-level reset in progress: drop its work
  } ebt_func_cfg_t;

  // ---------------------------------------------------------------------------------------
  // Queue configuration push (qm -> units), error reports (units -> qm)
  // ---------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    QOP_ENABLE  = 2'd0,  // queue starts; indices restart at zero, epoch is the new one
    QOP_DISABLE = 2'd1,  // stop new work; each unit acknowledges when it holds none
    QOP_SCRUB   = 2'd2,  // function-level reset: clear every field of the queue
    QOP_STOP    = 2'd3   // error stop: stop new work; txsched and rxdma acknowledge
  } ebt_qop_e;

  typedef struct packed {
    ebt_qop_e               op;
    logic                   rx;         // 1: RX queue, 0: TX queue
    logic [QID_W-1:0]       qid;        // absolute queue number
    logic [FUNC_W-1:0]      func;       // owning function
    logic [EPOCH_W-1:0]     epoch;      // epoch in force after this operation
    logic [ADDR_W-1:0]      ring_base;  // descriptor ring, 64-byte aligned
    logic [RING_LOG2_W-1:0] ring_log2;  // descriptor ring entries = 2^ring_log2 (4..15)
    logic [ADDR_W-1:0]      cq_base;    // completion ring, 64-byte aligned
    logic [RING_LOG2_W-1:0] cq_log2;    // completion ring entries = 2^cq_log2 (4..15)
    logic [VEC_W-1:0]       vector;     // MSI vector of the function for this queue
    logic [MOD_CNT_W-1:0]   mod_count;  // interrupt after this many completions (0: 1)
    logic [MOD_TMR_W-1:0]   mod_timer;  // or this many moderation ticks after the first
    logic [PORT_W-1:0]      port;       // TX queue's Ethernet port
    logic [3:0]             buf_log2;   // RX buffer bytes = 2^buf_log2 (8..14)
  } ebt_qcfg_t;

  typedef enum logic [3:0] {
    QERR_NONE     = 4'd0,
    QERR_DESC_RD  = 4'd1,  // descriptor read answered SLVERR or DECERR
    QERR_PAY_RD   = 4'd2,  // TX payload read answered SLVERR or DECERR
    QERR_PAY_WR   = 4'd3,  // RX payload write answered SLVERR or DECERR
    QERR_CMPL_WR  = 4'd4,  // completion write answered SLVERR or DECERR
    QERR_BAD_CFG  = 4'd5,  // enable with an invalid ring size or buffer size
    QERR_BAD_DESC = 4'd6   // descriptor with zero length or a packet over 16 descriptors
  } ebt_qerr_cause_e;

  typedef struct packed {
    logic                  rx;
    logic [QID_W-1:0]      qid;
    ebt_qerr_cause_e       cause;
    logic [RING_IDX_W-1:0] idx;    // ring index at which the queue stopped
  } ebt_qerr_t;

  // Drain acknowledgement of a QOP_DISABLE or QOP_STOP (unit -> qm).
  typedef struct packed {
    logic             rx;
    logic [QID_W-1:0] qid;
  } ebt_qack_t;

  // ---------------------------------------------------------------------------------------
  // Doorbells (qm -> dfetch, qm -> cmpl)
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic                  rx;
    logic [QID_W-1:0]      qid;       // absolute
    logic [RING_IDX_W-1:0] prod_idx;  // latest producer index of the queue
  } ebt_fetch_req_t;

  typedef struct packed {
    logic                  rx;
    logic                  arm;
    logic [QID_W-1:0]      qid;       // absolute
    logic [RING_IDX_W-1:0] cons_idx;
  } ebt_cq_db_t;

  // Function event for an MSI on the function's event vector (fm -> cmpl).
  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [VEC_W-1:0]  vector;
  } ebt_fn_msi_t;

  // Queue error forwarded by qm to fm for function notification.
  typedef struct packed {
    logic [FUNC_W-1:0] func;
    ebt_qerr_cause_e   cause;
  } ebt_fn_err_t;

  // ---------------------------------------------------------------------------------------
  // Descriptor cache reads (dfetch -> txsched/txdma, dfetch -> rxdma)
  // ---------------------------------------------------------------------------------------
  // One whole TX packet is cached (all its descriptors, ending in eop).
  typedef struct packed {
    logic [QID_W-1:0] qid;
    logic             tso;  // the packet's first descriptor has tso set: a large send
  } ebt_tx_avail_t;

  // Request for the next packet's descriptors of a TX queue.
  typedef struct packed {
    logic [QID_W-1:0]   qid;
    logic [EPOCH_W-1:0] epoch;  // job's epoch; dfetch answers stale when it differs
  } ebt_tx_desc_req_t;

  // One descriptor of the packet, in ring order; last with the eop descriptor.
  typedef struct packed {
    ebt_tx_desc_t          desc;
    logic [RING_IDX_W-1:0] idx;    // ring index of this descriptor
    logic                  last;   // eop descriptor of the packet
    logic                  stale;  // queue disabled since the job: no descriptor, drop job
  } ebt_tx_desc_rsp_t;

  // RX descriptors newly cached for a queue.
  typedef struct packed {
    logic [QID_W-1:0]      qid;
    logic [DESC_CNT_W-1:0] count;  // 0..16 more descriptors valid in the cache (0 only with last)
    logic                  last;   // a read error stopped the fetch: no more for this enable
  } ebt_rx_avail_t;

  // Request for the next count RX descriptors of a queue (rxdma has counted them).
  typedef struct packed {
    logic [QID_W-1:0]      qid;
    logic [DESC_CNT_W-1:0] count;  // 1..16
  } ebt_rx_desc_req_t;

  typedef struct packed {
    ebt_rx_desc_t          desc;
    logic [RING_IDX_W-1:0] idx;
    logic                  last;  // last of the requested count
  } ebt_rx_desc_rsp_t;

  // ---------------------------------------------------------------------------------------
  // Transmit path
  // ---------------------------------------------------------------------------------------
  // Scheduler grant (txsched -> txdma): one packet, or one segment of a large send.
  typedef struct packed {
    logic [QID_W-1:0]     qid;
    logic [FUNC_W-1:0]    func;
    logic [EPOCH_W-1:0]   epoch;
    logic [JOB_SEQ_W-1:0] seq;    // per-port grant number, increments by one per job
    logic                 probe;  // next packet may be a large send: holds a context credit
    logic                 cont;   // next segment of the queue's large send in progress
  } ebt_tx_job_t;

  // Charge of a job (txdma -> txsched), exactly one per job in job order: the bytes of the
  // packet or segment (header included), and the large-send state of the job's queue.
  typedef struct packed {
    logic [QID_W-1:0]     qid;
    logic [FUNC_W-1:0]    func;
    logic [PKT_LEN_W-1:0] bytes;     // zero for a stale job
    logic                 hold;      // job was probe or cont: the queue may be granted again
    logic                 seg_more;  // the queue's large send has more segments to grant
    logic                 ctx_rel;   // one segmentation-context credit returns
  } ebt_tx_charge_t;

  // Packet header of a job (txdma -> txoff), one per job, before its first data beat.
  typedef struct packed {
    logic [QID_W-1:0]         qid;
    logic [FUNC_W-1:0]        func;
    logic [EPOCH_W-1:0]       epoch;
    logic [JOB_SEQ_W-1:0]     seq;
    logic [RING_IDX_W-1:0]    first_idx;   // ring index of the first descriptor
    logic [DESC_CNT_W-1:0]    desc_count;  // 1..16
    logic [PKT_LEN_W-1:0]     len;         // packet bytes as read from host memory
    logic                     ip_csum;
    logic                     l4_csum;
    logic                     tso;
    logic                     vlan_ins;
    logic [VLAN_TCI_W-1:0]    vlan_tci;
    logic [MSS_W-1:0]         mss;
    logic [TUN_HDR_LEN_W-1:0] hdr_len;     // bytes: plain layout hlen, tunnel layout hlen2 x 2
    // Tunnel request (descriptor tunnel layout): ip_csum and l4_csum are then the outer
    // IPv4 header and outer UDP checksums, iip_csum and il4_csum the inner ones.
    logic [1:0]               tun;         // ebt_tun_type_e, or 3 (reserved: malformed)
    logic                     iip_csum;    // inner IPv4 header checksum
    logic                     il4_csum;    // inner TCP or UDP checksum
    logic                     flush;       // job is stale (queue disabled): no data follows
    // Large send. len is the segment's bytes before VLAN insertion, header included; a
    // continuation segment (seg and not seg_first) carries only its payload on the data
    // channel, from byte lane `lane` of its first beat, and txoff prepends the template.
    logic                     seg;         // job is one segment of a large send
    logic                     seg_first;   // first segment: its data starts with the header
    logic                     seg_last;    // last segment of the send
    logic [TSO_CTX_W-1:0]     ctx;         // segmentation context of the port
    logic [SEG_IDX_W-1:0]     seg_idx;     // k: IPv4 identification + k
    logic [PKT_LEN_W-1:0]     seg_off;     // payload offset of the segment: sequence + seg_off
    logic [LANE_W-1:0]        lane;        // lane of the first data byte (0 unless continuation)
    logic                     tso_bad;     // large send refused by txdma: no data follows
    // End of a large send that failed at an earlier segment (seg and seg_last set, no data):
    // txdma has stopped cutting the send and every read of it is answered; txoff requests
    // the send's one completion, with the status of the failed segment.
    logic                     seg_end;
  } ebt_tx_meta_t;

  // A large send failed at its first segment (txoff -> txdma, per port): the context and
  // the first segment's job number, which names the send while its context may be reused.
  typedef struct packed {
    logic [TSO_CTX_W-1:0] ctx;
    logic [JOB_SEQ_W-1:0] seq;
  } ebt_tx_seg_fail_t;

  // Source address check entry of one function (sav -> txoff).
  typedef struct packed {
    logic                                enable;       // check this function's frames
    logic                                untagged_ok;  // frames without a VLAN tag pass
    logic [SAV_MACS-1:0]                 mac_valid;
    logic [SAV_MACS-1:0][MAC_W-1:0]      mac;
    logic [SAV_VLANS-1:0]                vlan_valid;
    logic [SAV_VLANS-1:0][VLAN_ID_W-1:0] vlan_id;
  } ebt_sav_entry_t;

  // ---------------------------------------------------------------------------------------
  // Receive path
  // ---------------------------------------------------------------------------------------
  // Parsed headers of one frame (rxparse -> rxclass), once per frame, in frame order.
  typedef struct packed {
    logic [MAC_W-1:0]      dmac;
    logic [MAC_W-1:0]      smac;
    logic                  vlan;      // at least one VLAN tag
    logic [VLAN_TCI_W-1:0] vlan_tci;  // outer tag
    ebt_l3_type_e          l3_type;
    ebt_l4_type_e          l4_type;   // L4_NONE for fragments other than the first
    logic                  fragment;
    logic [IP_ADDR_W-1:0]  src_ip;    // IPv4 in [31:0], network byte order as a number
    logic [IP_ADDR_W-1:0]  dst_ip;
    logic [L4_PORT_W-1:0]  src_port;
    logic [L4_PORT_W-1:0]  dst_port;
  } ebt_rx_hdr_t;

  // End-of-frame status (rxparse -> rxbuf), once per frame, in frame order.
  typedef struct packed {
    logic [FRM_LEN_W-1:0]  len;       // bytes received, without FCS
    ebt_rx_flags_t         flags;     // every field but dma_err
    ebt_l3_type_e          l3_type;
    ebt_l4_type_e          l4_type;
    logic [VLAN_TCI_W-1:0] vlan_tci;
  } ebt_rx_status_t;

  // Classification of one frame (rxclass -> rxbuf), once per frame, in frame order.
  typedef struct packed {
    logic                  drop;       // no destination (filter miss and PF drops misses)
    logic                  replicate;  // broadcast or multicast: one replica per bit
    logic [63:0]           func_map;   // destination functions when replicate
    logic [FUNC_W-1:0]     func;       // destination function when not replicate
    logic [QID_W-1:0]      qid;        // absolute RX queue when not replicate
    logic [RSS_HASH_W-1:0] rss_hash;   // or the exact-match mark (hash_type HASH_MARK)
    ebt_hash_type_e        hash_type;
    logic                  em_hit;     // matched an exact-match entry, frame delivered
  } ebt_rx_cls_t;

  // Completion request (txoff -> cmpl, rxdma -> cmpl): the entry without its phase bit.
  typedef struct packed {
    logic               rx;
    logic [QID_W-1:0]   qid;
    logic [FUNC_W-1:0]  func;
    logic [EPOCH_W-1:0] epoch;
    logic [127:0]       entry;  // ebt_tx_cmpl_t or ebt_rx_cmpl_t, phase bit zero
  } ebt_cmpl_req_t;

  // ---------------------------------------------------------------------------------------
  // AXI clients (dfetch, txdma: read; rxdma, cmpl: write) -> axi unit
  // ---------------------------------------------------------------------------------------
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Read client index, AXI ID bit 7 on AR and R.
  localparam logic AXI_RD_CLIENT_DFETCH = 1'b0;
  localparam logic AXI_RD_CLIENT_TXDMA = 1'b1;
  // Write client index, AXI ID bit 7 on AW and B.
  localparam logic AXI_WR_CLIENT_RXDMA = 1'b0;
  localparam logic AXI_WR_CLIENT_CMPL = 1'b1;

  // Address request of a client (AR or AW). Size is always the full beat, burst INCR.
  typedef struct packed {
    logic [AXI_TAG_W-1:0] tag;   // client's tag; AXI ID = {client, tag}
    logic [ADDR_W-1:0]    addr;  // may be unaligned: the first beat is then partial
    logic [AXI_LEN_W-1:0] len;   // beats - 1; never crosses a 4 KB boundary
    logic [FUNC_W-1:0]    func;  // requesting function: AxUSER and outstanding counts
  } ebt_axi_req_t;

  // Read data to a client (no ready: a client accepts every beat).
  typedef struct packed {
    logic [AXI_TAG_W-1:0] tag;
    logic [1:0]           resp;
    logic                 last;
  } ebt_axi_rinfo_t;

  // Write response to a client (no ready).
  typedef struct packed {
    logic [AXI_TAG_W-1:0] tag;
    logic [1:0]           resp;
  } ebt_axi_binfo_t;

  // ---------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------
  // SLVERR or DECERR.
  function automatic logic axi_resp_err(logic [1:0] resp);
    return (resp == AXI_RESP_SLVERR) || (resp == AXI_RESP_DECERR);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
