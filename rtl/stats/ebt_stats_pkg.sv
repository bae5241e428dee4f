// ebt_stats_pkg: local definitions of the statistics unit ebt_stats.
// Function: counter and increment widths, the event key shared by every counter pipeline,
//           the pipelines and the position of each counter inside a pipeline's entry.
// Latency:  none (package).
// Handshakes: none (package).
package ebt_stats_pkg;

  import ebt_pkg::*;

  // Not every user needs every constant.
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned CNT_W = 64;  // every counter, wraps
  localparam int unsigned INC_W = 32;  // one (accumulated) increment of a counter
  // Events buffered per source: a head in flops and an overflow FIFO in RAM. The overflow's
  // depth and the fewest rows of a counter bank's RAM are those of the smallest register
  // file, so that the overflow FIFOs and the banks map to register files, not to flops.
  localparam int unsigned SRC_HEAD_DEPTH = 2;
  localparam int unsigned SRC_FIFO_DEPTH = 32;
  localparam int unsigned BANK_MIN_ROWS = 32;
  localparam int unsigned LOST_W = 32;  // events lost by a full source FIFO

  // Key of an event: the queue counters are updated only when qen is set; the function
  // counters always. gen is the function's generation when the event was observed: the
  // generation toggles at the start of the function's reset scrub, and an event whose gen no
  // longer matches belongs to the old incarnation and is discarded.
  typedef struct packed {
    logic              qen;
    logic [QID_W-1:0]  qid;   // absolute queue
    logic [FUNC_W-1:0] func;
    logic              gen;
  } ebt_stats_key_t;

  localparam int unsigned KEY_W = $bits(ebt_stats_key_t);

  // Counter pipelines. Each has a queue bank and a function bank of the same counters. The RX
  // drop counters are kept in NumPorts + 1 partial pipelines (one per port's admission, one
  // for the enqueue engine and the flush), from PIPE_RX_DROP on; a read sums the parts.
  localparam int unsigned PIPE_W = 3;
  localparam logic [PIPE_W-1:0] PIPE_TX_PKT = 3'd0;  // TX packets and bytes (txdma meta)
  localparam logic [PIPE_W-1:0] PIPE_TX_ERR = 3'd1;  // TX errors (txoff completions)
  localparam logic [PIPE_W-1:0] PIPE_RX_PKT = 3'd2;  // RX packets, bytes, errors (rxdma)
  localparam logic [PIPE_W-1:0] PIPE_RX_DROP = 3'd3;  // first RX drop part (rxbuf drops)

  // Pipelines of a configuration.
  function automatic int unsigned num_pipes(int unsigned num_ports);
    return 3 + num_ports + 1;
  endfunction

  // Counters of each pipeline's entry (index inside the entry).
  localparam int unsigned TX_PKT_CNTS = 2;  // 0 packets, 1 bytes
  localparam int unsigned TX_ERR_CNTS = 1;  // 0 errors
  localparam int unsigned RX_PKT_CNTS = 3;  // 0 packets, 1 bytes, 2 errors
  localparam int unsigned RX_DROP_CNTS = 1;  // 0 drops
  localparam int unsigned MAX_CNTS = 3;

  // Counter words of the register window (see the statistics unit page): counter k of the
  // queue window or of the function block, in this order.
  typedef struct packed {
    logic [PIPE_W-1:0] pipe;
    logic [1:0]        cnt;
  } ebt_stats_sel_t;

  localparam int unsigned WIN_CNTS = 7;

  function automatic ebt_stats_sel_t win_sel(int unsigned k);
    ebt_stats_sel_t s;
    case (k)
      0:       s = '{pipe: PIPE_TX_PKT, cnt: 2'd0};  // TX packets
      1:       s = '{pipe: PIPE_TX_PKT, cnt: 2'd1};  // TX bytes
      2:       s = '{pipe: PIPE_TX_ERR, cnt: 2'd0};  // TX errors
      3:       s = '{pipe: PIPE_RX_PKT, cnt: 2'd0};  // RX packets
      4:       s = '{pipe: PIPE_RX_PKT, cnt: 2'd1};  // RX bytes
      5:       s = '{pipe: PIPE_RX_DROP, cnt: 2'd0};  // RX drops
      default: s = '{pipe: PIPE_RX_PKT, cnt: 2'd2};  // RX errors
    endcase
    return s;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
