// ebt_txsched_pkg: internal widths and records of the transmit scheduler.
// Function: signed byte counters of the token buckets and deficits, and the record of one
//           queue search between the function selection and the bitmap search stages.
// Latency:  none (package).
// Handshakes: none (package).
package ebt_txsched_pkg;

  import ebt_pkg::*;

  localparam int unsigned TS_BYTES_W = 26;  // signed token and deficit counters, bytes
  localparam int unsigned TS_RATE_W = 24;  // bytes per refill period, bucket depth
  localparam int unsigned TS_WGT_W = 16;  // DWRR quantum, bytes
  localparam int unsigned TS_PER_W = 16;  // refill period, core cycles
  localparam int unsigned TS_CNT_W = 5;  // cached packets of one queue, 0..16
  localparam int unsigned TS_PK_W = 15;  // cached packets of one function, 0..16,384

  localparam logic [TS_WGT_W-1:0] TS_WEIGHT_RESET = 16'd2048;
  localparam logic [TS_PER_W-1:0] TS_PERIOD_RESET = 16'd1024;

  // One search: function f, its queue range [base, last] and the round-robin start, with the
  // range's last queue, the queue before the start and the two passes' emptiness computed in
  // the range stage, so that the word choice starts from flops with no add or compare.
  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [QID_W:0]    base;
    logic [QID_W:0]    last;      // end - 1 (the range's last queue)
    logic [QID_W:0]    start;     // first queue to look at, in [base, last]
    logic [QID_W:0]    prev;      // start - 1 (the last queue of pass 2), when wrap is set
    logic              nonempty;  // the range is not empty
    logic              wrap;      // start != base: pass 2, [base, start), is not empty
  } ts_search_t;

endpackage
