// ebt_txdma_pkg: internal records of the transmit DMA reader.
// Function: field widths are those of the largest configuration (64-byte beats, 1 KB reads);
//           a smaller datapath leaves the upper bits of lane and byte-count fields zero.
// Latency:  none (package).
// Handshakes: none (package).
package ebt_txdma_pkg;

  import ebt_pkg::*;

  localparam int unsigned TXD_READ_BYTES = 1024;  // largest payload read, aligned to 1 KB
  localparam int unsigned TXD_LANE_W = 6;  // byte lane of a beat, 64 lanes at most
  localparam int unsigned TXD_NB_W = 7;  // bytes in one beat, 1..64
  localparam int unsigned TXD_BEATS_W = 7;  // beats of one read, 1..64
  localparam int unsigned TXD_CHUNK_W = 11;  // bytes of one read, 1..1024
  localparam int unsigned TXD_DESC_RSV = 16;  // descriptor slots reserved per request
  localparam int unsigned TXD_PACE_SLACK = 4;  // read beats issued ahead of one per cycle

  // Entries of a port's segment queue: reads issued and not yet drained.
  function automatic int unsigned txd_seg_depth(int unsigned rd_outst);
    return (rd_outst > 16) ? rd_outst : 16;
  endfunction

  // One payload read as the drain of its port consumes it (issue order per port). A record
  // with no_beats set stands for a buffer of a function whose reset walk has ended, or of
  // an older generation: no read, no ring beats (lane, beats and byte counts unused); the
  // drain ends the job with flush.
  typedef struct packed {
    logic                   no_beats;  // no read: the rest of the buffer is dropped
    logic [TXD_LANE_W-1:0]  lane;      // byte lane of the read's first byte in its first beat
    logic [TXD_BEATS_W-1:0] beats;     // beats of the read, 1..64
    logic [TXD_NB_W-1:0]    first_n;   // packet bytes in the first beat
    logic [TXD_NB_W-1:0]    last_n;    // packet bytes in the last beat (when beats > 1)
    logic                   buf_end;   // last read of its buffer
  } txd_seg_t;

  // One buffer waiting for the read walker.
  typedef struct packed {
    logic [PORT_W-1:0]    port;
    logic [FUNC_W-1:0]    func;
    logic [ADDR_W-1:0]    addr;
    logic [BUF_LEN_W-1:0] len;   // 1..65535
  } txd_buf_t;

  // One buffer queue entry: the buffer and its function's reset generation at the push (the
  // generation changes at each reset's done; a buffer of an older one makes no read).
  typedef struct packed {
    logic     gen;
    txd_buf_t b;
  } txd_bufq_t;

  // Offload request of a packet's first descriptor, in either layout (host interface,
  // sections "TX descriptor" and "Tunnel offload fields"): tun != 0 selects the tunnel
  // layout of bytes 11 to 13 (header length in 2-byte units, a 14-bit MSS, the inner
  // checksum requests in byte 13 [7:6]). Queues and contexts keep the raw bytes (26 bits,
  // fewer than the decoded fields) and decode them where they are used.
  typedef struct packed {
    logic [1:0]  tun;   // byte 10 [6:5]
    logic [7:0]  hlen;  // byte 11
    logic [15:0] mss;   // bytes 12-13
  } txd_off_raw_t;

  // Each decoder reads only some bits of its argument.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic txd_off_raw_t txd_raw(ebt_tx_desc_t d);
    txd_off_raw_t r;
    r.tun  = d.rsvd[1:0];
    r.hlen = d.hdr_len;
    r.mss  = d.mss;
    return r;
  endfunction

  // Header bytes of a large send: hlen, or hlen2 x 2 in the tunnel layout.
  function automatic logic [TUN_HDR_LEN_W-1:0] txd_raw_hdr(txd_off_raw_t r);
    return (r.tun == 2'd0) ? {1'b0, r.hlen} : {r.hlen, 1'b0};
  endfunction

  function automatic logic [MSS_W-1:0] txd_raw_mss(txd_off_raw_t r);
    return (r.tun == 2'd0) ? r.mss : {2'b00, r.mss[TUN_MSS_W-1:0]};
  endfunction

  function automatic logic txd_raw_iip(txd_off_raw_t r);
    return (r.tun != 2'd0) && r.mss[14];
  endfunction

  function automatic logic txd_raw_il4(txd_off_raw_t r);
    return (r.tun != 2'd0) && r.mss[15];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Meta fields kept in a port's job queue: the meta without the segment position
  // (seg_idx, seg_off, lane), which the drain rebuilds from its per-context counters and
  // the header length, so that the queue stays within the flop rule.
  typedef struct packed {
    logic [QID_W-1:0]      qid;
    logic [FUNC_W-1:0]     func;
    logic [EPOCH_W-1:0]    epoch;
    logic [JOB_SEQ_W-1:0]  seq;
    logic [RING_IDX_W-1:0] first_idx;
    logic [DESC_CNT_W-1:0] desc_count;
    logic [PKT_LEN_W-1:0]  len;
    logic                  ip_csum;
    logic                  l4_csum;
    logic                  tso;
    logic                  vlan_ins;
    logic [VLAN_TCI_W-1:0] vlan_tci;
    txd_off_raw_t          off_raw;     // bytes 11 to 13 and tun, decoded by txd_raw_*
    logic                  flush;
    logic                  seg;
    logic                  seg_first;
    logic                  seg_last;
    logic [TSO_CTX_W-1:0]  ctx;
    logic                  tso_bad;
  } txd_jmeta_t;

  // One job waiting in its port's job queue for the drain.
  typedef struct packed {
    logic                  has_data;  // at least one payload byte follows in the ring
    logic [DESC_CNT_W-1:0] nbufs;     // buffers or segment pieces (their reads follow)
    txd_jmeta_t            meta;      // flush set here when the job is stale
  } txd_job_t;

  // The end of a failed large send (meta seg_end): a continuation without data that is not a
  // flush. Every other continuation carries payload, so no bit of the job queue is spent.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic txd_job_end(txd_job_t j);
    return j.meta.seg && !j.meta.seg_first && !j.has_data && !j.meta.flush;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Fields of a large send kept in its segmentation context, written at allocation.
  typedef struct packed {
    logic [QID_W-1:0]      qid;
    logic [EPOCH_W-1:0]    epoch;
    logic [FUNC_W-1:0]     func;
    logic [RING_IDX_W-1:0] first_idx;
    logic                  ip_csum;
    logic                  l4_csum;
    logic                  vlan_ins;
    logic [VLAN_TCI_W-1:0] vlan_tci;
    txd_off_raw_t          off_raw;
    logic [JOB_SEQ_W-1:0]  seq;        // job number of the send's first segment
  } txd_ctx_t;

  // Cursor of a large send: payload bytes not yet cut, and where they start.
  typedef struct packed {
    logic [PKT_LEN_W-1:0] left;  // payload bytes of the segments still to cut
    logic [3:0]           d;     // descriptor of the next byte
    logic [BUF_LEN_W-1:0] off;   // offset of the next byte in that descriptor's buffer
  } txd_cur_t;

  // One descriptor of a large send as its context keeps it.
  typedef struct packed {
    logic [ADDR_W-1:0]    addr;
    logic [BUF_LEN_W-1:0] len;
  } txd_row_t;

  // A job whose descriptor request has been sent, waiting for its responses.
  typedef struct packed {
    logic [PORT_W-1:0] port;
    ebt_tx_job_t       job;
  } txd_pend_t;

  // Control of one beat read from the reorder buffer on its way through the byte packer.
  typedef struct packed {
    logic [TXD_LANE_W-1:0] rot;    // lane rotation: lane lo of the beat moves to lane fill
    logic [TXD_LANE_W-1:0] fill;   // packet bytes already held for the current output beat
    logic [TXD_NB_W-1:0]   n;      // packet bytes in this beat
    logic                  last;   // last beat of the packet
    logic                  err;    // a beat of the packet was answered with an error
    logic                  flush;  // the job is dropped without completion (with last)
    logic                  first;  // first beat of the job: lanes below fill stay clear
  } txd_beat_t;

endpackage
