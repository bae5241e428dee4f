// ebt_dfetch_pkg: internal records of the descriptor fetcher.
// Function: queue-state word, engine events and stream jobs of ebt_dfetch. Field widths are
//           those of the largest configuration; a smaller one leaves upper bits zero.
//           A queue is named inside the unit by qx = {rx, qid}: TX queues first, then RX.
// Latency:  none (package).
// Handshakes: none (package).
package ebt_dfetch_pkg;

  import ebt_pkg::*;

  localparam int unsigned DF_QX_W = QID_W + 1;  // {rx, qid}
  localparam int unsigned DF_TAG_W = 5;  // descriptor read tag, 32 at most
  localparam int unsigned DF_SLOTS = 16;  // cache slots per queue (dcache_depth)
  localparam int unsigned DF_SLOT_W = 4;
  localparam int unsigned DF_CNT_W = 5;  // 0..16
  localparam int unsigned DF_BATCH_W = 4;  // 0..8 descriptors of one read
  localparam int unsigned DF_BATCH_MAX = 8;  // descriptors of one read, at most
  localparam int unsigned DF_BASE_W = ADDR_W - 6;  // ring base, 64-byte aligned

  // Per-queue state word in the state RAM. Every field is written by QOP_ENABLE before it
  // is used; enable and pending bits live in flops (reset) beside the RAM.
  typedef struct packed {
    logic [RING_IDX_W-1:0]  prod;       // producer index from the last doorbell
    logic [RING_IDX_W-1:0]  fetch;      // next index to read; slots up to it are reserved
    logic [RING_IDX_W-1:0]  valid;      // slots before it hold returned descriptors
    logic [RING_IDX_W-1:0]  cons;       // next index handed to txdma or rxdma
    logic [DF_SLOTS-1:0]    eopmap;     // TX: eop descriptors in [cons, valid), by slot
    logic [EPOCH_W-1:0]     epoch;
    logic [RING_LOG2_W-1:0] ring_log2;
    logic [DF_BASE_W-1:0]   base;       // ring base [63:6]
    logic [FUNC_W-1:0]      func;
    logic [PORT_W-1:0]      port;
    logic                   err;        // queue stopped by a read error or a bad descriptor
    logic                   held;       // error of err not yet reported (good work first)
    ebt_qerr_cause_e        hcause;     // cause of the held error (index: valid)
    logic                   open_tso;   // TX: tso of the first descriptor of the packet
                                        // whose eop is not yet cached
  } df_qstate_t;

  typedef enum logic [2:0] {
    DF_EV_QCFG   = 3'd0,  // configuration push
    DF_EV_RETIRE = 3'd2,  // a read returned (in per-queue issue order)
    DF_EV_TXREQ  = 3'd3,  // txdma asks for the next packet
    DF_EV_RXREQ  = 3'd4,  // rxdma asks for count descriptors
    DF_EV_ISSUE  = 3'd5,  // work list entry: issue one read if possible
    DF_EV_DB     = 3'd6   // doorbell: new producer index
  } df_ev_op_e;

  // One event of the queue-state engine. Fields not used by an op are don't-care.
  typedef struct packed {
    df_ev_op_e              op;
    logic [DF_QX_W-1:0]     qx;
    ebt_qop_e               qop;        // QCFG
    logic [EPOCH_W-1:0]     epoch;      // QCFG new epoch; TXREQ, RETIRE: work's epoch
    logic [DF_BASE_W-1:0]   base;       // QCFG
    logic [RING_LOG2_W-1:0] ring_log2;  // QCFG
    logic [FUNC_W-1:0]      func;       // QCFG
    logic [PORT_W-1:0]      port;       // QCFG
    logic [RING_IDX_W-1:0]  idx;        // DB: producer index; RETIRE: first index of read
    logic [DF_CNT_W-1:0]    cnt;        // RETIRE: kept; RXREQ: descriptors
    logic [DF_TAG_W-1:0]    tag;        // ISSUE: tag reserved for the read
    logic                   bad;        // RETIRE: error at idx + cnt
    ebt_qerr_cause_e        cause;      // RETIRE: cause of the error
    logic [DF_SLOTS-1:0]    eop;        // RETIRE: kept eop descriptors, by slot
    logic [DF_SLOTS-1:0]    tso;        // RETIRE: kept descriptors with tso set, by slot
    logic [DF_CNT_W-1:0]    pkts;       // RETIRE: kept eop descriptors (whole packets)
  } df_ev_t;

  // A read of cache slots by a stream (txdma or rxdma response).
  typedef struct packed {
    logic [DF_QX_W-1:0]    qx;
    logic [RING_IDX_W-1:0] start;  // first ring index
    logic [DF_CNT_W-1:0]   cnt;    // descriptors, 1..16
    logic [EPOCH_W-1:0]    epoch;
    logic                  stale;  // TX: answer one stale response, no slots
  } df_job_t;

  // One read to issue (engine -> address stage).
  typedef struct packed {
    logic [DF_TAG_W-1:0]   tag;
    logic                  rx;
    logic [DF_BASE_W-1:0]  base;
    logic [RING_IDX_W-1:0] off;   // index inside the ring
    logic [DF_BATCH_W-1:0] n;     // descriptors, 1..8
    logic [FUNC_W-1:0]     func;
  } df_rd_t;

  // Tag activation (engine -> tag table), when a read is issued.
  typedef struct packed {
    logic [DF_TAG_W-1:0]   tag;
    logic [DF_QX_W-1:0]    qx;
    logic [RING_IDX_W-1:0] start;
    logic [DF_BATCH_W-1:0] n;
    logic [EPOCH_W-1:0]    epoch;
  } df_act_t;

  // Counts of newly cached work (engine -> availability FIFOs).
  typedef struct packed {
    logic [QID_W-1:0]    qid;
    logic [DF_CNT_W-1:0] cnt;
    logic                last;  // RX: the fetch stopped at a read error
  } df_avail_t;

  // Whole TX packets newly cached by one read, with the large-send flag of each packet (its
  // first descriptor's tso) in packet order: tso[k] for the k-th packet, k < cnt.
  typedef struct packed {
    logic [QID_W-1:0]        qid;
    logic [DF_CNT_W-1:0]     cnt;
    logic [DF_BATCH_MAX-1:0] tso;
  } df_txavail_t;


endpackage
